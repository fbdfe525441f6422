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

  typedef logic [COUNT_W-1:0] count_t;

  logic [SLOT_AW-1:0] issue_index;
  logic [SLOT_AW-1:0] rsp_index;
  logic [SLOT_AW-1:0] clear_index;

  assign issue_index = SLOT_AW'(issue_slot);
  assign rsp_index   = SLOT_AW'(rsp_slot);
  assign clear_index = SLOT_AW'(clear_slot);

  logic unused_slot_bits;
  assign unused_slot_bits = ^{issue_slot, rsp_slot, clear_slot};

  // Writes issued and writes answered per slot, each counted on and compared for equality
  logic issue_q;
  logic [SLOT_AW-1:0] issue_index_q;
  logic rsp_q;
  logic [SLOT_AW-1:0] rsp_index_q;
  count_t issued_read;
  count_t issued_copy_read;
  count_t answered_read;
  count_t issued_base;
  count_t issued_next;
  count_t issued_at_rsp;
  count_t answered_base;
  count_t answered_next;
  logic last_write;

  // Slots whose RAM words have not been written since reset, and so count zero
  logic [NUM_SLOT-1:0] issued_fresh;
  logic [NUM_SLOT-1:0] answered_fresh;

  // The writes of the last cycle, which a read in that cycle did not see
  logic issue_wrote;
  logic [SLOT_AW-1:0] issue_wrote_index;
  count_t issue_wrote_count;
  logic rsp_wrote;
  logic [SLOT_AW-1:0] rsp_wrote_index;
  count_t rsp_wrote_count;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(COUNT_W),
      .HOLD (1'b0)
  ) u_issued (
      .clk(clk),
      .write_en(issue_q),
      .write_addr(issue_index_q),
      .write_data(issued_next),
      .read_en(issue_valid),
      .read_addr(issue_index),
      .read_data(issued_read)
  );

  // Same words as u_issued, read at the answered slot
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(COUNT_W),
      .HOLD (1'b0)
  ) u_issued_copy (
      .clk(clk),
      .write_en(issue_q),
      .write_addr(issue_index_q),
      .write_data(issued_next),
      .read_en(rsp_valid),
      .read_addr(rsp_index),
      .read_data(issued_copy_read)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(COUNT_W),
      .HOLD (1'b0)
  ) u_answered (
      .clk(clk),
      .write_en(rsp_q),
      .write_addr(rsp_index_q),
      .write_data(answered_next),
      .read_en(rsp_valid),
      .read_addr(rsp_index),
      .read_data(answered_read)
  );

  // Count the issued write
  always_comb begin
    if (issue_wrote && (issue_wrote_index == issue_index_q)) begin
      issued_base = issue_wrote_count;
    end else if (issued_fresh[issue_index_q]) begin
      issued_base = '0;
    end else begin
      issued_base = issued_read;
    end
  end

  assign issued_next = issued_base + 1'b1;

  // Count the answered write, and compare with the writes issued up to its own cycle
  always_comb begin
    if (rsp_wrote && (rsp_wrote_index == rsp_index_q)) begin
      answered_base = rsp_wrote_count;
    end else if (answered_fresh[rsp_index_q]) begin
      answered_base = '0;
    end else begin
      answered_base = answered_read;
    end

    if (issue_q && (issue_index_q == rsp_index_q)) begin
      issued_at_rsp = issued_next;
    end else if (issue_wrote && (issue_wrote_index == rsp_index_q)) begin
      issued_at_rsp = issue_wrote_count;
    end else if (issued_fresh[rsp_index_q]) begin
      issued_at_rsp = '0;
    end else begin
      issued_at_rsp = issued_copy_read;
    end
  end

  assign answered_next = answered_base + 1'b1;
  assign last_write = rsp_q && (answered_next == issued_at_rsp);

  always_ff @(posedge clk) begin
    issue_index_q <= issue_index;
    rsp_index_q <= rsp_index;
    issue_wrote_index <= issue_index_q;
    issue_wrote_count <= issued_next;
    rsp_wrote_index <= rsp_index_q;
    rsp_wrote_count <= answered_next;
  end

  // Set busy with the issue, and clear it a cycle after the last response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      rsp_q <= 1'b0;
      issue_wrote <= 1'b0;
      rsp_wrote <= 1'b0;
      issued_fresh <= '1;
      answered_fresh <= '1;
      busy <= '0;
      err <= '0;
    end else begin
      issue_q <= issue_valid;
      rsp_q <= rsp_valid;
      issue_wrote <= issue_q;
      rsp_wrote <= rsp_q;
      if (issue_q) begin
        issued_fresh[issue_index_q] <= 1'b0;
      end
      if (rsp_q) begin
        answered_fresh[rsp_index_q] <= 1'b0;
      end
      if (last_write) begin
        busy[rsp_index_q] <= 1'b0;
      end
      if (issue_valid) begin
        busy[issue_index] <= 1'b1;
      end
      if (clear_valid) begin
        err[clear_index] <= 1'b0;
      end
      if (rsp_valid && rsp_err) begin
        err[rsp_index] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Outstanding writes per slot, counted as before the counters moved to RAM
  count_t outstanding[NUM_SLOT];
  logic [NUM_SLOT-1:0] busy_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        outstanding[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        outstanding[s] <= outstanding[s] + count_t'(issue_valid && (issue_index == SLOT_AW'(s)))
            - count_t'(rsp_valid && (rsp_index == SLOT_AW'(s)));
      end
    end
  end

  // Busy may only lag the count in the cycle after a slot's last response
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      busy_wrong[s] = (busy[s] != (outstanding[s] != '0))
          && !(busy[s] && rsp_q && (rsp_index_q == SLOT_AW'(s)));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) busy_wrong == '0)
  else $error("fxn_cpl_wcount: busy flags %h differ from the outstanding writes", busy_wrong);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !(issue_valid && issue_index == rsp_index) |->
                   outstanding[rsp_index] != '0)
  else $error("fxn_cpl_wcount: write response for a slot with no write outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |-> outstanding[issue_index] != '1)
  else $error("fxn_cpl_wcount: write counter overflow");
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !busy[clear_index])
  else $error("fxn_cpl_wcount: new command in a slot with writes outstanding");
`endif

endmodule
