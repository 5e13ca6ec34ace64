+define+HN_UNIT_LARGE
-f ${HN_ROOT}/dv/unit/cpl_engine/cpl_engine.f
