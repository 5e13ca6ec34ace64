+incdir+${HN_ROOT}/dv/unit
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/unit/sq_fetch/tb_sq_fetch.sv
