+incdir+${HN_ROOT}/dv/tb
-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/tb/hn_tb_if.sv
${HN_ROOT}/dv/tb/hn_tb_pkg.sv
${HN_ROOT}/dv/tb/tb_top.sv
