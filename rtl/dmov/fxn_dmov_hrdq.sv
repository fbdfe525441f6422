// Host read queues by tenant

module fxn_dmov_hrdq
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type REQ_T = hrd_req_t,
    parameter int unsigned KEY_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  tenant_cfg_t               tenant_cfg [CFG.num_tenant],
    // Reads in, keyed by their first landing slot
    input  logic                      push_valid,
    input  logic        [  KEY_W-1:0] push_key,
    input  REQ_T                      push_req,
    // Reads out
    output logic                      out_valid,
    input  logic                      out_ready,
    output REQ_T                      out_req,
    // Last beat of a read taken
    input  logic                      done_valid,
    input  tenant_t                   done_tenant,
    input  logic        [AXI_LEN_W:0] done_beats
);

  localparam int unsigned NT = CFG.num_tenant;
  localparam int unsigned TIDX_W = (NT > 1) ? $clog2(NT) : 1;
  localparam int unsigned DEPTH = 2 ** KEY_W;
  localparam int unsigned FLIGHT_W = 21;
  localparam int unsigned READS_W = 6;
  localparam int unsigned READS_MAX = 24;
  localparam int unsigned TURN_BYTES = 4096;
  localparam int unsigned TURN_W = 14;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [FLIGHT_W-1:0] flight_t;

  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [AXI_LEN_W-1:0] len;
  } link_t;

  // Tenant lists
  logic [NT-1:0] list_valid;
  logic [KEY_W-1:0] list_head[NT];
  logic [KEY_W-1:0] list_tail[NT];
  logic [AXI_LEN_W-1:0] head_len[NT];

  // Bytes and reads in flight
  flight_t tenant_flight[NT];
  logic [READS_W-1:0] tenant_reads[NT];

  // Pick state
  logic [NT-1:0] eligible;
  logic [NT-1:0] eligible_q;
  logic [NT-1:0] held_1;
  logic [NT-1:0] held_2;
  logic [NT-1:0] candidate;
  logic [TIDX_W-1:0] owner;
  logic [TURN_W-1:0] turn_bytes;
  logic [TURN_W-1:0] owner_bytes;
  logic owner_keeps;
  logic room;
  logic pick;
  logic [TIDX_W-1:0] pick_tenant;
  logic [TURN_W-1:0] pick_bytes;
  logic pick_last;
  logic new_turn;
  logic [NT-1:0] arb_grant;
  logic [TIDX_W-1:0] arb_index;
  logic arb_valid;

  // Fetch stage
  logic fetch_valid;
  logic fetch_more;
  logic [TIDX_W-1:0] fetch_tenant;
  link_t link_write;
  link_t link_read;
  REQ_T entry_read;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_in_ready;

  // Push
  logic [TIDX_W-1:0] push_tenant;
  logic push_append;
  logic [FLIGHT_W-1:0] done_bytes;
  logic [TIDX_W-1:0] done_index;

  assign push_tenant = push_req.tenant[TIDX_W-1:0];
  assign done_index = done_tenant[TIDX_W-1:0];
  assign done_bytes = FLIGHT_W'(done_beats) << 6;

  // Store reads and links by key
  assign push_append = push_valid && list_valid[push_tenant] &&
      !(pick && pick_last && pick_tenant == push_tenant);
  assign link_write.key = push_key;
  assign link_write.len = push_req.len;

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(REQ_T))
  ) u_entry_ram (
      .clk(clk),
      .write_en(push_valid),
      .write_addr(push_key),
      .write_data(push_req),
      .read_en(pick),
      .read_addr(list_head[pick_tenant]),
      .read_data(entry_read)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(link_t))
  ) u_link_ram (
      .clk(clk),
      .write_en(push_append),
      .write_addr(list_tail[push_tenant]),
      .write_data(link_write),
      .read_en(pick),
      .read_addr(list_head[pick_tenant]),
      .read_data(link_read)
  );

  // Find the tenants that may issue
  // The global cap is left to the host read port, which checks it in pick order. Skipping a
  // tenant whose head does not fit the global room would let smaller reads of others take
  // every byte freed and pass that head for good.
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      logic [FLIGHT_W-1:0] bytes;
      bytes = (FLIGHT_W'(head_len[t]) + 1'b1) << 6;
      eligible[t] = list_valid[t] && (tenant_reads[t] < READS_W'(READS_MAX)) &&
          ((tenant_flight[t] == '0) ||
           (tenant_flight[t] + bytes <= flight_t'(tenant_cfg[t].read_cap)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
    end
  end

  // Keep the turn with its owner while its next read fits in 4 KiB, then move on
  // A tenant sits out two cycles after a pick, because its eligibility and head length are
  // one and two cycles old by then.
  assign candidate = eligible_q & ~held_1 & ~held_2;
  assign room = (OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(fetch_valid) <
      (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign owner_bytes = (TURN_W'(head_len[owner]) + 1'b1) << 6;
  assign owner_keeps = (turn_bytes + owner_bytes <= TURN_W'(TURN_BYTES)) && list_valid[owner] &&
      (candidate[owner] || held_1[owner] || held_2[owner]);
  assign new_turn = room && !owner_keeps && arb_valid;
  assign pick = room && (owner_keeps ? candidate[owner] : arb_valid);
  assign pick_tenant = owner_keeps ? owner : arb_index;
  assign pick_bytes = (TURN_W'(head_len[pick_tenant]) + 1'b1) << 6;
  assign pick_last = list_head[pick_tenant] == list_tail[pick_tenant];

  fxn_lib_rr_arb #(
      .N(NT)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(candidate),
      .advance(new_turn),
      .grant(arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner <= '0;
      turn_bytes <= '0;
      held_1 <= '0;
      held_2 <= '0;
    end else begin
      held_2 <= held_1;
      held_1 <= '0;
      if (pick) begin
        held_1[pick_tenant] <= 1'b1;
        owner <= pick_tenant;
        turn_bytes <= new_turn ? pick_bytes : turn_bytes + pick_bytes;
      end
    end
  end

  // Update the lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= '0;
      for (int t = 0; t < NT; t++) begin
        list_head[t] <= '0;
        list_tail[t] <= '0;
        head_len[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic popped;
        logic pushed;
        popped = pick && pick_tenant == TIDX_W'(t);
        pushed = push_valid && push_tenant == TIDX_W'(t);
        if (popped && pick_last) begin
          list_valid[t] <= pushed;
        end else if (pushed) begin
          list_valid[t] <= 1'b1;
        end
        if (pushed && !(list_valid[t] && !(popped && pick_last))) begin
          list_head[t] <= push_key;
          head_len[t]  <= push_req.len;
        end else if (fetch_valid && fetch_more && fetch_tenant == TIDX_W'(t)) begin
          list_head[t] <= link_read.key;
          head_len[t]  <= link_read.len;
        end
        if (pushed) begin
          list_tail[t] <= push_key;
        end
      end
    end
  end

  // Fetch the picked read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_more   <= 1'b0;
      fetch_tenant <= '0;
    end else begin
      fetch_valid  <= pick;
      fetch_more   <= pick && !pick_last;
      fetch_tenant <= pick_tenant;
    end
  end

  fxn_lib_fifo #(
      .T(REQ_T),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetch_valid),
      .in_ready(out_in_ready),
      .in_data(entry_read),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_req),
      .count(out_count)
  );

  // Count bytes and reads in flight from the pick to the last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        tenant_flight[t] <= '0;
        tenant_reads[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic up;
        logic down;
        up   = pick && pick_tenant == TIDX_W'(t);
        down = done_valid && done_index == TIDX_W'(t);
        tenant_flight[t] <= tenant_flight[t] + (up ? FLIGHT_W'(pick_bytes) : '0) -
            (down ? done_bytes : '0);
        tenant_reads[t] <= tenant_reads[t] + READS_W'(up) - READS_W'(down);
      end
    end
  end

  logic unused_grant;
  assign unused_grant = ^arb_grant;

`ifndef SYNTHESIS
  // Count the cycles with room in which an eligible tenant is passed over
  // Every other tenant takes at most one turn of 64 reads ahead of it, each pick at most three
  // cycles apart while the turn's owner is held.
  localparam int unsigned WAIT_LIMIT = NT * 64 * 3;

  int unsigned passed_over[NT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        passed_over[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        if (!list_valid[t] || (pick && pick_tenant == TIDX_W'(t)) || !eligible_q[t]) begin
          passed_over[t] <= 0;
        end else if (room) begin
          passed_over[t] <= passed_over[t] + 1;
        end
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_progress
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[t] < WAIT_LIMIT)
    else
      $error("fxn_dmov_hrdq: tenant %0d eligible and not picked within %0d cycles", t, WAIT_LIMIT);
  end

  assert property (@(posedge clk) disable iff (!rst_n) pick && !new_turn |->
                   turn_bytes + pick_bytes <= TURN_W'(TURN_BYTES))
  else $error("fxn_dmov_hrdq: turn holds more than 4 KiB of reads");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> out_in_ready)
  else $error("fxn_dmov_hrdq: fetched read found the output queue full");
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> list_valid[pick_tenant])
  else $error("fxn_dmov_hrdq: pick from an empty list");
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !held_1[pick_tenant] &&
                   !held_2[pick_tenant])
  else $error("fxn_dmov_hrdq: tenant picked while its head is still being fetched");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |->
                   tenant_flight[done_index] >= done_bytes && tenant_reads[done_index] != '0)
  else $error("fxn_dmov_hrdq: read ended that was not in flight");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |->
                   push_req.len <= AXI_LEN_W'(63))
  else $error("fxn_dmov_hrdq: read longer than 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=>
                   out_valid && $stable(
      out_req
  ))
  else $error("fxn_dmov_hrdq: host read changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) pick && pick_last |->
                   !(fetch_valid && fetch_more && fetch_tenant == pick_tenant))
  else $error("fxn_dmov_hrdq: last entry picked while the head is being fetched");
`endif

endmodule
