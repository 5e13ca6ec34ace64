+incdir+${HN_ROOT}/rtl/include
${HN_ROOT}/rtl/hn_pkg.sv
${HN_ROOT}/rtl/hn_clock_gate.sv
${HN_ROOT}/rtl/hn_ram_sp.sv
${HN_ROOT}/rtl/hn_ram_1r1w.sv
${HN_ROOT}/rtl/hn_reg_decode.sv
${HN_ROOT}/rtl/hn_ctrl_state.sv
${HN_ROOT}/rtl/hn_resource_mgr.sv
${HN_ROOT}/rtl/hn_queue_ctx.sv
${HN_ROOT}/rtl/hn_fw_regs.sv
${HN_ROOT}/rtl/hn_power_mgr.sv
${HN_ROOT}/rtl/hn_axi_master_mux.sv
${HN_ROOT}/rtl/hn_sq_arbiter.sv
${HN_ROOT}/rtl/hn_sq_fetch.sv
${HN_ROOT}/rtl/hn_cmd_tracker.sv
${HN_ROOT}/rtl/hn_prp_engine.sv
${HN_ROOT}/rtl/hn_data_mover.sv
${HN_ROOT}/rtl/hn_cpl_engine.sv
${HN_ROOT}/rtl/hn_msix.sv
${HN_ROOT}/rtl/hn_nvme_fe.sv
