// Completions parked on full CQs

module fxn_cpl_park
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_SLOT = 512,
    parameter int unsigned NUM_CQ   = 129
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               ctrl_en,
    input  logic  [NUM_CQ-1:0] cq_full,
    output logic  [NUM_CQ-1:0] parked,
    // Append from a refused reservation, which has priority
    input  logic               gnt_append_valid,
    input  slot_t              gnt_append_slot,
    input  qid_t               gnt_append_cq,
    // Append from the launch stage
    input  logic               launch_append_valid,
    output logic               launch_append_ready,
    input  slot_t              launch_append_slot,
    input  qid_t               launch_append_cq,
    // Oldest parked completion of a CQ that has room
    output logic               retry_valid,
    output slot_t              retry_slot,
    output qid_t               retry_cq,
    input  logic               retry_take,
    // End of the retry in flight
    input  logic               retry_pop,
    input  logic               retry_keep
);

  localparam int unsigned SLOT_AW = (NUM_SLOT > 1) ? $clog2(NUM_SLOT) : 1;
  localparam int unsigned CQ_AW = (NUM_CQ > 1) ? $clog2(NUM_CQ) : 1;
  localparam int unsigned CQ_SPAN = 2 ** CQ_AW;

  slot_t head[NUM_CQ];
  slot_t tail[NUM_CQ];
  logic retry_busy;
  logic [CQ_AW-1:0] busy_cq;
  logic [CQ_AW-1:0] retry_index;

  // Choose the appender
  logic append_valid;
  slot_t append_slot;
  logic [CQ_AW-1:0] append_cq;

  assign launch_append_ready = !gnt_append_valid;
  assign append_valid = gnt_append_valid || launch_append_valid;
  assign append_slot = gnt_append_valid ? gnt_append_slot : launch_append_slot;
  assign append_cq = gnt_append_valid ? CQ_AW'(gnt_append_cq) : CQ_AW'(launch_append_cq);

  logic unused_cq_bits;
  assign unused_cq_bits = ^{gnt_append_cq, launch_append_cq};

  // Link the new completion behind the tail
  logic next_write;
  slot_t next_read_data;
  logic pop_start;
  logic pop_finish;
  logic [CQ_AW-1:0] pop_cq;
  slot_t pop_forward_slot;
  logic pop_forward;
  logic pop_single;

  // Select table entries over the real CQs only, so any index reads a defined value
  logic [CQ_SPAN-1:0] parked_wide;
  slot_t append_tail;
  slot_t busy_head;
  slot_t busy_tail;
  slot_t retry_head;

  assign parked_wide = CQ_SPAN'(parked);

  always_comb begin
    append_tail = '0;
    busy_head   = '0;
    busy_tail   = '0;
    retry_head  = '0;
    for (int c = 0; c < NUM_CQ; c++) begin
      if (append_cq == CQ_AW'(c)) begin
        append_tail = tail[c];
      end
      if (busy_cq == CQ_AW'(c)) begin
        busy_head = head[c];
        busy_tail = tail[c];
      end
      if (retry_index == CQ_AW'(c)) begin
        retry_head = head[c];
      end
    end
  end

  assign next_write = append_valid && parked_wide[append_cq];
  assign pop_start  = retry_pop;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH($bits(slot_t))
  ) u_next_ram (
      .clk(clk),
      .write_en(next_write),
      .write_addr(SLOT_AW'(append_tail)),
      .write_data(append_slot),
      .read_en(pop_start),
      .read_addr(SLOT_AW'(busy_head)),
      .read_data(next_read_data)
  );

  // The head link is read in the cycle it may be written, so forward that write.
  // Only an append can move the tail before the pop ends, so test for one entry here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_finish  <= 1'b0;
      pop_forward <= 1'b0;
      pop_single  <= 1'b0;
    end else begin
      pop_finish <= pop_start;
      pop_forward <= pop_start && next_write && (append_tail == busy_head);
      pop_single  <= pop_start && (busy_head == busy_tail) &&
          !(append_valid && append_cq == busy_cq);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_start) begin
      pop_cq <= busy_cq;
      pop_forward_slot <= append_slot;
    end
  end

  // Head, tail and occupancy per CQ
  slot_t pop_next;
  assign pop_next = pop_forward ? pop_forward_slot : next_read_data;

  logic [NUM_CQ-1:0] empties;
  logic [NUM_CQ-1:0] advances;
  logic [NUM_CQ-1:0] appends;

  always_comb begin
    for (int c = 0; c < NUM_CQ; c++) begin
      empties[c]  = pop_finish && (pop_cq == CQ_AW'(c)) && pop_single;
      advances[c] = pop_finish && (pop_cq == CQ_AW'(c)) && !pop_single;
      appends[c]  = append_valid && (append_cq == CQ_AW'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= '0;
      for (int c = 0; c < NUM_CQ; c++) begin
        head[c] <= '0;
        tail[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CQ; c++) begin
        if (advances[c]) begin
          head[c] <= pop_next;
        end
        if (appends[c]) begin
          tail[c] <= append_slot;
          if (!parked[c] || empties[c]) begin
            head[c] <= append_slot;
          end
          parked[c] <= 1'b1;
        end else if (empties[c]) begin
          parked[c] <= 1'b0;
        end
      end
    end
  end

  // Retry one CQ at a time, draining every list while the controller is disabled
  logic [NUM_CQ-1:0] retry_request;
  logic retry_any;

  assign retry_request = parked & (~cq_full | {NUM_CQ{!ctrl_en}});

  fxn_cpl_pick #(
      .N(NUM_CQ),
      .GROUP(16)
  ) u_retry_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(retry_request),
      .advance(retry_take),
      .grant_valid(retry_any),
      .grant_index(retry_index)
  );

  assign retry_valid = retry_any && !retry_busy && !pop_finish;
  assign retry_slot = retry_head;
  assign retry_cq = qid_t'(retry_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_busy <= 1'b0;
      busy_cq <= '0;
    end else begin
      if (retry_take) begin
        retry_busy <= 1'b1;
        busy_cq <= retry_index;
      end else if (retry_keep || pop_finish) begin
        retry_busy <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) retry_take |-> retry_valid)
  else $error("fxn_cpl_park: retry taken while none is offered");
  assert property (@(posedge clk) disable iff (!rst_n) (retry_pop || retry_keep) |-> retry_busy)
  else $error("fxn_cpl_park: retry ended while none is in flight");
  assert property (@(posedge clk) disable iff (!rst_n) retry_pop |-> !retry_keep && parked_wide[busy_cq])
  else $error("fxn_cpl_park: pop of an empty list");
  assert property (@(posedge clk) disable iff (!rst_n) launch_append_valid && !launch_append_ready
                   |=> launch_append_valid)
  else $error("fxn_cpl_park: launch append withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> append_cq < CQ_AW'(NUM_CQ))
  else $error("fxn_cpl_park: append to a CQ past the last one");
  assert property (@(posedge clk) disable iff (!rst_n) pop_start |=> !pop_start)
  else $error("fxn_cpl_park: back-to-back pops");
`endif

endmodule
