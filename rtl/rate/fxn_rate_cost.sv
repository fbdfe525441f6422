// Piece charges and normalized cost

module fxn_rate_cost
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type PIECE_REQ_T = piece_req_t,
    localparam int unsigned MANT_W = 17,
    localparam int unsigned SHIFT_W = 5,
    localparam int unsigned IOPS_COST_W = 21,
    localparam int unsigned COST_W = 32,
    localparam int unsigned PIECE_BYTES_W = 17,
    localparam int unsigned RATIO_W = 9,
    localparam int unsigned BYTE_CHARGE_W = PIECE_BYTES_W + RATIO_W,
    localparam int unsigned SHARE_FRACTION_W = 15,
    localparam int unsigned SHARE_W = SHARE_FRACTION_W + 1,
    localparam int unsigned CMD_CHARGE_W = SHARE_W + RATIO_W - 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ns_cfg_t                        ns_cfg         [CFG.num_ns],
    input  logic       [       MANT_W-1:0] bw_mant        [CFG.num_ns],
    input  logic       [      SHIFT_W-1:0] bw_shift       [CFG.num_ns],
    input  logic       [  IOPS_COST_W-1:0] iops_cost      [CFG.num_ns],
    input  logic                           in_valid,
    input  PIECE_REQ_T                     in_req,
    output logic                           out_valid,
    output ns_t                            out_ns,
    // Byte charges in sixteenths of a byte, command charges in 2^-15 command
    output logic       [BYTE_CHARGE_W-1:0] out_total_bytes,
    output logic       [PIECE_BYTES_W-1:0] out_bytes,
    output logic       [ CMD_CHARGE_W-1:0] out_total_cmds,
    output logic       [      SHARE_W-1:0] out_write_cmds,
    output logic       [              3:0] out_mask,
    // Costs of the two limits, in 1/256 cycle, before the larger is taken
    output logic       [       COST_W-1:0] out_bw_cost,
    output logic       [       COST_W-1:0] out_iops_cost
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned HALF_W = BYTE_CHARGE_W / 2;
  localparam int unsigned PART_W = (BYTE_CHARGE_W - HALF_W) + MANT_W;
  localparam int unsigned PRODUCT_W = BYTE_CHARGE_W + MANT_W;
  localparam int unsigned IOPS_PRODUCT_W = RATIO_W + IOPS_COST_W;
  localparam int unsigned FRACTION_W = 4;
  // Costs carry eight fraction bits of a cycle, so small costs keep their ratios
  localparam int unsigned COST_FRACTION_W = 8;
  localparam logic [RATIO_W-1:0] RATIO_ONE = RATIO_W'(16);

  // Reciprocal of the command length from a table of 1 / (1 + index / 64)
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned RECIP_FRACTION_W = 12;
  localparam int unsigned RECIP_W = RECIP_FRACTION_W + 1;
  localparam int unsigned EXP_W = $clog2(CMD_BLOCKS_W);
  localparam int unsigned BLOCKS_PRODUCT_W = CMD_BLOCKS_W + RECIP_W;
  // The product scaled to 2^-15 command before the shift by the exponent
  localparam int unsigned SCALE_LEFT = SHARE_FRACTION_W - RECIP_FRACTION_W;
  localparam int unsigned SCALED_W = BLOCKS_PRODUCT_W + SCALE_LEFT;
  localparam logic [SHARE_W-1:0] SHARE_ONE = SHARE_W'(1) << SHARE_FRACTION_W;
  localparam int unsigned TOTAL_SHARE_W = SHARE_W + RATIO_W;
  localparam int unsigned COST_HALF_W = SHARE_W / 2;
  localparam int unsigned COST_PART_W = IOPS_PRODUCT_W + COST_HALF_W;
  localparam int unsigned COST_PRODUCT_W = IOPS_PRODUCT_W + SHARE_W;
  // Sixteenths of a command times cycles per command, times 2^15, down to 1/256 cycle
  localparam int unsigned COST_DROP = FRACTION_W + SHARE_FRACTION_W - COST_FRACTION_W;

  // Bucket order in the mask
  localparam int unsigned TOTAL_BYTES = 0;
  localparam int unsigned WRITE_BYTES = 1;
  localparam int unsigned TOTAL_CMDS = 2;
  localparam int unsigned WRITE_CMDS = 3;

  logic [RECIP_W-1:0] recip_table[2**INDEX_W];

  logic lookup_valid;
  PIECE_REQ_T lookup_req;
  logic [NS_IDX_W-1:0] lookup_ns;
  logic [EXP_W-1:0] lookup_exponent;
  cmd_blocks_t lookup_normalized;
  logic [INDEX_W-1:0] lookup_index;
  logic unused_lookup;

  logic charge_valid;
  PIECE_REQ_T charge_req;
  logic charge_rate_en;
  logic charge_bw_on;
  logic charge_iops_on;
  logic [7:0] charge_wrbwr;
  logic [7:0] charge_wriops;
  logic [MANT_W-1:0] charge_mant;
  logic [SHIFT_W-1:0] charge_shift;
  logic [IOPS_COST_W-1:0] charge_iops;
  logic [RECIP_W-1:0] charge_recip;
  logic [EXP_W-1:0] charge_exponent;
  cmd_blocks_t charge_blocks;
  logic [PIECE_BYTES_W-1:0] charge_bytes;
  logic [RATIO_W-1:0] bw_ratio;
  logic [RATIO_W-1:0] cmd_ratio;
  logic writes_media;
  logic reads_media;

  logic multiply_valid;
  ns_t multiply_ns;
  logic multiply_rate_en;
  logic [MANT_W-1:0] multiply_mant;
  logic [SHIFT_W-1:0] multiply_shift;
  logic [BYTE_CHARGE_W-1:0] multiply_total_bytes;
  logic [PIECE_BYTES_W-1:0] multiply_bytes;
  logic [RATIO_W-1:0] multiply_cmds;
  logic [3:0] multiply_mask;
  logic [BYTE_CHARGE_W-1:0] multiply_bw_charge;
  logic [EXP_W-1:0] multiply_exponent;
  logic [BLOCKS_PRODUCT_W-1:0] multiply_before;
  logic [BLOCKS_PRODUCT_W-1:0] multiply_after;
  logic [BLOCKS_PRODUCT_W-1:0] multiply_piece;
  logic [IOPS_PRODUCT_W-1:0] multiply_iops_product;

  logic sum_valid;
  ns_t sum_ns;
  logic sum_rate_en;
  logic [SHIFT_W-1:0] sum_shift;
  logic [BYTE_CHARGE_W-1:0] sum_total_bytes;
  logic [PIECE_BYTES_W-1:0] sum_bytes;
  logic [RATIO_W-1:0] sum_cmds;
  logic [3:0] sum_mask;
  logic [PART_W-1:0] part_low;
  logic [PART_W-1:0] part_high;
  logic [SHARE_W-1:0] share_before;
  logic [SHARE_W-1:0] share_after;
  logic [SHARE_W-1:0] share_piece;
  logic [IOPS_PRODUCT_W-1:0] sum_iops_product;
  logic [SHARE_W-1:0] ceil_before;
  logic [SHARE_W-1:0] ceil_after;
  logic [SHARE_W-1:0] floor_piece;

  logic scale_valid;
  ns_t scale_ns;
  logic scale_rate_en;
  logic [SHIFT_W-1:0] scale_shift;
  logic [BYTE_CHARGE_W-1:0] scale_total_bytes;
  logic [PIECE_BYTES_W-1:0] scale_bytes;
  logic [3:0] scale_mask;
  logic [PRODUCT_W-1:0] scale_product;
  logic [TOTAL_SHARE_W-1:0] total_before;
  logic [TOTAL_SHARE_W-1:0] total_after;
  logic [SHARE_W-1:0] scale_write_cmds;
  logic [COST_PART_W-1:0] cost_low;
  logic [COST_PART_W-1:0] cost_high;

  logic [PRODUCT_W-1:0] shifted;
  logic [COST_W-1:0] bw_cost;
  logic [COST_PRODUCT_W-1:0] iops_product;
  logic [COST_PRODUCT_W-1:0] iops_shifted;
  logic [COST_W-1:0] iops_cost_cycles;
  logic [CMD_CHARGE_W-1:0] total_cmds;

  // Build the reciprocal table, each entry rounded up so a share never falls short
  for (genvar i = 0; i < 2 ** INDEX_W; i++) begin : g_recip
    assign recip_table[i] = RECIP_W'(((1 << (RECIP_FRACTION_W + INDEX_W)) + (2 ** INDEX_W) + i - 1)
        / ((2 ** INDEX_W) + i));
  end

  assign lookup_ns = NS_IDX_W'(lookup_req.ns);

  // Advance the valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      charge_valid <= 1'b0;
      multiply_valid <= 1'b0;
      sum_valid <= 1'b0;
      scale_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      lookup_valid <= in_valid;
      charge_valid <= lookup_valid;
      multiply_valid <= charge_valid;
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

  // Normalize the command length and take the table index below its top bit
  always_comb begin
    lookup_exponent = '0;
    for (int b = 0; b < CMD_BLOCKS_W; b++) begin
      if (lookup_req.command_blocks[b]) begin
        lookup_exponent = EXP_W'(b);
      end
    end
  end

  assign lookup_normalized = lookup_req.command_blocks << (EXP_W'(CMD_BLOCKS_W - 1) - lookup_exponent);
  assign lookup_index = lookup_normalized[CMD_BLOCKS_W-2-:INDEX_W];
  assign unused_lookup = ^{lookup_normalized[CMD_BLOCKS_W-1],
      lookup_normalized[CMD_BLOCKS_W-2-INDEX_W:0], charge_req.first, charge_req.command_blocks};

  // Look up the namespace limits and reciprocals
  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      charge_req <= lookup_req;
      charge_rate_en <= ns_cfg[lookup_ns].rate_en;
      charge_bw_on <= ns_cfg[lookup_ns].bw_limit != '0;
      charge_iops_on <= ns_cfg[lookup_ns].iops_limit != '0;
      charge_wrbwr <= ns_cfg[lookup_ns].wr_bw_ratio;
      charge_wriops <= ns_cfg[lookup_ns].wr_iops_ratio;
      charge_mant <= bw_mant[lookup_ns];
      charge_shift <= bw_shift[lookup_ns];
      charge_iops <= iops_cost[lookup_ns];
      charge_recip <= recip_table[lookup_index];
      charge_exponent <= lookup_exponent;
      charge_blocks <= lookup_req.left_before - lookup_req.left_after;
    end
  end

  // Pick the ratios of the piece's kind
  assign charge_bytes = PIECE_BYTES_W'(charge_req.bytes);
  assign writes_media = charge_req.is_write || charge_req.fused || charge_req.copy;
  assign reads_media  = !charge_req.is_write || charge_req.fused || charge_req.copy;

  always_comb begin
    if (writes_media && reads_media) begin
      bw_ratio = RATIO_ONE + RATIO_W'(charge_wrbwr);
    end else if (writes_media) begin
      bw_ratio = RATIO_W'(charge_wrbwr);
    end else begin
      bw_ratio = RATIO_ONE;
    end
    if (charge_req.fused) begin
      cmd_ratio = RATIO_ONE + RATIO_W'(charge_wriops);
    end else if (writes_media) begin
      cmd_ratio = RATIO_W'(charge_wriops);
    end else begin
      cmd_ratio = RATIO_ONE;
    end
  end

  // Multiply the bytes by the write bandwidth ratio and the block counts by the reciprocal
  always_ff @(posedge clk) begin
    if (charge_valid) begin
      multiply_ns <= charge_req.ns;
      multiply_rate_en <= charge_rate_en;
      multiply_mant <= charge_bw_on ? charge_mant : '0;
      multiply_shift <= charge_shift;
      multiply_total_bytes <= charge_bytes * bw_ratio;
      multiply_bytes <= charge_bytes;
      multiply_cmds <= cmd_ratio;
      multiply_mask[TOTAL_BYTES] <= charge_rate_en && charge_bw_on && (charge_bytes != '0);
      multiply_mask[WRITE_BYTES] <= charge_rate_en && charge_bw_on && (charge_bytes != '0)
          && writes_media;
      multiply_mask[TOTAL_CMDS] <= charge_rate_en && charge_iops_on && (charge_blocks != '0);
      multiply_mask[WRITE_CMDS] <= charge_rate_en && charge_iops_on && (charge_blocks != '0)
          && writes_media;
      multiply_exponent <= charge_exponent;
      multiply_before <= BLOCKS_PRODUCT_W'(charge_req.left_before) * BLOCKS_PRODUCT_W'(charge_recip);
      multiply_after <= BLOCKS_PRODUCT_W'(charge_req.left_after) * BLOCKS_PRODUCT_W'(charge_recip);
      multiply_piece <= BLOCKS_PRODUCT_W'(charge_blocks) * BLOCKS_PRODUCT_W'(charge_recip);
      multiply_iops_product <= IOPS_PRODUCT_W'(cmd_ratio)
          * IOPS_PRODUCT_W'(charge_iops_on ? charge_iops : '0);
    end
  end

  // Normalize by the larger byte charge, which is the write bytes when WRBWR is below one
  always_comb begin
    if ((BYTE_CHARGE_W'(multiply_bytes) << FRACTION_W) > multiply_total_bytes) begin
      multiply_bw_charge = BYTE_CHARGE_W'(multiply_bytes) << FRACTION_W;
    end else begin
      multiply_bw_charge = multiply_total_bytes;
    end
  end

  // Scale the command shares to 2^-15 command. The blocks still to come are rounded up
  // and capped at one command, so the shares of a command's pieces add up to exactly one.
  function automatic logic [SHARE_W-1:0] share(input logic [BLOCKS_PRODUCT_W-1:0] product,
                                               input logic [EXP_W-1:0] exponent,
                                               input logic round_up);
    logic [SCALED_W-1:0] scaled;
    logic [SCALED_W-1:0] whole;
    logic [SCALED_W-1:0] rest;
    scaled = SCALED_W'(product) << SCALE_LEFT;
    whole  = scaled >> exponent;
    rest   = scaled & ~(SCALED_W'('1) << exponent);
    if (whole >= SCALED_W'(SHARE_ONE)) begin
      share = SHARE_ONE;
    end else if (round_up && (rest != '0)) begin
      share = SHARE_W'(whole) + 1'b1;
    end else begin
      share = SHARE_W'(whole);
    end
  endfunction

  assign ceil_before = share(multiply_before, multiply_exponent, 1'b1);
  assign ceil_after  = share(multiply_after, multiply_exponent, 1'b1);
  assign floor_piece = share(multiply_piece, multiply_exponent, 1'b0);

  // Multiply the byte charge by the reciprocal, in two halves
  always_ff @(posedge clk) begin
    if (multiply_valid) begin
      sum_ns <= multiply_ns;
      sum_rate_en <= multiply_rate_en;
      sum_shift <= multiply_shift;
      sum_total_bytes <= multiply_total_bytes;
      sum_bytes <= multiply_bytes;
      sum_cmds <= multiply_cmds;
      sum_mask <= multiply_mask;
      part_low <= PART_W'(multiply_bw_charge[HALF_W-1:0]) * PART_W'(multiply_mant);
      part_high <= PART_W'(multiply_bw_charge[BYTE_CHARGE_W-1:HALF_W]) * PART_W'(multiply_mant);
      share_before <= ceil_before;
      share_after <= ceil_after;
      share_piece <= floor_piece;
      sum_iops_product <= multiply_iops_product;
    end
  end

  // Add the byte halves, weight the shares, and split the command cost product
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      scale_ns <= sum_ns;
      scale_rate_en <= sum_rate_en;
      scale_shift <= sum_shift;
      scale_total_bytes <= sum_total_bytes;
      scale_bytes <= sum_bytes;
      scale_mask <= sum_mask;
      scale_product <= (PRODUCT_W'(part_high) << HALF_W) + PRODUCT_W'(part_low);
      total_before <= TOTAL_SHARE_W'(sum_cmds) * TOTAL_SHARE_W'(share_before);
      total_after <= TOTAL_SHARE_W'(sum_cmds) * TOTAL_SHARE_W'(share_after);
      scale_write_cmds <= share_before - share_after;
      cost_low <= COST_PART_W'(sum_iops_product) * COST_PART_W'(share_piece[COST_HALF_W-1:0]);
      cost_high <= COST_PART_W'(sum_iops_product)
          * COST_PART_W'(share_piece[SHARE_W-1:COST_HALF_W]);
    end
  end

  // Scale both costs to cycles and saturate
  assign shifted = scale_product >> (PRODUCT_W'(scale_shift) + PRODUCT_W'(FRACTION_W) -
      PRODUCT_W'(COST_FRACTION_W));
  assign bw_cost = (shifted[PRODUCT_W-1:COST_W] != '0) ? '1 : shifted[COST_W-1:0];
  assign iops_product = (COST_PRODUCT_W'(cost_high) << COST_HALF_W) + COST_PRODUCT_W'(cost_low);
  assign iops_shifted = iops_product >> COST_DROP;
  assign iops_cost_cycles = (iops_shifted[COST_PRODUCT_W-1:COST_W] != '0) ? '1
      : iops_shifted[COST_W-1:0];

  // Round each weighted share up to 2^-15 command, which keeps the command total exact
  assign total_cmds = CMD_CHARGE_W'((total_before >> FRACTION_W) - (total_after >> FRACTION_W)
      + TOTAL_SHARE_W'(total_before[FRACTION_W-1:0] != '0)
      - TOTAL_SHARE_W'(total_after[FRACTION_W-1:0] != '0));

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      out_ns <= scale_ns;
      out_total_bytes <= scale_total_bytes;
      out_bytes <= scale_bytes;
      out_total_cmds <= total_cmds;
      out_write_cmds <= scale_write_cmds;
      out_mask <= scale_mask;
      out_bw_cost <= scale_rate_en ? bw_cost : COST_W'(scale_bytes) << COST_FRACTION_W;
      out_iops_cost <= scale_rate_en ? iops_cost_cycles : '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_req.bytes <= bytes_t'(1 << (PIECE_BYTES_W - 1)))
  else $error("fxn_rate_cost: piece larger than 64 KiB");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(in_req.ns) < NUM_NS)
  else $error("fxn_rate_cost: namespace out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_req.left_after <= in_req.left_before
      && in_req.left_before <= in_req.command_blocks && in_req.command_blocks != '0)
  else $error("fxn_rate_cost: piece outside its command");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_req.first == (in_req.left_before == in_req.command_blocks))
  else $error("fxn_rate_cost: first piece does not start its command");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_req.fused |-> in_req.first && in_req.left_after == '0)
  else $error("fxn_rate_cost: fused pair split into pieces");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_req.copy |-> in_req.is_write && !in_req.fused)
  else $error("fxn_rate_cost: Copy destination piece not sent as a write");
  assert property (@(posedge clk) disable iff (!rst_n)
      scale_valid && !scale_rate_en |-> scale_mask == '0)
  else $error("fxn_rate_cost: unlimited namespace charged to a bucket");
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> share_after <= share_before && share_before <= SHARE_ONE)
  else $error("fxn_rate_cost: command shares out of order");
`endif

endmodule
