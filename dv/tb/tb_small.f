+define+HN_TB_SMALL
-f ${HN_ROOT}/dv/tb/tb.f
