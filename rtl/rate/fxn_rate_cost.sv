// Normalized command cost

module fxn_rate_cost
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type ADM_REQ_T = adm_req_t,
    localparam int unsigned MANT_W = 17,
    localparam int unsigned SHIFT_W = 5,
    localparam int unsigned IOPS_COST_W = 21,
    localparam int unsigned COST_W = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ns_cfg_t                    ns_cfg   [CFG.num_ns],
    input  logic     [     MANT_W-1:0] bw_mant  [CFG.num_ns],
    input  logic     [    SHIFT_W-1:0] bw_shift [CFG.num_ns],
    input  logic     [IOPS_COST_W-1:0] iops_cost[CFG.num_ns],
    input  logic                       in_valid,
    input  ADM_REQ_T                   in_req,
    output logic                       out_valid,
    output ADM_REQ_T                   out_req,
    output logic     [     COST_W-1:0] out_cost
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned HALF_W = BYTES_W / 2;
  localparam int unsigned PART_W = HALF_W + MANT_W;
  localparam int unsigned PRODUCT_W = BYTES_W + MANT_W;

  logic lookup_valid;
  ADM_REQ_T lookup_req;
  logic [NS_IDX_W-1:0] lookup_ns;

  logic multiply_valid;
  ADM_REQ_T multiply_req;
  logic multiply_rate_en;
  logic [MANT_W-1:0] multiply_mant;
  logic [SHIFT_W-1:0] multiply_shift;
  logic [IOPS_COST_W-1:0] multiply_iops;

  logic sum_valid;
  ADM_REQ_T sum_req;
  logic sum_rate_en;
  logic [SHIFT_W-1:0] sum_shift;
  logic [IOPS_COST_W-1:0] sum_iops;
  logic [PART_W-1:0] part_low;
  logic [PART_W-1:0] part_high;

  logic scale_valid;
  ADM_REQ_T scale_req;
  logic scale_rate_en;
  logic [SHIFT_W-1:0] scale_shift;
  logic [IOPS_COST_W-1:0] scale_iops;
  logic [PRODUCT_W-1:0] scale_product;

  logic [PRODUCT_W-1:0] shifted;
  logic [COST_W-1:0] bw_cost;
  logic [COST_W-1:0] iops_wide;
  logic [COST_W-1:0] cost;

  assign lookup_ns = lookup_req.ns[NS_IDX_W-1:0];

  // Take the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      multiply_valid <= 1'b0;
      sum_valid <= 1'b0;
      scale_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      lookup_valid <= in_valid;
      multiply_valid <= lookup_valid;
      sum_valid <= multiply_valid;
      scale_valid <= sum_valid;
      out_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lookup_req <= in_req;
    end
  end

  // Look up the namespace reciprocals
  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      multiply_req <= lookup_req;
      multiply_rate_en <= ns_cfg[lookup_ns].rate_en;
      multiply_mant <= bw_mant[lookup_ns];
      multiply_shift <= bw_shift[lookup_ns];
      multiply_iops <= iops_cost[lookup_ns];
    end
  end

  // Multiply bytes by the bandwidth reciprocal in two halves
  always_ff @(posedge clk) begin
    if (multiply_valid) begin
      sum_req <= multiply_req;
      sum_rate_en <= multiply_rate_en;
      sum_shift <= multiply_shift;
      sum_iops <= multiply_iops;
      part_low <= multiply_req.bytes[HALF_W-1:0] * multiply_mant;
      part_high <= multiply_req.bytes[BYTES_W-1:HALF_W] * multiply_mant;
    end
  end

  // Add the halves
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      scale_req <= sum_req;
      scale_rate_en <= sum_rate_en;
      scale_shift <= sum_shift;
      scale_iops <= sum_iops;
      scale_product <= (PRODUCT_W'(part_high) << HALF_W) + PRODUCT_W'(part_low);
    end
  end

  // Scale to cycles, saturate, take the larger limit
  assign shifted   = scale_product >> scale_shift;
  assign bw_cost   = (shifted[PRODUCT_W-1:COST_W] != '0) ? '1 : shifted[COST_W-1:0];
  assign iops_wide = COST_W'(scale_iops);

  always_comb begin
    if (!scale_rate_en) begin
      cost = scale_req.bytes;
    end else if (bw_cost > iops_wide) begin
      cost = bw_cost;
    end else begin
      cost = iops_wide;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      out_req  <= scale_req;
      out_cost <= cost;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid && !scale_rate_en |-> cost == scale_req.bytes)
  else $error("fxn_rate_cost: unlimited namespace not costed by bytes");
`endif

endmodule
