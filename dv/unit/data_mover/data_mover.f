+incdir+${HN_ROOT}/dv/unit
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/unit/data_mover/tb_data_mover.sv
