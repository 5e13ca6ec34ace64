// ============================================================================
// hn_formal_sgl_caller.sv : walk step driven by the PRP engine
// ============================================================================

module hn_formal_sgl_caller
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Every other input of the engine is left open, so it is free in every
  // cycle. The script cuts the engine's submodules, so their outputs are free
  // as well, and only the stage registers of the engine itself remain.
  hn_prp_engine #(
      .NUM_FUNC(2),
      .NUM_TAGS(4)
  ) u_engine (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic first_q = 1'b1;
  logic loaded_q;
  logic load;
  logic active;

  assign load   = u_engine.u_walk.load_i;
  assign active = u_engine.u_walk.active_i;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!first_q || !rst_ni);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The walk step is active only after a load since reset (LOAD_FIRST)
  always_comb begin
    p_load_first : assert (!active || loaded_q);
  end

  // A chunk is loaded and then takes a step
  always_comb begin
    if (rst_ni) begin
      c_step_after_load : cover (loaded_q && active);
    end
  end
`endif

endmodule
