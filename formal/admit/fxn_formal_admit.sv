// Rate limiter admission bound proof harness

module fxn_formal_admit
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED,
    // Normalized cost of every piece, in 1/256 cycle
    parameter longint unsigned COST = 64'd1 << 20
) (
    input logic                        clk,
    input ns_cfg_t                     ns_cfg           [CFG.num_ns],
    input io_cfg_t                     io_cfg,
    input logic       [CFG.num_qp-1:0] sq_deleting,
    input logic                        adm_req_valid,
    input adm_req_t                    adm_req,
    input logic                        adm_cmd_ready,
    input logic                        piece_req_valid,
    input piece_req_t                  piece_req,
    input logic                        piece_gnt_ready,
    input logic                        win_release_valid,
    input bytes_t                      win_release_bytes
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam longint unsigned QUANTUM = 64'd1 << 18;
  localparam longint unsigned CREDIT_CAP = 64'd1 << 20;
  // Admissions of others that a namespace with tokens may see, as the specification gives it
  localparam longint unsigned ADMIT_LIMIT = (NUM_NS - 1)
      * (1 + ((COST + QUANTUM - 1) / QUANTUM) * ((CREDIT_CAP + COST - 1) / COST));
  localparam int unsigned WAIT_W = 8;

  logic rst_n;
  logic started;
  logic adm_req_ready;
  logic adm_cmd_valid;
  adm_cmd_t adm_cmd;
  logic piece_gnt_valid;
  ns_t piece_gnt_ns;

  logic [1:0] asked[NUM_NS];
  ns_cfg_t cfg_last[CFG.num_ns];
  logic cfg_steady;
  logic asked_ok;
  logic release_ok;
  logic [NUM_NS-1:0][WAIT_W-1:0] waited;

  fxn_rate #(
      .CFG(CFG)
  ) u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(sq_deleting),
      .tenant_hold('0),
      .free_ns('0),
      .adm_req_valid(adm_req_valid),
      .adm_req_ready(adm_req_ready),
      .adm_req(adm_req),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Count pieces asked for and not yet granted, at most two a namespace
  always_ff @(posedge clk) begin
    for (int n = 0; n < NUM_NS; n++) begin
      if (!rst_n) begin
        asked[n] <= '0;
      end else begin
        asked[n] <= asked[n] + 2'(piece_req_valid && (piece_req.ns == ns_t'(n)))
            - 2'(piece_gnt_valid && piece_gnt_ready && (piece_gnt_ns == ns_t'(n)));
      end
    end
  end

  always_comb begin
    asked_ok = (32'(piece_req.ns) < NUM_NS);
    for (int n = 0; n < NUM_NS; n++) begin
      if ((piece_req.ns == ns_t'(n)) && (asked[n] == 2'd2)) begin
        asked_ok = 1'b0;
      end
    end
  end

  assign release_ok = (u_rate.window_sum >= (BYTES_W + 1)'(win_release_bytes));

  // Hold the namespace table steady
  always_ff @(posedge clk) begin
    cfg_last <= ns_cfg;
  end

  always_comb begin
    cfg_steady = 1'b1;
    for (int n = 0; n < NUM_NS; n++) begin
      if (ns_cfg[n] != cfg_last[n]) begin
        cfg_steady = 1'b0;
      end
    end
  end

  // Environment, as the tracker and the data mover drive the rate limiter
  assume property (@(posedge clk) !rst_n || cfg_steady);
  assume property (@(posedge clk) !piece_req_valid || asked_ok);
  assume property (@(posedge clk) !win_release_valid || release_ok);

  // Give every piece the same cost, which fixes c and m of the bound
  assume property (@(posedge clk) !u_rate.enq_valid || (64'(u_rate.enq_entry.cost) == COST));

  // Count admissions of others while a namespace with tokens waits
  always_ff @(posedge clk) begin
    for (int n = 0; n < NUM_NS; n++) begin
      if (!rst_n || u_rate.taken[n] || !u_rate.pending[n] || !u_rate.tokens[n]) begin
        waited[n] <= '0;
      end else if (u_rate.select && (waited[n] != '1)) begin
        waited[n] <= waited[n] + 1'b1;
      end
    end
  end

  // A namespace whose next piece holds tokens is admitted before others are admitted A times
  assert property (@(posedge clk) !rst_n || (64'(waited[0]) < ADMIT_LIMIT));
  assert property (@(posedge clk) !rst_n || (64'(waited[1]) < ADMIT_LIMIT));

  // At this cost the lemmas below allow at most three
  assert property (@(posedge clk) !rst_n || ((waited[0] <= 8'd3) && (waited[1] <= 8'd3)));

  // Lemmas for the induction. A namespace's deficit, less a charge still on its way, lies in
  // (-COST, CREDIT_CAP]. While the waiting namespace has none, each admission of the other
  // moves their difference down by COST and a refill never moves it up.
  longint signed deficit[NUM_NS];
  longint signed settled[NUM_NS];
  logic [NUM_NS-1:0] deficit_sane;
  logic [NUM_NS-1:0] cost_sane;
  logic [NUM_NS-1:0] debt_bound;
  logic [NUM_NS-1:0] credit_bound;

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      deficit[n] = longint'(u_rate.deficit[n]);
      settled[n] = deficit[n];
      if (u_rate.charge_pending && (u_rate.charge_ns == NS_IDX_W'(n))) begin
        settled[n] = deficit[n] - longint'(COST);
      end
    end
    for (int n = 0; n < NUM_NS; n++) begin
      deficit_sane[n] = (deficit[n] <= longint'(CREDIT_CAP)) && (deficit[n] > -longint'(COST))
          && (settled[n] > -longint'(COST))
          && (!u_rate.eligible[n] || (deficit[n] > 0));
      cost_sane[n] = (u_rate.entry_count[n] <= 2'd2)
          && ((u_rate.entry_count[n] == '0) || (64'(u_rate.head[n].cost) == COST))
          && ((u_rate.entry_count[n] != 2'd2) || (64'(u_rate.second[n].cost) == COST));
      debt_bound[n] = (settled[n] > 0) || (longint'(COST) * longint'(waited[n])
          + settled[1-n] - settled[n] <= longint'(CREDIT_CAP + COST) - 1);
      credit_bound[n] = (settled[n] <= 0) || (waited[n] == '0) || (32'(waited[n])
          + 32'((settled[1-n] > 0) || u_rate.eligible[1-n]) <= 3);
    end
  end

  // Account for every piece asked for, in the cost pipeline, waiting, or selected
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  logic [NUM_NS-1:0][3:0] held;
  logic [NUM_NS-1:0] asked_agree;
  logic pipe_sane;

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      held[n] = 4'(u_rate.entry_count[n])
          + 4'(u_rate.u_cost.lookup_valid && (u_rate.u_cost.lookup_req.ns == ns_t'(n)))
          + 4'(u_rate.u_cost.charge_valid && (u_rate.u_cost.charge_req.ns == ns_t'(n)))
          + 4'(u_rate.u_cost.multiply_valid && (u_rate.u_cost.multiply_ns == ns_t'(n)))
          + 4'(u_rate.u_cost.sum_valid && (u_rate.u_cost.sum_ns == ns_t'(n)))
          + 4'(u_rate.u_cost.scale_valid && (u_rate.u_cost.scale_ns == ns_t'(n)))
          + 4'(u_rate.enq_valid && (u_rate.enq_ns_field == ns_t'(n)))
          + 4'(u_rate.charge_pending && (u_rate.charge_ns == NS_IDX_W'(n)));
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if ((32'(i) < 32'(u_rate.out_count)) && (u_rate.u_out_fifo.g_flops.storage[OUT_PTR_W'(
            u_rate.u_out_fifo.g_flops.read_ptr + OUT_PTR_W'(i))].ns == ns_t'(n))) begin
          held[n] = held[n] + 1'b1;
        end
      end
      asked_agree[n] = (held[n] == 4'(asked[n])) && (asked[n] <= 2'd2);
    end
  end

  assign pipe_sane = (!u_rate.u_cost.lookup_valid || (32'(u_rate.u_cost.lookup_req.ns) < NUM_NS))
      && (!u_rate.u_cost.charge_valid || (32'(u_rate.u_cost.charge_req.ns) < NUM_NS))
      && (!u_rate.u_cost.multiply_valid || (32'(u_rate.u_cost.multiply_ns) < NUM_NS))
      && (!u_rate.u_cost.sum_valid || (32'(u_rate.u_cost.sum_ns) < NUM_NS))
      && (!u_rate.u_cost.scale_valid || (32'(u_rate.u_cost.scale_ns) < NUM_NS))
      && (!u_rate.enq_valid || (32'(u_rate.enq_ns_field) < NUM_NS))
      && (u_rate.u_out_fifo.g_flops.write_ptr
      == OUT_PTR_W'(u_rate.u_out_fifo.g_flops.read_ptr + OUT_PTR_W'(u_rate.out_count)))
      && (32'(u_rate.out_count) + 32'(u_rate.charge_pending) + 32'(u_rate.credits) == OUT_DEPTH)
      && (u_rate.u_out_fifo.accepting || ((u_rate.out_count == '0) && !u_rate.charge_pending));

  assert property (@(posedge clk) !rst_n || (u_rate.held == '0));
  assert property (@(posedge clk) !rst_n || (u_rate.free_seen == '0));
  assert property (@(posedge clk) !rst_n || !u_rate.charge_pending || !u_rate.charge_free);
  assert property (@(posedge clk) !rst_n || (asked_agree == '1));
  assert property (@(posedge clk) !rst_n || pipe_sane);
  assert property (@(posedge clk) !rst_n || (u_rate.refill_level <= 4'd14));
  assert property (@(posedge clk) !rst_n || (deficit_sane == '1));
  assert property (@(posedge clk) !rst_n || (cost_sane == '1));
  assert property (@(posedge clk) !rst_n || !u_rate.charge_pending
      || ((deficit[u_rate.charge_ns] > 0) && (64'(u_rate.charge_entry.cost) == COST)));
  assert property (@(posedge clk) !rst_n || (debt_bound == '1));
  assert property (@(posedge clk) !rst_n || (credit_bound == '1));

endmodule
