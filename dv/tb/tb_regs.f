+define+HN_TB_REGS
-CFLAGS -I${HN_ROOT}/include
-f ${HN_ROOT}/dv/tb/tb.f
${HN_ROOT}/dv/tb/hn_tb_regs.c
