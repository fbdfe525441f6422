// Reciprocal stage miter for m22

module fxn_rate_recip_m22_check
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
) (
    input logic    clk,
    input ns_cfg_t ns_cfg_0,
    input ns_cfg_t ns_cfg_1
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned MANT_W = 17;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned IOPS_COST_W = 21;

  ns_cfg_t ns_cfg[NUM_NS];
  logic [MANT_W-1:0] orig_bw_mant[NUM_NS];
  logic [SHIFT_W-1:0] orig_bw_shift[NUM_NS];
  logic [IOPS_COST_W-1:0] orig_iops_cost[NUM_NS];
  logic [MANT_W-1:0] mut_bw_mant[NUM_NS];
  logic [SHIFT_W-1:0] mut_bw_shift[NUM_NS];
  logic [IOPS_COST_W-1:0] mut_iops_cost[NUM_NS];
  logic rst_n;
  logic started;
  logic outs_equal;
  logic core_equal;
  logic tables_equal;

  assign ns_cfg[0] = ns_cfg_0;
  assign ns_cfg[1] = ns_cfg_1;

  fxn_rate_recip #(
      .CFG(CFG)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .bw_mant(orig_bw_mant),
      .bw_shift(orig_bw_shift),
      .iops_cost(orig_iops_cost)
  );

  fxn_rate_recip_mutant #(
      .CFG(CFG)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .bw_mant(mut_bw_mant),
      .bw_shift(mut_bw_shift),
      .iops_cost(mut_iops_cost)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Compare the outputs and every register but phase_iops
  always_comb begin
    outs_equal   = 1'b1;
    tables_equal = 1'b1;
    for (int n = 0; n < NUM_NS; n++) begin
      outs_equal = outs_equal && (orig_bw_mant[n] == mut_bw_mant[n])
          && (orig_bw_shift[n] == mut_bw_shift[n]) && (orig_iops_cost[n] == mut_iops_cost[n]);
      tables_equal = tables_equal && (u_orig.seen_bw[n] == u_mut.seen_bw[n])
          && (u_orig.seen_iops[n] == u_mut.seen_iops[n]);
    end
  end

  assign core_equal = (u_orig.state == u_mut.state) && (u_orig.dirty == u_mut.dirty)
      && (u_orig.work_ns == u_mut.work_ns) && (u_orig.work_bw == u_mut.work_bw)
      && (u_orig.work_iops == u_mut.work_iops) && (u_orig.divisor == u_mut.divisor)
      && (u_orig.divisor_lz == u_mut.divisor_lz) && (u_orig.divisor_zero == u_mut.divisor_zero)
      && (u_orig.remainder == u_mut.remainder) && (u_orig.quotient == u_mut.quotient)
      && (u_orig.iteration == u_mut.iteration) && (u_orig.result_bw_mant == u_mut.result_bw_mant)
      && (u_orig.result_bw_shift == u_mut.result_bw_shift)
      && (u_orig.result_iops_cost == u_mut.result_iops_cost);

  // The two designs hold the same state, but for phase_iops while the sequencer is idle
  assert property (@(posedge clk) !rst_n || (core_equal && tables_equal && outs_equal));
  assert property (@(posedge clk) !rst_n || (u_orig.phase_iops == u_mut.phase_iops)
      || (3'(u_orig.state) == 3'd0));

endmodule
