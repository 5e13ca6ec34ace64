+incdir+${HN_ROOT}/rtl/include
${HN_ROOT}/rtl/hn_pkg.sv
${HN_ROOT}/rtl/hn_regs_pkg.sv
${HN_ROOT}/rtl/hn_clock_gate.sv
-f ${HN_ROOT}/rtl/sim/macros.f
${HN_ROOT}/rtl/hn_ram_tiles.sv
${HN_ROOT}/rtl/hn_ram_sp.sv
${HN_ROOT}/rtl/hn_ram_1r1w.sv
${HN_ROOT}/rtl/hn_fifo.sv
${HN_ROOT}/rtl/hn_reg_decode_write.sv
${HN_ROOT}/rtl/hn_reg_decode_msix.sv
${HN_ROOT}/rtl/hn_reg_decode_read.sv
${HN_ROOT}/rtl/hn_reg_decode.sv
${HN_ROOT}/rtl/hn_ctrl_state.sv
${HN_ROOT}/rtl/hn_resource_mgr_pool.sv
${HN_ROOT}/rtl/hn_resource_mgr.sv
${HN_ROOT}/rtl/hn_queue_ctx_pkg.sv
${HN_ROOT}/rtl/hn_queue_ctx_db.sv
${HN_ROOT}/rtl/hn_queue_ctx_bank.sv
${HN_ROOT}/rtl/hn_queue_ctx_eng.sv
${HN_ROOT}/rtl/hn_queue_ctx.sv
${HN_ROOT}/rtl/hn_fw_regs_pkg.sv
${HN_ROOT}/rtl/hn_fw_regs_dec.sv
${HN_ROOT}/rtl/hn_fw_regs_mbox.sv
${HN_ROOT}/rtl/hn_fw_regs_evt.sv
${HN_ROOT}/rtl/hn_fw_regs_cmd.sv
${HN_ROOT}/rtl/hn_fw_regs_cfg.sv
${HN_ROOT}/rtl/hn_fw_regs.sv
${HN_ROOT}/rtl/hn_power_mgr.sv
${HN_ROOT}/rtl/hn_axi_master_mux_fence.sv
${HN_ROOT}/rtl/hn_axi_master_mux_rd.sv
${HN_ROOT}/rtl/hn_axi_master_mux_wr.sv
${HN_ROOT}/rtl/hn_axi_master_mux_outst.sv
${HN_ROOT}/rtl/hn_axi_master_mux.sv
${HN_ROOT}/rtl/hn_sq_arbiter_pkg.sv
${HN_ROOT}/rtl/hn_sq_arbiter_select.sv
${HN_ROOT}/rtl/hn_sq_arbiter_hold.sv
${HN_ROOT}/rtl/hn_sq_arbiter_limit.sv
${HN_ROOT}/rtl/hn_sq_arbiter_unlink.sv
${HN_ROOT}/rtl/hn_sq_arbiter_out.sv
${HN_ROOT}/rtl/hn_sq_arbiter_lists.sv
${HN_ROOT}/rtl/hn_sq_arbiter_rams.sv
${HN_ROOT}/rtl/hn_sq_arbiter_stage2.sv
${HN_ROOT}/rtl/hn_sq_arbiter.sv
${HN_ROOT}/rtl/hn_sq_fetch.sv
${HN_ROOT}/rtl/hn_cmd_tracker_tagq.sv
${HN_ROOT}/rtl/hn_cmd_tracker_join.sv
${HN_ROOT}/rtl/hn_cmd_tracker_xfer.sv
${HN_ROOT}/rtl/hn_cmd_tracker_count.sv
${HN_ROOT}/rtl/hn_cmd_tracker_disp.sv
${HN_ROOT}/rtl/hn_cmd_tracker_inbuf.sv
${HN_ROOT}/rtl/hn_cmd_tracker_state.sv
${HN_ROOT}/rtl/hn_cmd_tracker_event.sv
${HN_ROOT}/rtl/hn_cmd_tracker_decide.sv
${HN_ROOT}/rtl/hn_cmd_tracker_sweep.sv
${HN_ROOT}/rtl/hn_cmd_tracker_gen.sv
${HN_ROOT}/rtl/hn_cmd_tracker_prp.sv
${HN_ROOT}/rtl/hn_cmd_tracker_room.sv
${HN_ROOT}/rtl/hn_cmd_tracker.sv
${HN_ROOT}/rtl/hn_prp_engine_pkg.sv
${HN_ROOT}/rtl/hn_prp_engine_line.sv
${HN_ROOT}/rtl/hn_prp_engine_lines.sv
${HN_ROOT}/rtl/hn_prp_engine_out.sv
${HN_ROOT}/rtl/hn_prp_engine_geom.sv
${HN_ROOT}/rtl/hn_prp_engine_order.sv
${HN_ROOT}/rtl/hn_prp_engine_read_order.sv
${HN_ROOT}/rtl/hn_prp_engine_func_order.sv
${HN_ROOT}/rtl/hn_prp_engine_park.sv
${HN_ROOT}/rtl/hn_prp_engine_ctx.sv
${HN_ROOT}/rtl/hn_prp_engine_sgl.sv
${HN_ROOT}/rtl/hn_prp_engine_desc.sv
${HN_ROOT}/rtl/hn_prp_engine_port.sv
${HN_ROOT}/rtl/hn_prp_engine_walk.sv
${HN_ROOT}/rtl/hn_prp_engine_seg.sv
${HN_ROOT}/rtl/hn_prp_engine.sv
${HN_ROOT}/rtl/hn_data_mover_align.sv
${HN_ROOT}/rtl/hn_data_mover_wr.sv
${HN_ROOT}/rtl/hn_data_mover_rd.sv
${HN_ROOT}/rtl/hn_data_mover.sv
${HN_ROOT}/rtl/hn_cpl_engine_coal.sv
${HN_ROOT}/rtl/hn_cpl_engine_write.sv
${HN_ROOT}/rtl/hn_cpl_engine_walk.sv
${HN_ROOT}/rtl/hn_cpl_engine_gen.sv
${HN_ROOT}/rtl/hn_cpl_engine_charge.sv
${HN_ROOT}/rtl/hn_cpl_engine_wake.sv
${HN_ROOT}/rtl/hn_cpl_engine_cq.sv
${HN_ROOT}/rtl/hn_cpl_engine.sv
${HN_ROOT}/rtl/hn_msix.sv
${HN_ROOT}/rtl/hn_nvme_fe.sv
