// ============================================================================
// hn_sq_arbiter_pkg.sv : ready list classes and list operations
// ============================================================================

package hn_sq_arbiter_pkg;

  // Ready lists of each function, in the order of the class selection
  typedef enum logic [2:0] {
    CLS_ADMIN  = 3'd0,
    CLS_URGENT = 3'd1,
    CLS_HIGH   = 3'd2,
    CLS_MEDIUM = 3'd3,
    CLS_LOW    = 3'd4
  } cls_e;

  localparam int unsigned NUM_CLASS = 5;

  // Operations of the list pipeline
  typedef enum logic [2:0] {
    OP_TAIL,
    OP_CREATE,
    OP_DELETE,
    OP_CLEAR,
    OP_POP,
    OP_RETURN
  } op_e;

endpackage
