+define+HN_UNIT_LARGE
-f ${HN_ROOT}/dv/unit/data_mover/data_mover.f
