// Namespace barrier gate proof harness

module fxn_formal_barrier
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 4,
    parameter int unsigned NUM_NS  = 2
) (
    input logic      clk,
    input logic      in_valid,
    input lock_acq_t in_acq,
    input logic      out_ready,
    input logic      release_valid,
    input ns_t       release_ns,
    input logic      raise_valid,
    input ns_t       raise_ns,
    input logic      lower_valid,
    input ns_t       lower_ns
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned NS_IDX_W = $clog2(NUM_NS);
  localparam int unsigned COUNT_W = $clog2(NUM_TAG + 1);

  logic rst_n;
  logic started;
  logic in_ready;
  logic out_valid;
  lock_acq_t out_acq;
  logic raise_ready;
  logic clear_valid;
  ns_t clear_ns;

  logic in_take;
  logic raise_take;
  logic in_held;
  lock_acq_t in_last;
  logic raise_held;
  ns_t raise_last;
  logic [NUM_TAG-1:0] in_gate;
  logic [NUM_TAG-1:0][NS_IDX_W-1:0] gate_ns;
  logic gate_hold;
  logic [NUM_NS-1:0] raised;
  logic [NUM_NS-1:0] cleared;
  logic [COUNT_W-1:0] live[NUM_NS];

  // Checked values
  logic in_tag_free;
  logic release_counted;
  logic lower_allowed;
  logic out_behind_barrier;
  logic clear_with_live;

  fxn_track_lock_gate #(
      .NUM_TAG(NUM_TAG),
      .NUM_NS (NUM_NS)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_acq(in_acq),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_acq(out_acq),
      .release_valid(release_valid),
      .release_ns(release_ns),
      .raise_valid(raise_valid),
      .raise_ready(raise_ready),
      .raise_ns(raise_ns),
      .clear_valid(clear_valid),
      .clear_ns(clear_ns),
      .lower_valid(lower_valid),
      .lower_ns(lower_ns)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;
  assign in_take = in_valid && in_ready;
  assign raise_take = raise_valid && raise_ready;

  // An acquire is held when it is taken and does not leave in the same cycle
  assign gate_hold = in_take && !(out_valid && (out_acq.tag == in_acq.tag));

  // Follow tags held in the gate, barriers, and pieces passed and not released
  always_ff @(posedge clk) begin
    in_held <= rst_n && in_valid && !in_ready;
    raise_held <= rst_n && raise_valid && !raise_ready;
    in_last <= in_acq;
    raise_last <= raise_ns;
    if (!rst_n) begin
      in_gate <= '0;
      raised  <= '0;
      cleared <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        live[n] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TAG; t++) begin
        if (gate_hold && (in_acq.tag == tag_t'(t))) begin
          in_gate[t] <= 1'b1;
          gate_ns[t] <= NS_IDX_W'(in_acq.ns);
        end else if (out_valid && (out_acq.tag == tag_t'(t))) begin
          in_gate[t] <= 1'b0;
        end
      end
      for (int n = 0; n < NUM_NS; n++) begin
        if (raise_take && (raise_ns == ns_t'(n))) begin
          raised[n]  <= 1'b1;
          cleared[n] <= 1'b0;
        end
        if (lower_valid && (lower_ns == ns_t'(n))) begin
          raised[n]  <= 1'b0;
          cleared[n] <= 1'b0;
        end
        if (clear_valid && (clear_ns == ns_t'(n))) begin
          cleared[n] <= 1'b1;
        end
        live[n] <= live[n] + COUNT_W'(out_valid && (out_acq.ns == ns_t'(n)))
            - COUNT_W'(release_valid && (release_ns == ns_t'(n)));
      end
    end
  end

  assign in_tag_free = (32'(in_acq.tag) < NUM_TAG) && !in_gate[TAG_IDX_W'(in_acq.tag)]
      && (32'(in_acq.ns) < NUM_NS);
  assign release_counted = (32'(release_ns) < NUM_NS) && (live[NS_IDX_W'(release_ns)] != '0);
  assign lower_allowed = (32'(lower_ns) < NUM_NS) && raised[NS_IDX_W'(lower_ns)]
      && cleared[NS_IDX_W'(lower_ns)];
  assign out_behind_barrier = out_valid && raised[NS_IDX_W'(out_acq.ns)];
  assign clear_with_live = clear_valid && (live[NS_IDX_W'(clear_ns)] != '0);

  // Environment, as the tracker, the lock table and the space engine drive the gate
  assume property (@(posedge clk) !in_valid || in_tag_free);
  assume property (@(posedge clk) !in_held || (in_valid && (in_acq == in_last)));
  assume property (@(posedge clk) !raise_held || (raise_valid && (raise_ns == raise_last)));
  assume property (@(posedge clk) !raise_valid || (32'(raise_ns) < NUM_NS));
  assume property (@(posedge clk) !release_valid || release_counted);
  assume property (@(posedge clk) !lower_valid || lower_allowed);

  // No acquire passes a raised barrier
  assert property (@(posedge clk) !rst_n || !out_behind_barrier);

  // A barrier is reported clear only when its namespace holds no lock
  assert property (@(posedge clk) !rst_n || !clear_with_live);

  // Lemmas for the induction, the gate's counts, lists and replay stage agree with the record
  logic [NS_IDX_W-1:0] replay_ns;
  logic [TAG_IDX_W-1:0] replay_tag;
  lock_acq_t held_acq[NUM_TAG];
  tag_t held_next[NUM_TAG];
  logic [NUM_NS-1:0][4:0] ns_sane;
  logic [NUM_TAG-1:0] tag_sane;
  logic [3:0] replay_sane;

  assign replay_ns  = u_gate.replay_ns;
  assign replay_tag = TAG_IDX_W'(u_gate.replay_tag);

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_held
    assign held_acq[t]  = u_gate.u_held.g_flops.storage[t];
    assign held_next[t] = u_gate.u_held_next.g_flops.storage[t];
  end

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      logic [COUNT_W-1:0] members;
      logic [COUNT_W-1:0] chain;
      logic [TAG_IDX_W-1:0] walk;
      logic reached;
      members = '0;
      for (int t = 0; t < NUM_TAG; t++) begin
        if (in_gate[t] && (gate_ns[t] == NS_IDX_W'(n))) begin
          members = members + 1'b1;
        end
      end

      // Walk the held list from its head to its tail
      chain = '0;
      reached = (u_gate.held_count[n] == '0);
      walk = TAG_IDX_W'(u_gate.held_head[n]);
      for (int i = 0; i < NUM_TAG; i++) begin
        if (!reached) begin
          chain = chain + 1'b1;
          if (!in_gate[walk] || (gate_ns[walk] != NS_IDX_W'(n))) begin
            chain   = '1;
            reached = 1'b1;
          end else if (walk == TAG_IDX_W'(u_gate.held_tail[n])) begin
            reached = 1'b1;
          end else if (32'(held_next[walk]) >= NUM_TAG) begin
            chain   = '1;
            reached = 1'b1;
          end else begin
            walk = TAG_IDX_W'(held_next[walk]);
          end
        end
      end

      ns_sane[n][0] = (raised[n] == u_gate.barrier_up[n]) && (cleared[n] == u_gate.clear_sent[n]);
      ns_sane[n][1] = (live[n] == u_gate.live_count[n]);
      ns_sane[n][2] = (u_gate.held_count[n] == members);
      ns_sane[n][3] = reached && ((u_gate.held_count[n] == '0) || (chain == members));
      ns_sane[n][4] = (u_gate.held_count[n] == '0) || ((32'(u_gate.held_head[n]) < NUM_TAG)
          && (32'(u_gate.held_tail[n]) < NUM_TAG));
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAG; t++) begin
      tag_sane[t] = !in_gate[t] || ((held_acq[t].tag == tag_t'(t))
          && (held_acq[t].ns == ns_t'(gate_ns[t])));
    end
  end

  assign replay_sane[0] = !u_gate.replay_valid || ((u_gate.held_count[replay_ns] != '0)
      && (u_gate.held_head[replay_ns] == u_gate.replay_tag));
  assign replay_sane[1] = !u_gate.replay_valid || (u_gate.replay_acq == held_acq[replay_tag]);
  assign replay_sane[2] = !u_gate.replay_valid || (u_gate.held_count[replay_ns] < 2)
      || (u_gate.replay_next == held_next[replay_tag]);
  assign replay_sane[3] = !u_gate.clear_valid
      || (u_gate.barrier_up[NS_IDX_W'(clear_ns)] && (u_gate.live_count[NS_IDX_W'(clear_ns)] == '0));

  assert property (@(posedge clk) !rst_n || (ns_sane[0] == '1));
  assert property (@(posedge clk) !rst_n || (ns_sane[1] == '1));
  assert property (@(posedge clk) !rst_n || (tag_sane == '1));
  assert property (@(posedge clk) !rst_n || replay_sane[0]);
  assert property (@(posedge clk) !rst_n || replay_sane[1]);
  assert property (@(posedge clk) !rst_n || replay_sane[2]);
  assert property (@(posedge clk) !rst_n || replay_sane[3]);

endmodule
