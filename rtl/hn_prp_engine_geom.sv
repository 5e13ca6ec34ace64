// ============================================================================
// hn_prp_engine_geom.sv : page split and list line geometry
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_geom
  import hn_pkg::*;
#(
    localparam int unsigned IDX_W = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Chunk and walk state, read in stage 2
    input logic                         valid_i,
    input logic          [        11:2] prp1_off_i,
    input logic          [        11:0] prp2_off_i,
    input logic          [   IDX_W-1:0] widx_i,
    input chunk_status_e                werr_i,
    input logic          [  XOFF_W-1:0] offset_i,
    input logic          [LEN_DW_W-1:0] len_dw_i,
    input logic          [  XTOT_W-1:0] total_i,

    // Chunk geometry
    output logic             in0_o,
    output logic             list_o,
    output logic [IDX_W-1:0] nent_o,
    output logic [     11:0] off0_o,
    output logic [IDX_W-1:0] e0_o,
    output logic [IDX_W-1:0] e1_o,
    output logic             split_o,
    output logic [      9:0] len0_o,
    output logic [      9:0] len1_o,

    // Current line of the walk
    output logic                      chain_o,
    output logic          [      3:0] cnt_o,
    output logic                      link_o,
    output logic          [IDX_W-1:0] idx_next_o,
    output chunk_status_e             list_err_o,
    output logic                      use0_cur_o,
    output logic                      use0_next_o,
    output logic                      use1_cur_o,
    output logic                      use1_next_o,
    output logic          [      2:0] pos0_o,
    output logic          [      2:0] pos1_o,
    output logic                      range_err_o,
    output logic                      advance_o,

    // Line after the current one, for stage 3
    input  logic [      8:0] next_slot_i,
    input  logic [IDX_W-1:0] next_rem_i,
    output logic             next_chain_o,
    output logic [      3:0] next_cnt_o
);

  localparam int unsigned PAGE_BYTES = 4096;

  // ==========================================================================
  // Line geometry
  // ==========================================================================

  // Entries of a list line starting at slot position pos, with rem data
  // entries left. The last slot of a list page chains when more remain.
  function automatic logic [4:0] line_geom(input logic [8:0] slot_lo, input logic [IDX_W-1:0] rem);
    logic [3:0] room;
    logic       chain;
    logic [3:0] cnt;
    room  = 4'd8 - {1'b0, slot_lo[2:0]};
    chain = (slot_lo[8:3] == 6'h3f) && (rem > IDX_W'(room));
    if (chain) begin
      cnt = room - 4'd1;
    end else if (rem < IDX_W'(room)) begin
      cnt = rem[3:0];
    end else begin
      cnt = room;
    end
    return {chain, cnt};
  endfunction

  assign {next_chain_o, next_cnt_o} = line_geom(next_slot_i, next_rem_i);

  // ==========================================================================
  // Page split
  // ==========================================================================

  logic [     12:0] p0;
  logic [     20:0] xoff;
  logic [      9:0] blen;
  logic [     21:0] xend;
  logic [     20:0] rel;
  logic [     12:0] room;
  logic [IDX_W-1:0] e_nx;
  logic             nx_valid;
  logic [     21:0] tot_rest;
  logic [      4:0] geom_c;
  logic [IDX_W-1:0] d0;
  logic [IDX_W-1:0] d1;
  logic             hop;

  always_comb begin
    // Page 0 is what PRP1 covers
    // A PRP1 that is not dword aligned fails every segment of the command,
    // and its low bits are left out so that segment lengths stay in dwords
    p0       = 13'(PAGE_BYTES) - {1'b0, prp1_off_i[11:2], 2'b00};
    xoff     = 21'(offset_i);
    blen     = {len_dw_i, 2'b00};
    xend     = {1'b0, xoff} + 22'(blen);
    rel      = xoff - 21'(p0);
    tot_rest = 22'(total_i) - 22'(p0);

    in0_o    = (22'(xoff) < 22'(p0));
    list_o   = (22'(total_i) > (22'(p0) + 22'(PAGE_BYTES)));
    nent_o   = IDX_W'((tot_rest + 22'(PAGE_BYTES - 1)) >> 12);

    if (in0_o) begin
      room   = p0 - 13'(xoff);
      off0_o = {prp1_off_i[11:2], 2'b00} + xoff[11:0];
      e0_o   = '0;
      e1_o   = '0;
    end else begin
      room   = 13'(PAGE_BYTES) - {1'b0, rel[11:0]};
      off0_o = rel[11:0];
      e0_o   = IDX_W'(rel[20:12]);
      e1_o   = IDX_W'(rel[20:12]) + 1'b1;
    end
    split_o    = (13'(blen) > room);
    len0_o     = split_o ? room[9:0] : blen;
    len1_o     = blen - len0_o;

    // Entry where the next chunk of the tag will start
    nx_valid   = (xend >= 22'(p0));
    e_nx       = IDX_W'((xend - 22'(p0)) >> 12);

    // Current line of the walk
    geom_c     = line_geom(prp2_off_i[11:3], nent_o - widx_i);
    chain_o    = geom_c[4];
    cnt_o      = geom_c[3:0];
    idx_next_o = widx_i + IDX_W'(geom_c[3:0]);

    // A pointer on the last slot of a page with more than one entry left
    // names a link line, which holds the chain pointer alone. A chunk that
    // needs a list entry reads it and moves its walk to the chain target.
    hop        = geom_c[4] && (geom_c[3:0] == 4'd0);
    link_o     = hop && (!in0_o || split_o);

    if (werr_i != CHUNK_OK) begin
      list_err_o = werr_i;
    end else if ((widx_i == '0) && (prp2_off_i[2:0] != 3'b0)) begin
      list_err_o = CHUNK_PRP_ERR;
    end else begin
      list_err_o = CHUNK_OK;
    end

    // Which line holds each used entry
    d0 = e0_o - widx_i;
    d1 = e1_o - widx_i;
    use0_cur_o = !in0_o && (d0 < IDX_W'(geom_c[3:0]));
    use0_next_o = !in0_o && !hop && (d0 == IDX_W'(geom_c[3:0]));
    use1_cur_o = split_o && (d1 < IDX_W'(geom_c[3:0]));
    use1_next_o = split_o && !hop && (d1 == IDX_W'(geom_c[3:0]));
    pos0_o = prp2_off_i[5:3] + d0[2:0];
    pos1_o = prp2_off_i[5:3] + d1[2:0];

    // Chunks move forward one page at most, so any other distance means the
    // requests left their offset order
    range_err_o = list_o && !hop
                && ((!in0_o && !use0_cur_o)
                    || (split_o && !use1_cur_o && !use1_next_o)
                    || (!in0_o && (e0_o >= nent_o))
                    || (split_o && (e1_o >= nent_o)));

    advance_o = list_o && !hop && nx_valid && (e_nx == idx_next_o) && (e_nx < nent_o);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_split_sum, valid_i |-> ((len0_o + len1_o) == blen))
  `HN_ASSERT(a_split_second, (valid_i && split_o) |-> (len1_o != '0))
  `HN_ASSERT(a_link_alone, (valid_i && link_o) |-> !(use0_cur_o || use1_cur_o || use0_next_o || use1_next_o || advance_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
