// Namespace barrier gate

module fxn_track_lock_gate
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512,
    parameter int unsigned NUM_NS  = 32
) (
    input  logic      clk,
    input  logic      rst_n,
    // Acquires from the port
    input  logic      in_valid,
    output logic      in_ready,
    input  lock_acq_t in_acq,
    // Acquires toward the lock table
    output logic      out_valid,
    input  logic      out_ready,
    output lock_acq_t out_acq,
    // Releases taken by the lock table
    input  logic      release_valid,
    input  ns_t       release_ns,
    // Barrier
    input  logic      raise_valid,
    output logic      raise_ready,
    input  ns_t       raise_ns,
    output logic      clear_valid,
    output ns_t       clear_ns,
    input  logic      lower_valid,
    input  ns_t       lower_ns
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned COUNT_W = $clog2(NUM_TAG + 1);
  localparam int unsigned REPLAY_PATIENCE = 3;
  localparam int unsigned PATIENCE_W = $clog2(REPLAY_PATIENCE + 1);

  typedef logic [NS_IDX_W-1:0] ns_index_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Barrier state per namespace
  logic [NUM_NS-1:0] barrier_up;
  logic [NUM_NS-1:0] clear_sent;
  count_t live_count[NUM_NS];

  // Held acquires per namespace, linked by tag
  count_t held_count[NUM_NS];
  tag_t held_head[NUM_NS];
  tag_t held_tail[NUM_NS];

  logic raise_take;
  logic in_blocked;
  logic in_take;
  logic in_hold;
  logic in_pass;
  ns_index_t in_index;
  ns_index_t raise_index;
  ns_index_t lower_index;
  ns_index_t release_index;

  // Replay, stage one reads the head and stage two sends it
  logic [NUM_NS-1:0] replay_eligible;
  logic [NUM_NS-1:0] unused_replay_grant;
  ns_index_t replay_pick;
  logic replay_pick_valid;
  logic replay_load;
  logic replay_valid;
  ns_index_t replay_ns;
  tag_t replay_tag;
  logic replay_single;
  logic next_forward_valid;
  tag_t next_forward;
  tag_t replay_next_ram;
  tag_t replay_next;
  lock_acq_t replay_acq;
  logic replay_blocked;
  logic replay_send;
  logic replay_drop;
  logic replay_busy;
  logic replay_wants;
  logic replay_due;
  logic [PATIENCE_W-1:0] replay_wait;

  logic pass_valid;
  ns_index_t pass_index;
  logic [NUM_NS-1:0] clear_due;
  logic [NUM_NS-1:0] clear_lowest;
  ns_index_t clear_index;

  assign in_index = ns_index_t'(in_acq.ns);
  assign raise_index = ns_index_t'(raise_ns);
  assign lower_index = ns_index_t'(lower_ns);
  assign release_index = ns_index_t'(release_ns);

  // Decide the raise and the gate together
  assign raise_ready = !barrier_up[raise_index];
  assign raise_take = raise_valid && raise_ready;

  assign in_blocked = barrier_up[in_index] || (held_count[in_index] != '0)
      || (raise_take && (raise_index == in_index));
  assign replay_blocked = barrier_up[replay_ns] || (raise_take && (raise_index == replay_ns));

  // Let new acquires pass a waiting replay for three cycles, so other namespaces are not slowed
  assign replay_wants = replay_valid && !replay_blocked;
  assign replay_due = (replay_wait == PATIENCE_W'(REPLAY_PATIENCE));
  assign replay_send = replay_wants && out_ready && (!in_valid || replay_due);
  assign replay_drop = replay_valid && replay_blocked;
  assign in_ready = out_ready && !(replay_wants && replay_due);
  assign in_take = in_valid && in_ready;
  assign in_hold = in_take && in_blocked;
  assign in_pass = in_take && !in_blocked;

  assign out_valid = replay_send || in_pass;
  assign out_acq = replay_send ? replay_acq : in_acq;
  assign pass_valid = out_valid;
  assign pass_index = replay_send ? replay_ns : in_index;

  // Keep held acquires and their order
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(lock_acq_t))
  ) u_held (
      .clk(clk),
      .write_en(in_hold),
      .write_addr(TAG_IDX_W'(in_acq.tag)),
      .write_data(in_acq),
      .read_en(replay_load && replay_pick_valid),
      .read_addr(TAG_IDX_W'(held_head[replay_pick])),
      .read_data(replay_acq)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH(TAG_W)
  ) u_held_next (
      .clk(clk),
      .write_en(in_hold && (held_count[in_index] != '0)),
      .write_addr(TAG_IDX_W'(held_tail[in_index])),
      .write_data(in_acq.tag),
      .read_en(replay_load && replay_pick_valid),
      .read_addr(TAG_IDX_W'(held_head[replay_pick])),
      .read_data(replay_next_ram)
  );

  // Pick a namespace to replay, one not already in stage two
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      replay_eligible[n] = (held_count[n] != '0) && !barrier_up[n]
          && !(replay_valid && (replay_ns == ns_index_t'(n)));
    end
  end

  assign replay_busy = replay_valid && !replay_send && !replay_drop;
  assign replay_load = !replay_busy;

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_replay_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(replay_eligible),
      .advance(replay_load),
      .grant(unused_replay_grant),
      .grant_index(replay_pick),
      .grant_valid(replay_pick_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid <= 1'b0;
      replay_ns <= '0;
      replay_tag <= '0;
    end else if (replay_load) begin
      replay_valid <= replay_pick_valid;
      replay_ns <= replay_pick;
      replay_tag <= held_head[replay_pick];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wait <= '0;
    end else if (!replay_wants || replay_send) begin
      replay_wait <= '0;
    end else if (!replay_due && out_ready) begin
      replay_wait <= replay_wait + 1'b1;
    end
  end

  // Forward a link written after the head's link was read
  assign replay_single = (held_count[replay_ns] == count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_forward_valid <= 1'b0;
      next_forward <= '0;
    end else if (replay_load) begin
      next_forward_valid <= in_hold && replay_pick_valid && (in_index == replay_pick)
          && (held_count[replay_pick] == count_t'(1));
      next_forward <= in_acq.tag;
    end else if (in_hold && (in_index == replay_ns) && replay_single) begin
      next_forward_valid <= 1'b1;
      next_forward <= in_acq.tag;
    end
  end

  assign replay_next = next_forward_valid ? next_forward : replay_next_ram;

  // Update barriers, counts and held lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_up <= '0;
      clear_sent <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        live_count[n] <= '0;
        held_count[n] <= '0;
        held_head[n]  <= '0;
        held_tail[n]  <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (raise_take && (raise_index == ns_index_t'(n))) begin
          barrier_up[n] <= 1'b1;
          clear_sent[n] <= 1'b0;
        end
        if (lower_valid && (lower_index == ns_index_t'(n))) begin
          barrier_up[n] <= 1'b0;
          clear_sent[n] <= 1'b0;
        end
        if (clear_valid && (clear_ns == ns_t'(n))) begin
          clear_sent[n] <= 1'b1;
        end

        // Count pieces between the gate and their release
        if (pass_valid && (pass_index == ns_index_t'(n))
            && !(release_valid && (release_index == ns_index_t'(n)))) begin
          live_count[n] <= live_count[n] + 1'b1;
        end else if (release_valid && (release_index == ns_index_t'(n))
            && !(pass_valid && (pass_index == ns_index_t'(n)))) begin
          live_count[n] <= live_count[n] - 1'b1;
        end

        // Append behind the tail and pop the replayed head
        if (in_hold && (in_index == ns_index_t'(n))) begin
          held_tail[n] <= in_acq.tag;
          if ((held_count[n] == '0) || (replay_send && (replay_ns == ns_index_t'(n))
              && replay_single)) begin
            held_head[n] <= in_acq.tag;
          end
        end
        if (replay_send && (replay_ns == ns_index_t'(n)) && !replay_single) begin
          held_head[n] <= replay_next;
        end
        if (in_hold && (in_index == ns_index_t'(n))
            && !(replay_send && (replay_ns == ns_index_t'(n)))) begin
          held_count[n] <= held_count[n] + 1'b1;
        end else if (replay_send && (replay_ns == ns_index_t'(n))
            && !(in_hold && (in_index == ns_index_t'(n)))) begin
          held_count[n] <= held_count[n] - 1'b1;
        end
      end
    end
  end

  // Report a raised barrier once its namespace holds nothing
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      clear_due[n] = barrier_up[n] && !clear_sent[n] && (live_count[n] == '0)
          && !(clear_valid && (clear_ns == ns_t'(n)));
    end
  end

  assign clear_lowest = clear_due & (~clear_due + 1'b1);

  always_comb begin
    clear_index = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (clear_lowest[n]) begin
        clear_index = ns_index_t'(n);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
      clear_ns <= '0;
    end else begin
      clear_valid <= (clear_due != '0) && !(lower_valid && (lower_index == clear_index));
      clear_ns <= ns_t'(clear_index);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_acq
  ))
  else $error("fxn_track_lock_gate: acquire changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      raise_valid && !raise_ready |=> raise_valid && $stable(
      raise_ns
  ))
  else $error("fxn_track_lock_gate: barrier raise changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      lower_valid |-> barrier_up[lower_index] && clear_sent[lower_index])
  else $error("fxn_track_lock_gate: barrier of namespace %0d lowered before its clear", lower_ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> live_count[release_index] != '0)
  else $error("fxn_track_lock_gate: release in namespace %0d with no piece counted", release_ns);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(in_acq.ns) < NUM_NS)
  else $error("fxn_track_lock_gate: namespace out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> held_count[replay_ns] != '0 && held_head[replay_ns] == replay_tag)
  else $error("fxn_track_lock_gate: replay stage lost its head");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_send |-> replay_acq.tag == replay_tag && replay_acq.ns == ns_t'(replay_ns))
  else $error("fxn_track_lock_gate: replayed acquire differs from the held one");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !barrier_up[pass_index])
  else
    $error("fxn_track_lock_gate: acquire of namespace %0d passed its raised barrier", pass_index);
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid |-> barrier_up[ns_index_t'(clear_ns)] && live_count[ns_index_t'(clear_ns)] == '0)
  else $error("fxn_track_lock_gate: clear of a namespace that holds locks");
`endif

endmodule
