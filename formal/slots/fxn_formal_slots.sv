// Command slot pool proof harness

module fxn_formal_slots
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_SLOT = 8,
    // Cycles a free slot may take to reach the allocation port
    parameter int unsigned ALLOC_BOUND = 3
) (
    input logic  clk,
    input logic  alloc_take,
    input logic  free_valid,
    input slot_t free_slot
);

  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned WAIT_W = $clog2(ALLOC_BOUND + 1);

  logic rst_n;
  logic started;
  logic alloc_valid;
  slot_t alloc_slot;
  logic [NUM_SLOT-1:0] in_use;
  logic [WAIT_W-1:0] empty_wait;
  logic alloc_fresh;
  logic free_owned;
  logic free_double;

  // Where each slot is kept, for the induction
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_IDX_W = $clog2(AHEAD);
  logic [SLOT_IDX_W+1:0] copies[NUM_SLOT];
  logic [NUM_SLOT-1:0] kept_once;
  logic [SLOT_IDX_W-1:0] ram_entry[NUM_SLOT];
  logic [SLOT_IDX_W-1:0] ahead_entry[AHEAD];
  logic pointers_agree;

  fxn_fetch_slot_pool #(
      .NUM_SLOT(NUM_SLOT)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_take(alloc_take),
      .alloc_slot(alloc_slot),
      .free_valid(free_valid),
      .free_slot(free_slot)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Mark slots from allocation to free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (alloc_take && (alloc_slot == slot_t'(s))) begin
          in_use[s] <= 1'b1;
        end else if (free_valid && (free_slot == slot_t'(s))) begin
          in_use[s] <= 1'b0;
        end
      end
    end
  end

  assign free_owned  = (32'(free_slot) < NUM_SLOT) && in_use[SLOT_IDX_W'(free_slot)];
  assign free_double = alloc_take && free_valid && (alloc_slot == free_slot);
  assign alloc_fresh = (32'(alloc_slot) < NUM_SLOT) && !in_use[SLOT_IDX_W'(alloc_slot)];

  // Environment, as fetch and completion use the pool
  assume property (@(posedge clk) !alloc_take || alloc_valid);
  assume property (@(posedge clk) !free_valid || free_owned);

  // Count the cycles with a slot free and none offered
  always_ff @(posedge clk) begin
    if (!rst_n || alloc_valid || (in_use == '1)) begin
      empty_wait <= '0;
    end else if (empty_wait != WAIT_W'(ALLOC_BOUND)) begin
      empty_wait <= empty_wait + 1'b1;
    end
  end

  // Count the copies of every slot across the pool and its users
  for (genvar e = 0; e < NUM_SLOT; e++) begin : g_ram_entry
    assign ram_entry[e] = u_pool.u_ram.g_flops.storage[e];
  end

  for (genvar e = 0; e < AHEAD; e++) begin : g_ahead_entry
    assign ahead_entry[e] = u_pool.u_ahead.g_flops.storage[e];
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      copies[s] = (SLOT_IDX_W + 2)'(in_use[s]);
      if (32'(u_pool.fresh_next) <= s) begin
        copies[s] = copies[s] + 1'b1;
      end
      for (int i = 0; i < NUM_SLOT; i++) begin
        if ((32'(i) < 32'(u_pool.stored))
            && (ram_entry[SLOT_IDX_W'(u_pool.read_ptr + SLOT_IDX_W'(i))] == SLOT_IDX_W'(s))) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      if (u_pool.read_pending && (u_pool.read_data == SLOT_IDX_W'(s))) begin
        copies[s] = copies[s] + 1'b1;
      end
      for (int i = 0; i < AHEAD; i++) begin
        if ((32'(i) < 32'(u_pool.ahead_count))
            && (ahead_entry[AHEAD_IDX_W'(u_pool.u_ahead.g_flops.read_ptr + AHEAD_IDX_W'(i))]
            == SLOT_IDX_W'(s))) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      kept_once[s] = (copies[s] == 1);
    end
  end

  assign pointers_agree = (32'(u_pool.fresh_next) <= NUM_SLOT)
      && (32'(u_pool.stored) <= NUM_SLOT)
      && (u_pool.write_ptr == SLOT_IDX_W'(u_pool.read_ptr + SLOT_IDX_W'(u_pool.stored)))
      && (32'(u_pool.ahead_count) + 32'(u_pool.read_pending) <= AHEAD)
      && (u_pool.u_ahead.accepting || !u_pool.read_pending)
      && (u_pool.u_ahead.g_flops.write_ptr
      == AHEAD_IDX_W'(u_pool.u_ahead.g_flops.read_ptr + AHEAD_IDX_W'(u_pool.ahead_count)));

  // Keep every slot in exactly one place
  assert property (@(posedge clk) !rst_n || (kept_once == '1));
  assert property (@(posedge clk) !rst_n || pointers_agree);

  // Offer only slots that are not in use
  assert property (@(posedge clk) !rst_n || !alloc_valid || alloc_fresh);

  // Never hand out a slot in the cycle that it comes back
  assert property (@(posedge clk) !rst_n || !free_double);

  // Offer a free slot within the bound, which holds because a slot still in the RAM is on its way
  assert property (@(posedge clk) !rst_n || (empty_wait == '0) || u_pool.read_pending || alloc_valid
      || (in_use == '1));
  assert property (@(posedge clk) !rst_n || (empty_wait < 2) || alloc_valid || (in_use == '1));
  assert property (@(posedge clk) !rst_n || (empty_wait != WAIT_W'(ALLOC_BOUND)));

endmodule
