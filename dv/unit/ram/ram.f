+incdir+${HN_ROOT}/dv/unit
+incdir+${HN_ROOT}/rtl/include
-f ${HN_ROOT}/rtl/sim/macros.f
${HN_ROOT}/rtl/hn_ram_tiles.sv
${HN_ROOT}/rtl/hn_ram_sp.sv
${HN_ROOT}/rtl/hn_ram_1r1w.sv
${HN_ROOT}/dv/unit/ram/ram_sp_check.sv
${HN_ROOT}/dv/unit/ram/ram_1r1w_check.sv
${HN_ROOT}/dv/unit/ram/tb_ram.sv
