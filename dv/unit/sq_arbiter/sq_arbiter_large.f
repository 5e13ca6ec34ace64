+define+HN_UNIT_LARGE
-f ${HN_ROOT}/dv/unit/sq_arbiter/sq_arbiter.f
