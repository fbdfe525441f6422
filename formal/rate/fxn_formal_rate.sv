// Rate limiter proof harness

module fxn_formal_rate
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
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
  localparam int unsigned NUM_KIND = 4;
  localparam int unsigned LEVEL_W = 38;

  typedef logic signed [LEVEL_W-1:0] level_t;

  logic rst_n;
  logic started;
  logic adm_req_ready;
  logic adm_cmd_valid;
  adm_cmd_t adm_cmd;
  logic piece_gnt_valid;
  ns_t piece_gnt_ns;
  logic unused_gnt_free;

  logic [1:0] asked[NUM_NS];
  level_t last_charge[NUM_KIND][NUM_NS];
  logic [NUM_KIND-1:0] within_debt[NUM_NS];
  logic [NUM_KIND-1:0] charge_covered;
  logic [NUM_KIND-1:0] positive_agrees[NUM_NS];
  logic [NUM_KIND-1:0] level_sane[NUM_NS];
  logic [NUM_KIND-1:0] refill_sane;
  ns_cfg_t cfg_last[CFG.num_ns];
  logic cfg_steady;
  logic asked_ok;
  logic release_ok;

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
      .piece_gnt_free(unused_gnt_free),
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

  // Hold the namespace table steady, so a Hard setting never changes under a selected piece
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

  assume property (@(posedge clk) !rst_n || cfg_steady);
  assume property (@(posedge clk) !piece_req_valid || asked_ok);
  assume property (@(posedge clk) !win_release_valid || release_ok);

  // Remember the last charge of every bucket
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_KIND; k++) begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (!rst_n) begin
          last_charge[k][n] <= '0;
        end else if (u_rate.u_bucket.write_charge[k]
            && (u_rate.u_bucket.charge_index == NS_IDX_W'(n))) begin
          last_charge[k][n] <= u_rate.u_bucket.charge_units[k];
        end
      end
    end
  end

  // Compare each bucket with the debt of its last charge
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      for (int k = 0; k < NUM_KIND; k++) begin
        within_debt[n][k] = (u_rate.u_bucket.bucket[k][n] >= -last_charge[k][n]);
        level_sane[n][k] = (u_rate.u_bucket.bucket[k][n] <= (level_t'(1) <<< 33))
            && (last_charge[k][n] >= 0) && (last_charge[k][n] < (level_t'(1) <<< 32));
        positive_agrees[n][k] = u_rate.u_bucket.positive[n][k] == (u_rate.u_bucket.bucket[k][n] > 0);
      end
    end
    for (int k = 0; k < NUM_KIND; k++) begin
      refill_sane[k] = (u_rate.u_bucket.refill_amount[k] >= 0)
          && (u_rate.u_bucket.refill_amount[k] <= (level_t'(1) <<< 24))
          && (!u_rate.u_bucket.refill_valid || !u_rate.u_bucket.refill_on[k]
          || (u_rate.u_bucket.bucket[k][u_rate.u_bucket.refill_ns] + u_rate.u_bucket.refill_amount[k]
          <= (level_t'(1) <<< 33)));
      charge_covered[k] = !u_rate.charge_pending || !u_rate.charge_tokens
          || !u_rate.charge_entry.mask[k]
          || (u_rate.u_bucket.bucket[k][u_rate.charge_ns] >= 0);
    end
  end

  // No bucket goes below minus the charge of one piece
  assert property (@(posedge clk) !rst_n || (within_debt[0] == '1));
  assert property (@(posedge clk) !rst_n || (within_debt[1] == '1));

  // Lemmas for the induction, a piece charged with tokens finds its buckets at zero or above
  assert property (@(posedge clk) !rst_n || (charge_covered == '1));
  assert property (@(posedge clk) !rst_n || (level_sane[0] == '1));
  assert property (@(posedge clk) !rst_n || (level_sane[1] == '1));
  assert property (@(posedge clk) !rst_n || (refill_sane == '1));
  assert property (@(posedge clk) !rst_n || !u_rate.u_bucket.refill_valid
      || (u_rate.u_bucket.refill_ns == NS_IDX_W'(u_rate.u_bucket.turn - 1'b1)));
  assert property (@(posedge clk) !rst_n || (positive_agrees[0] == '1));
  assert property (@(posedge clk) !rst_n || (positive_agrees[1] == '1));
  assert property (@(posedge clk) !rst_n || !u_rate.charge_pending
      || !u_rate.eligible[u_rate.charge_ns]);

  // A Hard namespace is admitted only while its next piece holds tokens
  assert property (@(posedge clk) !rst_n
      || ((u_rate.eligible & u_rate.hard_limit & ~u_rate.tokens) == '0));
  assert property (@(posedge clk) !rst_n || !u_rate.select
      || ((u_rate.grant & u_rate.hard_limit & ~u_rate.tokens) == '0));

endmodule
