+define+HN_UNIT_LARGE
-f ${HN_ROOT}/dv/unit/cmd_tracker/cmd_tracker.f
