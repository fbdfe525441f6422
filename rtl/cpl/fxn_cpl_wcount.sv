// Completion write-response counters

module fxn_cpl_wcount
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_SLOT = 512,
    parameter int unsigned COUNT_W  = 10
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // New command in a slot
    input  logic                 clear_valid,
    input  slot_t                clear_slot,
    // Data write issued and answered
    input  logic                 issue_valid,
    input  slot_t                issue_slot,
    input  logic                 rsp_valid,
    input  slot_t                rsp_slot,
    input  logic                 rsp_err,
    // Per-slot state
    output logic  [NUM_SLOT-1:0] busy,
    output logic  [NUM_SLOT-1:0] err
);

  localparam int unsigned SLOT_AW = (NUM_SLOT > 1) ? $clog2(NUM_SLOT) : 1;

  logic [COUNT_W-1:0] count[NUM_SLOT];
  logic [SLOT_AW-1:0] issue_index;
  logic [SLOT_AW-1:0] rsp_index;
  logic [SLOT_AW-1:0] clear_index;

  assign issue_index = SLOT_AW'(issue_slot);
  assign rsp_index   = SLOT_AW'(rsp_slot);
  assign clear_index = SLOT_AW'(clear_slot);

  logic unused_slot_bits;
  assign unused_slot_bits = ^{issue_slot, rsp_slot, clear_slot};

  // Count issued minus answered writes per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        count[s] <= '0;
      end
      err <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (issue_valid && issue_index == SLOT_AW'(s) && !(rsp_valid && rsp_index == SLOT_AW'(s))) begin
          count[s] <= count[s] + 1'b1;
        end else if (rsp_valid && rsp_index == SLOT_AW'(s) &&
                     !(issue_valid && issue_index == SLOT_AW'(s))) begin
          count[s] <= count[s] - 1'b1;
        end
      end
      if (clear_valid) begin
        err[clear_index] <= 1'b0;
      end
      if (rsp_valid && rsp_err) begin
        err[rsp_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      busy[s] = (count[s] != '0);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !(issue_valid && issue_index == rsp_index) |-> busy[rsp_index])
  else $error("fxn_cpl_wcount: write response for a slot with no write outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> count[issue_index] != '1)
  else $error("fxn_cpl_wcount: write counter overflow");
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !busy[clear_index])
  else $error("fxn_cpl_wcount: new command in a slot with writes outstanding");
`endif

endmodule
