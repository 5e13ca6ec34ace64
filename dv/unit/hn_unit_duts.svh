// ============================================================================
// hn_unit_duts.svh : arbiter and fetch unit instances of unit testbenches
// ============================================================================
// The macros connect each port to a testbench signal of a fixed name. The
// instance, its context event ready and its idle output are named by the
// arguments, so that both units can share one testbench, and a testbench
// ties off the inputs it does not drive with assigns.

`ifndef HN_UNIT_DUTS_SVH
`define HN_UNIT_DUTS_SVH

// ============================================================================
// SQ arbiter
// ============================================================================

`define HN_UNIT_SQ_ARBITER(inst, qevt_ready_sig, idle_sig) \
  hn_sq_arbiter #( \
      .NUM_FUNC(NUM_FUNC), \
      .NUM_VQ  (NUM_VQ) \
  ) inst ( \
      .clk_i               (clk), \
      .rst_ni              (rst_n), \
      .tail_i              (tail), \
      .tail_valid_i        (tail_valid), \
      .tail_ready_o        (tail_ready), \
      .qevt_i              (qevt), \
      .qevt_valid_i        (qevt_valid), \
      .qevt_ready_o        (qevt_ready_sig), \
      .func_fetch_en_i     (fetch_en), \
      .func_wrr_i          (func_wrr), \
      .func_room_i         ('1), \
      .func_admin_room_i   ('1), \
      .fetch_room_i        (fetch_room), \
      .slot_sq_i           (slot_sq), \
      .dest_room_i         (dest_room), \
      .cfg_fetch_sq_limit_i(sq_limit), \
      .arb_cfg_i           (arb_cfg), \
      .arb_cfg_valid_i     (1'b0), \
      .arb_cfg_ready_o     (), \
      .grant_o             (grant), \
      .grant_valid_o       (grant_valid), \
      .grant_ready_i       (grant_ready), \
      .rsv_o               (rsv), \
      .rsv_valid_o         (rsv_valid), \
      .rsv_ready_i         (rsv_ready), \
      .charge_o            (charge), \
      .charge_valid_o      (charge_valid), \
      .charge_ready_i      (charge_ready), \
      .unlinked_slot_o     (unlinked_slot), \
      .unlinked_valid_o    (unlinked_valid), \
      .sq_cq_i             (sq_cq), \
      .cq_room_i           (cq_room), \
      .cq_wake_i           (cq_wake), \
      .cq_wake_valid_i     (cq_wake_valid), \
      .cq_wake_ready_o     (cq_wake_ready), \
      .idle_o              (idle_sig) \
  );

// ============================================================================
// SQ fetch
// ============================================================================

`define HN_UNIT_SQ_FETCH(inst, qevt_ready_sig, idle_sig) \
  hn_sq_fetch #( \
      .NUM_FUNC(NUM_FUNC), \
      .NUM_VQ  (NUM_VQ) \
  ) inst ( \
      .clk_i                 (clk), \
      .rst_ni                (rst_n), \
      .grant_i               (grant), \
      .grant_valid_i         (grant_valid), \
      .grant_ready_o         (grant_ready), \
      .qevt_i                (qevt), \
      .qevt_valid_i          (qevt_valid), \
      .qevt_ready_o          (qevt_ready_sig), \
      .func_fence_i          (fence), \
      .ar_o                  (ar), \
      .ar_valid_o            (ar_valid), \
      .ar_ready_i            (ar_ready), \
      .r_i                   (r), \
      .r_valid_i             (r_valid), \
      .r_ready_o             (r_ready), \
      .sqe_o                 (sqe), \
      .sqe_valid_o           (sqe_valid), \
      .sqe_ready_i           (sqe_ready), \
      .rsv_rel_o             (rsv_rel), \
      .rsv_rel_cq_o          (rsv_rel_cq), \
      .rsv_rel_charged_o     (rsv_rel_charged), \
      .rsv_rel_valid_o       (rsv_rel_valid), \
      .rsv_rel_ready_i       (rsv_rel_ready), \
      .disp_free_i           (disp_free), \
      .chead_rd_slot_i       (chead_slot), \
      .chead_rd_o            (chead), \
      .fatal_valid_o         (fatal_valid), \
      .fatal_func_o          (fatal_func), \
      .evt_o                 (evt), \
      .evt_valid_o           (evt_valid), \
      .evt_ready_i           (evt_ready), \
      .cfg_fetch_func_limit_i(func_limit), \
      .fetch_room_o          (fetch_room), \
      .slot_sq_o             (slot_sq), \
      .dest_room_o           (dest_room), \
      .idle_o                (idle_sig) \
  );

`endif
