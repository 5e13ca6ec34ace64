-f ${HN_ROOT}/rtl/hn.f
+incdir+${HN_ROOT}/dv/unit
${HN_ROOT}/dv/unit/sq_arbiter/tb_sq_fetch_limit.sv
