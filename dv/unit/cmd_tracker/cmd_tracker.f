+incdir+${HN_ROOT}/dv/unit
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/unit/cmd_tracker/tb_cmd_tracker.sv
