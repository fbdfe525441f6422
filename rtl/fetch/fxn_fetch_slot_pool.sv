// Command slot free list

module fxn_fetch_slot_pool
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_SLOT = 512
) (
    input  logic  clk,
    input  logic  rst_n,
    output logic  alloc_valid,
    input  logic  alloc_take,
    output slot_t alloc_slot,
    input  logic  free_valid,
    input  slot_t free_slot
);

  localparam int unsigned PTR_W = $clog2(NUM_SLOT);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned AHEAD = 4;

  // Slots never handed out since reset come from a counter, because the RAM holds no reset state.
  logic [COUNT_W-1:0] fresh_next;
  logic fresh_left;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_pending;
  logic [PTR_W-1:0] read_data;

  logic ahead_in_ready;
  logic ahead_valid;
  logic ahead_take;
  logic [PTR_W-1:0] ahead_slot;
  logic [$clog2(AHEAD+1)-1:0] ahead_count;

  assign fresh_left  = fresh_next < COUNT_W'(NUM_SLOT);
  assign alloc_valid = fresh_left || ahead_valid;
  assign alloc_slot  = fresh_left ? slot_t'(fresh_next) : slot_t'(ahead_slot);
  assign ahead_take  = alloc_take && !fresh_left;

  // Hand out fresh slots first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next <= '0;
    end else if (alloc_take && fresh_left) begin
      fresh_next <= fresh_next + 1'b1;
    end
  end

  // Queue returned slots in the RAM
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(PTR_W)
  ) u_ram (
      .clk(clk),
      .write_en(free_valid),
      .write_addr(write_ptr),
      .write_data(free_slot[PTR_W-1:0]),
      .read_en(read_issue),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

  assign read_issue = (stored != '0) && (32'(ahead_count) + 32'(read_pending) < AHEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (free_valid) begin
        write_ptr <= (write_ptr == PTR_W'(NUM_SLOT - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= (read_ptr == PTR_W'(NUM_SLOT - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(free_valid) - COUNT_W'(read_issue);
      read_pending <= read_issue;
    end
  end

  // Keep a few slots ready ahead of the RAM latency
  fxn_lib_fifo #(
      .T(logic [PTR_W-1:0]),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(ahead_in_ready),
      .in_data(read_data),
      .out_valid(ahead_valid),
      .out_ready(ahead_take),
      .out_data(ahead_slot),
      .count(ahead_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("fxn_fetch_slot_pool: allocation from an empty pool");
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> ahead_in_ready)
  else $error("fxn_fetch_slot_pool: look-ahead overflow");
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> stored < COUNT_W'(NUM_SLOT))
  else $error("fxn_fetch_slot_pool: more slots returned than exist");
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> int'(free_slot) < NUM_SLOT)
  else $error("fxn_fetch_slot_pool: slot number out of range");

  // Follow which slots are out, and how long a returned slot takes to be offered
  logic [NUM_SLOT-1:0] out_slots;
  logic [1:0] offer_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slots  <= '0;
      offer_wait <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (alloc_take && (alloc_slot == slot_t'(s))) begin
          out_slots[s] <= 1'b1;
        end else if (free_valid && (free_slot == slot_t'(s))) begin
          out_slots[s] <= 1'b0;
        end
      end
      if (alloc_valid || (out_slots == '1)) begin
        offer_wait <= '0;
      end else if (offer_wait != 2'd3) begin
        offer_wait <= offer_wait + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> int'(alloc_slot) < NUM_SLOT && !out_slots[PTR_W'(alloc_slot)])
  else $error("fxn_fetch_slot_pool: slot %0d offered while in use", alloc_slot);
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> out_slots[PTR_W'(free_slot)])
  else $error("fxn_fetch_slot_pool: slot %0d returned while not in use", free_slot);
  assert property (@(posedge clk) disable iff (!rst_n) offer_wait != 2'd3)
  else $error("fxn_fetch_slot_pool: a free slot waited three cycles to be offered");
`endif

endmodule
