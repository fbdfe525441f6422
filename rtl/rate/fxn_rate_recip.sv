// Rate reciprocal tables

module fxn_rate_recip
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned MANT_W = 17,
    localparam int unsigned SHIFT_W = 5,
    localparam int unsigned IOPS_COST_W = 21
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ns_cfg_t                   ns_cfg   [CFG.num_ns],
    // Per-namespace results, bandwidth mantissa 0 means no limit
    output logic    [     MANT_W-1:0] bw_mant  [CFG.num_ns],
    output logic    [    SHIFT_W-1:0] bw_shift [CFG.num_ns],
    output logic    [IOPS_COST_W-1:0] iops_cost[CFG.num_ns]
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned LIMIT_W = 24;
  localparam int unsigned LZ_W = 5;
  localparam int unsigned QUO_W = MANT_W + 1;
  localparam int unsigned REM_W = LIMIT_W + 1;
  localparam int unsigned ITER_W = 5;

  typedef enum logic [2:0] {
    RECIP_IDLE,
    RECIP_LOAD,
    RECIP_DIVIDE,
    RECIP_WRITE,
    RECIP_SETTLE
  } recip_state_e;

  recip_state_e state;
  logic [NUM_NS-1:0] dirty;
  logic [LIMIT_W-1:0] seen_bw[NUM_NS];
  logic [LIMIT_W-1:0] seen_iops[NUM_NS];

  logic [NS_IDX_W-1:0] pick_ns;
  logic [NS_IDX_W-1:0] work_ns;
  logic [LIMIT_W-1:0] work_bw;
  logic [LIMIT_W-1:0] work_iops;
  logic phase_iops;

  logic [LIMIT_W-1:0] operand;
  logic [LZ_W-1:0] operand_lz;
  logic [LIMIT_W-1:0] divisor;
  logic [LZ_W-1:0] divisor_lz;
  logic divisor_zero;
  logic [REM_W-1:0] remainder;
  logic [QUO_W-2:0] quotient;
  logic [ITER_W-1:0] iteration;
  logic step_ge;
  logic [QUO_W-1:0] quotient_next;
  logic [MANT_W-1:0] mant_clamped;
  logic [IOPS_COST_W-1:0] iops_scaled;

  logic [MANT_W-1:0] result_bw_mant;
  logic [SHIFT_W-1:0] result_bw_shift;
  logic [IOPS_COST_W-1:0] result_iops_cost;

  // Flag namespaces whose limits moved since their last division
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        dirty[n] <= (ns_cfg[n].bw_limit != seen_bw[n]) || (ns_cfg[n].iops_limit != seen_iops[n]);
      end
    end
  end

  // Pick the lowest dirty namespace
  always_comb begin
    pick_ns = '0;
    for (int n = NUM_NS - 1; n >= 0; n--) begin
      if (dirty[n]) begin
        pick_ns = NS_IDX_W'(n);
      end
    end
  end

  // Normalize the operand so its top bit is set
  assign operand = phase_iops ? work_iops : work_bw;

  always_comb begin
    operand_lz = '0;
    for (int b = 0; b < LIMIT_W; b++) begin
      if (operand[b]) begin
        operand_lz = LZ_W'(LIMIT_W - 1 - b);
      end
    end
  end

  // Divide 2^40 by the normalized divisor, one quotient bit a cycle
  assign step_ge = (remainder >= {1'b0, divisor});
  assign quotient_next = {quotient, step_ge};
  assign mant_clamped = quotient_next[QUO_W-1] ? '1 : quotient_next[MANT_W-1:0];

  // Scale the IOPS reciprocal to cycles per command
  always_comb begin
    if (divisor_lz >= LZ_W'(20)) begin
      iops_scaled = IOPS_COST_W'(mant_clamped) << (divisor_lz - LZ_W'(20));
    end else begin
      iops_scaled = IOPS_COST_W'(mant_clamped >> (LZ_W'(20) - divisor_lz));
    end
  end

  // Sequence the divisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RECIP_IDLE;
      work_ns <= '0;
      work_bw <= '0;
      work_iops <= '0;
      phase_iops <= 1'b0;
      divisor <= '0;
      divisor_lz <= '0;
      divisor_zero <= 1'b0;
      remainder <= '0;
      quotient <= '0;
      iteration <= '0;
      result_bw_mant <= '0;
      result_bw_shift <= '0;
      result_iops_cost <= '0;
    end else begin
      case (state)
        RECIP_IDLE: begin
          if (dirty != '0) begin
            work_ns <= pick_ns;
            work_bw <= ns_cfg[pick_ns].bw_limit;
            work_iops <= ns_cfg[pick_ns].iops_limit;
            phase_iops <= 1'b0;
            state <= RECIP_LOAD;
          end
        end
        RECIP_LOAD: begin
          divisor <= operand << operand_lz;
          divisor_lz <= operand_lz;
          divisor_zero <= (operand == '0);
          remainder <= REM_W'(1) << (LIMIT_W - 1);
          quotient <= '0;
          iteration <= ITER_W'(QUO_W - 1);
          state <= RECIP_DIVIDE;
        end
        RECIP_DIVIDE: begin
          remainder <= (step_ge ? remainder - {1'b0, divisor} : remainder) << 1;
          quotient  <= quotient_next[QUO_W-2:0];
          iteration <= iteration - 1'b1;
          if (iteration == '0) begin
            if (!phase_iops) begin
              result_bw_mant <= divisor_zero ? '0 : mant_clamped;
              result_bw_shift <= SHIFT_W'(30) - SHIFT_W'(divisor_lz);
              phase_iops <= 1'b1;
              state <= RECIP_LOAD;
            end else begin
              result_iops_cost <= divisor_zero ? '0 : iops_scaled;
              state <= RECIP_WRITE;
            end
          end
        end
        RECIP_WRITE: begin
          state <= RECIP_SETTLE;
        end
        default: begin
          state <= RECIP_IDLE;
        end
      endcase
    end
  end

  // Store results and the limits they came from
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        seen_bw[n]   <= '0;
        seen_iops[n] <= '0;
        bw_mant[n]   <= '0;
        bw_shift[n]  <= '0;
        iops_cost[n] <= '0;
      end
    end else if (state == RECIP_WRITE) begin
      seen_bw[work_ns]   <= work_bw;
      seen_iops[work_ns] <= work_iops;
      bw_mant[work_ns]   <= result_bw_mant;
      bw_shift[work_ns]  <= result_bw_shift;
      iops_cost[work_ns] <= result_iops_cost;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      state == RECIP_DIVIDE && !divisor_zero |-> divisor[LIMIT_W-1])
  else $error("fxn_rate_recip: divisor not normalized");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == RECIP_DIVIDE && !divisor_zero |-> remainder < {divisor, 1'b0})
  else $error("fxn_rate_recip: remainder out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == RECIP_WRITE |-> result_bw_mant == '0 || result_bw_shift inside {[7 : 30]})
  else $error("fxn_rate_recip: bandwidth shift out of range");
`endif

endmodule
