+incdir+${HN_ROOT}/dv/unit
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/unit/prp_engine/tb_prp_engine.sv
