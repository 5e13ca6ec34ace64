+define+HN_TB_DSTRD=2
-f ${HN_ROOT}/dv/tb/tb_small.f
