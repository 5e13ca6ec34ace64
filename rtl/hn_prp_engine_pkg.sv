// ============================================================================
// hn_prp_engine_pkg.sv : PRP engine context row and request types
// ============================================================================

package hn_prp_engine_pkg;

  import hn_pkg::*;

  localparam int unsigned NUM_PARK = 24;
  localparam int unsigned NUM_HELD = 4;
  localparam int unsigned PARK_W = $clog2(NUM_PARK);
  localparam int unsigned PARK_FREE_W = $clog2(NUM_PARK + 1);
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned IDX_W = 10;
  localparam int unsigned FUNC_READS = 2;
  localparam int unsigned CREDIT_W = $clog2(READ_SLOTS + 1);

  // PRP list lines and descriptor lines, and the wait mask over both
  localparam int unsigned NUM_LINES = 8;
  localparam int unsigned NUM_DLINES = 8;
  localparam int unsigned DLINE_W = $clog2(NUM_DLINES);
  localparam int unsigned NUM_WAIT = NUM_LINES + NUM_DLINES;
  localparam int unsigned DLINE_DESC = 4;

  // Parks again at exhaustion of the first waiter of an exhaustion order
  // before it takes a line: one landing and one demand mark fall for each
  // line, and the wake of its own park
  localparam int unsigned EXH_TRIES = 2 * NUM_LINES + 1;

  // Descriptors one chunk may take into its walk
  localparam int unsigned SGL_DESC_MAX = 256;
  localparam int unsigned DCOUNT_W = 9;
  localparam int unsigned LEFT_W = 28;

  // Wait kinds of a chunk parked without a line to wait for
  typedef enum logic [2:0] {
    KICK_BOUND  = 3'd0,
    KICK_EXH    = 3'd1,
    KICK_CREDIT = 3'd2,
    KICK_DEXH   = 3'd3,
    KICK_TOTAL  = 3'd4
  } kick_e;

  // SGL walk state beyond the shared fields. With init set, prp1 and prp2
  // still hold SGL1 as the tracker wrote it.
  typedef struct packed {
    logic              init;
    logic [31:0]       len;
    logic              bucket;
    logic [LEFT_W-1:0] left;
    logic              last_seg;
    logic [XOFF_W-1:0] woff;
  } sgl_walk_t;

  // PRP: prp2 holds PRP2 until the list walk leaves its first line, and from
  // then on the qword address of the current line's first slot.
  // SGL: prp1 is the current descriptor's address, prp2 the next
  // descriptor's address, widx holds {walk open, descriptor count}.
  typedef struct packed {
    gen_t             gen;
    func_t            func;
    logic             sgl;
    haddr_t           prp1;
    haddr_t           prp2;
    logic [IDX_W-1:0] widx;
    chunk_status_e    werr;
    sgl_walk_t        walk;
  } ctx_row_t;

  localparam int unsigned ROW_W = $bits(ctx_row_t);

  typedef struct packed {
    be_xfer_t          xfer;
    logic              from_fw;
    logic              failed;
    logic              stray;
    logic [SEQ_W-1:0]  seq;
    logic              replay;
    logic [PARK_W-1:0] park;
    logic              half;
  } req_t;


  // Qword address of a list slot
  localparam int unsigned LSLOT_W = 61;

  // Segment queue record
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    seg_t             seg0;
    logic             has1;
    seg_t             seg1;
  } out_rec_t;

  // Stage 3 view of one PRP chunk
  typedef struct packed {
    req_t             req;
    ctx_row_t         row;
    logic             fenced;
    logic             list;
    chunk_status_e    list_err;
    logic [IDX_W-1:0] nent;
    logic             in0;
    logic [11:0]      off0;
    logic [9:0]       len0;
    logic [IDX_W-1:0] e0;
    logic             split;
    logic [9:0]       len1;
    logic [IDX_W-1:0] e1;
    logic [3:0]       cnt_c;
    logic             chain_c;
    logic             link;
    logic [IDX_W-1:0] idx_n;
    logic             use0_c;
    logic             use0_n;
    logic             use1_c;
    logic             use1_n;
    logic             range_err;
    logic [2:0]       pos0;
    logic [2:0]       pos1;
    logic             adv;
  } s3_t;

endpackage
