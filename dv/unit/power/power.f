+incdir+${HN_ROOT}/dv/unit
+incdir+${HN_ROOT}/rtl/include
${HN_ROOT}/rtl/hn_pkg.sv
${HN_ROOT}/rtl/hn_power_mgr.sv
${HN_ROOT}/dv/unit/power/tb_power_mgr.sv
