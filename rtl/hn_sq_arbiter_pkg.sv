// ============================================================================
// hn_sq_arbiter_pkg.sv : ready list classes, list operations, slot pick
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

  // ==========================================================================
  // Lowest set bit over groups of 32
  // ==========================================================================
  // The group flags are searched first and then the one group, which keeps
  // the pick short over 514 slots. Callers pad their vector to PICK_BITS.

  localparam int unsigned PICK_GROUP = 32;
  localparam int unsigned PICK_GROUPS = 64;
  localparam int unsigned PICK_BITS = PICK_GROUP * PICK_GROUPS;
  localparam int unsigned PICK_POS_W = $clog2(PICK_GROUP);
  localparam int unsigned PICK_GRP_W = $clog2(PICK_GROUPS);

  typedef logic [PICK_GROUP-1:0] pick_word_t;

  function automatic logic [PICK_GRP_W+PICK_POS_W-1:0] pick_first(
      input pick_word_t [PICK_GROUPS-1:0] groups);
    logic       [PICK_GROUPS-1:0] found;
    logic       [ PICK_GRP_W-1:0] grp;
    pick_word_t                   word;
    logic       [ PICK_POS_W-1:0] pos;

    for (int unsigned g = 0; g < PICK_GROUPS; g++) begin
      found[g] = |groups[g];
    end
    grp = '0;
    for (int g = PICK_GROUPS - 1; g >= 0; g--) begin
      if (found[g]) begin
        grp = PICK_GRP_W'(g);
      end
    end

    word = groups[grp];
    pos  = '0;
    for (int i = PICK_GROUP - 1; i >= 0; i--) begin
      if (word[i]) begin
        pos = PICK_POS_W'(i);
      end
    end
    return {grp, pos};
  endfunction

endpackage
