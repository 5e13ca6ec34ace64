// ============================================================================
// hn_tb_cfg.svh : test knobs read from plusargs
// ============================================================================

class hn_tb_cfg;

  string       test_name      = "top_smoke";
  int unsigned num_func       = 64;
  int unsigned vq_flex        = 512;
  int unsigned vi_flex        = 512;
  int unsigned num_tags       = 1024;
  int unsigned dstrd          = 0;  // doorbell stride parameter of the build

  // Host memory model
  int unsigned lat_min        = 20;
  int unsigned lat_max        = 60;
  int unsigned ready_pct      = 100;
  int unsigned valid_pct      = 100;
  bit          sqe_fast       = 0;
  int unsigned b_lat          = 0;  // cycles from the last W beat to B, 0 for 2 to 9 at random

  // Back end and message sink
  int unsigned be_ready_pct   = 100;
  int unsigned be_early_cpl   = 50;
  bit          be_refuse_mode = 0;
  int unsigned msix_ready_pct = 100;
  int unsigned be_chunk_fixed = 0;
  bit          be_in_order    = 0;  // chunks of the oldest command first
  int unsigned be_cpl_with_xfer = 0;  // completion offered with the last request, in percent
  int unsigned be_done_after_cpl = 0;  // done held until the tag's queued completion is taken
  int unsigned be_chunk_min   = 0;  // random chunks of this many bytes to 512, 0 for the usual mix
  bit          be_fifo        = 0;  // requests presented in the order they were made

  // Host driver
  int unsigned sgl_pct        = 0;  // share of reads and writes built with an SGL
  int unsigned reap_delay_max = 0;
  int unsigned reap_poll      = 1;  // cycles between CQ polls
  bit          trace          = 0;
  bit          fw_poll        = 0;

  // Block reset in traffic, started with the first host slave write to this address after
  // the random wait (0 for none)
  int unsigned reset_at_write = 0;

  // Watchdog
  longint      max_cycles     = 400000;
  longint      idle_limit     = 20000;

  function void read_plusargs();
    void'($value$plusargs("HN_TEST=%s", test_name));
    void'($value$plusargs("HN_LAT_MIN=%d", lat_min));
    void'($value$plusargs("HN_LAT_MAX=%d", lat_max));
    void'($value$plusargs("HN_READY_PCT=%d", ready_pct));
    void'($value$plusargs("HN_VALID_PCT=%d", valid_pct));
    void'($value$plusargs("HN_BE_READY_PCT=%d", be_ready_pct));
    void'($value$plusargs("HN_MSIX_READY_PCT=%d", msix_ready_pct));
    void'($value$plusargs("HN_MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("HN_IDLE_LIMIT=%d", idle_limit));
    void'($value$plusargs("HN_BE_CHUNK=%d", be_chunk_fixed));
    void'($value$plusargs("HN_BE_EARLY_CPL=%d", be_early_cpl));
    void'($value$plusargs("HN_BE_CPL_WITH_XFER=%d", be_cpl_with_xfer));
    void'($value$plusargs("HN_BE_DONE_AFTER_CPL=%d", be_done_after_cpl));
    void'($value$plusargs("HN_BE_CHUNK_MIN=%d", be_chunk_min));
    void'($value$plusargs("HN_B_LAT=%d", b_lat));
    void'($value$plusargs("HN_REAP_DELAY=%d", reap_delay_max));
    void'($value$plusargs("HN_SGL_PCT=%d", sgl_pct));
    void'($value$plusargs("HN_REAP_POLL=%d", reap_poll));
    void'($value$plusargs("HN_RESET_AT_WRITE=%h", reset_at_write));
    if (reap_poll == 0) reap_poll = 1;
    if ($test$plusargs("HN_BE_REFUSE")) be_refuse_mode = 1;
    if ($test$plusargs("HN_BE_IN_ORDER")) be_in_order = 1;
    if ($test$plusargs("HN_BE_FIFO")) be_fifo = 1;
    if ($test$plusargs("HN_SQE_FAST")) sqe_fast = 1;
    if ($test$plusargs("HN_TRACE")) trace = 1;
    if ($test$plusargs("HN_FW_POLL")) fw_poll = 1;
    if (lat_max < lat_min) lat_max = lat_min;
  endfunction

endclass
