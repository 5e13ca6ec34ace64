// ============================================================================
// hn_prp_engine_pkg.sv : PRP engine context row and request types
// ============================================================================

package hn_prp_engine_pkg;

  import hn_pkg::*;

  localparam int unsigned NUM_PARK = 16;
  localparam int unsigned NUM_HELD = 4;
  localparam int unsigned PARK_W = $clog2(NUM_PARK);
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned IDX_W = 10;
  localparam int unsigned FUNC_READS = 2;

  // The prp2 field holds PRP2 until the list walk leaves its first line, and
  // from then on the qword address of the current line's first slot.
  typedef struct packed {
    gen_t             gen;
    func_t            func;
    haddr_t           prp1;
    haddr_t           prp2;
    logic [IDX_W-1:0] widx;
    chunk_status_e    werr;
  } ctx_row_t;

  localparam int unsigned ROW_W = $bits(ctx_row_t);

  typedef struct packed {
    be_xfer_t          xfer;
    logic              from_fw;
    logic              failed;
    logic [SEQ_W-1:0]  seq;
    logic              replay;
    logic [PARK_W-1:0] park;
  } req_t;

endpackage
