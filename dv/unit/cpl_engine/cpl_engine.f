+incdir+${HN_ROOT}/dv/unit
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/unit/cpl_engine/tb_cpl_engine.sv
