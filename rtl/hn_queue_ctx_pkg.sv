// ============================================================================
// hn_queue_ctx_pkg.sv : queue context row type
// ============================================================================

package hn_queue_ctx_pkg;

  import hn_pkg::*;

  // One row per queue. The link is the CQ slot of an SQ or the vector slot of
  // a CQ, and the flag is the admin bit of an SQ or the interrupt enable of a CQ.
  typedef struct packed {
    qptr_t  qsize;
    slot_t  link;
    slot_t  bound;
    qprio_e prio;
    logic   flag;
  } ctx_t;

  localparam int unsigned CTX_W = $bits(ctx_t);

endpackage
