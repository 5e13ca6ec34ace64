-f ${HN_ROOT}/rtl/hn.f
${HN_ROOT}/dv/netlist/tb_netlist_reset.sv
