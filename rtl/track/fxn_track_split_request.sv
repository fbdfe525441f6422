// Tracker piece requests

module fxn_track_split_request
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_NS = 32,
    parameter int unsigned NUM_TENANT = 32,
    localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Commands from the namespace queues
    input  logic                      load_valid,
    input  ns_t                       load_ns,
    input  trk_load_t                 load,
    // State of the command being split in each namespace
    input  logic       [  NUM_NS-1:0] active,
    input  logic       [  NUM_NS-1:0] cancel,
    input  logic       [  NUM_NS-1:0] deleted,
    input  logic       [  NUM_NS-1:0] delete_seen,
    input  logic       [  NUM_NS-1:0] data_kind,
    input  logic       [  NUM_NS-1:0] space_kind,
    input  logic       [  NUM_NS-1:0] list_open,
    input  logic       [  NUM_NS-1:0] class_wait,
    input  cmd_kind_e                 state_kind         [NUM_NS],
    input  tenant_t                   state_tenant       [NUM_NS],
    input  blkcnt_t                   state_blocks       [NUM_NS],
    input  logic       [         4:0] state_shift        [NUM_NS],
    input  logic       [  NUM_NS-1:0] state_4k,
    // Step of the selected command
    input  logic       [NS_IDX_W-1:0] select_ns,
    input  logic                      pick_load,
    input  logic                      granted_fire,
    input  logic                      end_fire,
    // Zero pieces whose data has left on the media write stream
    input  logic                      zero_sent_valid,
    input  ns_t                       zero_sent_ns,
    // Barrier commands finished by the space engine
    input  logic                      space_release_valid,
    input  ns_t                       space_release_ns,
    // Copy destination runs, matched to a waiting Copy
    input  logic                      go_match,
    input  copy_go_t                  copy_go,
    // Admission of each data piece by the rate limiter
    output logic                      piece_req_valid,
    output piece_req_t                piece_req,
    input  logic                      piece_gnt_valid,
    output logic                      piece_gnt_ready,
    input  ns_t                       piece_gnt_ns,
    input  logic                      piece_gnt_free,
    // Grants for the step, and the namespaces that can take a step without one
    output logic                      gnt_select,
    output logic       [NS_IDX_W-1:0] gnt_index,
    output logic       [  NUM_NS-1:0] ahead_none,
    output logic       [  NUM_NS-1:0] space_blocked,
    output blkcnt_t                   request_left       [NUM_NS],
    // Namespaces whose requests belong to stopped commands only
    output logic       [  NUM_NS-1:0] free_ns,
    // Grants of pieces dropped for SQ deletion
    output logic                      drop_valid,
    input  logic                      drop_ready,
    output bytes_t                    drop_bytes
);

  localparam int unsigned AHEAD_W = 2;
  // Pieces of a namespace requested and not yet issued
  localparam logic [AHEAD_W-1:0] PIECE_AHEAD = AHEAD_W'(2);
  localparam int unsigned PIECE_BYTES_W = 17;
  localparam int unsigned TENANT_IDX_W = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1;

  // Grants owed to commands ended for SQ deletion
  logic [AHEAD_W-1:0] stale[NUM_NS];
  logic gnt_from_stale;
  logic gnt_stale;
  logic gnt_drop;

  // Bytes of the requested pieces, in request order per namespace
  logic [PIECE_BYTES_W-1:0] req_bytes[NUM_NS][2];
  logic [NUM_NS-1:0] req_head;
  logic [NUM_NS-1:0] req_tail;
  logic [PIECE_BYTES_W-1:0] request_bytes;

  // Copy destination pieces held until the engine has walked the last
  logic [NUM_NS-1:0] copy_hold;
  logic [NS_IDX_W-1:0] go_index;

  // One zero piece per tenant from its request to the end of its data
  logic [NUM_TENANT-1:0] zero_busy;
  tenant_t zero_tenant[NUM_NS];
  logic [NUM_NS-1:0] zero_wait;
  logic [NUM_NS-1:0] req_zero[2];
  logic request_zero;
  logic gnt_zero;
  logic [NS_IDX_W-1:0] zero_sent_index;
  logic end_drop;
  logic zero_orphan;

  // Request cursor, ahead of the issue state by the pieces in the rate limiter
  logic [EDGE_W-1:0] request_edge[NUM_NS];
  logic [NUM_NS-1:0] request_first;
  logic [AHEAD_W-1:0] ahead[NUM_NS];
  logic [NUM_NS-1:0] space_open;
  logic [NUM_NS-1:0] space_owner;
  logic [NS_IDX_W-1:0] release_index;
  logic [NUM_NS-1:0] request_ok;
  logic [NUM_NS-1:0] request_grant;
  logic [NS_IDX_W-1:0] request_ns;
  logic request_valid;
  blkcnt_t request_cap;
  blkcnt_t request_nearest;
  blkcnt_t request_blocks;
  logic [EDGE_W-1:0] request_reload;

  logic [NS_IDX_W-1:0] load_index;

  assign load_index = NS_IDX_W'(load_ns);
  assign release_index = NS_IDX_W'(space_release_ns);
  assign go_index = NS_IDX_W'(copy_go.ns);

  // Drop a grant owed to a command ended for SQ deletion, else take it into the step
  // Grants of a namespace come in request order, so those of an ended command come first.
  assign gnt_index = NS_IDX_W'(piece_gnt_ns);
  assign gnt_from_stale = (stale[gnt_index] != '0);
  assign gnt_stale = gnt_from_stale || (active[gnt_index] && deleted[gnt_index]);
  assign gnt_select = piece_gnt_valid && !gnt_stale;
  assign gnt_drop = piece_gnt_valid && gnt_stale && drop_ready;
  assign drop_valid = piece_gnt_valid && gnt_stale;
  // A free grant added nothing to the window, so its drop returns nothing
  assign drop_bytes = piece_gnt_free ? '0 : bytes_t'(req_bytes[gnt_index][req_head[gnt_index]]);

  assign piece_gnt_ready = gnt_stale ? drop_ready : pick_load;

  // Mark the namespaces with nothing requested, and those admitted free
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      ahead_none[n] = (ahead[n] == '0);
      space_blocked[n] = space_open[n] && !space_owner[n];
      free_ns[n] = (stale[n] != '0) || (active[n] && delete_seen[n]);
    end
  end

  // Request the pieces of each data command ahead of their grants
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      request_ok[n] = active[n] && data_kind[n] && !cancel[n] && (request_left[n] != '0)
          && (ahead[n] < PIECE_AHEAD) && (stale[n] == '0) && !(space_kind[n] && space_blocked[n])
          && !copy_hold[n] && !list_open[n] && !class_wait[n] && !zero_wait[n];
    end
  end

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .request(request_ok),
      .advance(1'b1),
      .grant(request_grant),
      .grant_index(request_ns),
      .grant_valid(request_valid)
  );

  assign request_cap = state_4k[request_ns] ? CAP_4K : CAP_512;
  assign request_nearest = (request_edge[request_ns] < request_left[request_ns])
      ? request_edge[request_ns] : request_left[request_ns];
  assign request_blocks = space_kind[request_ns] ? request_left[request_ns]
      : (request_cap < request_nearest) ? request_cap : request_nearest;
  assign request_reload = (state_shift[request_ns] >= 5'(EDGE_W)) ? EDGE_FAR
      : EDGE_W'(1) << state_shift[request_ns];

  assign request_bytes = space_kind[request_ns] ? '0
      : PIECE_BYTES_W'(bytes_t'(request_blocks) << (state_4k[request_ns] ? 12 : 9));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_req_valid <= 1'b0;
      piece_req <= '0;
    end else begin
      piece_req_valid <= request_valid;
      piece_req.ns <= ns_t'(request_ns);
      piece_req.bytes <= bytes_t'(request_bytes);
      piece_req.is_write <= (state_kind[request_ns] == KIND_WRITE) || space_kind[request_ns] ||
          (state_kind[request_ns] == KIND_ZEROES_PI) ||
          (state_kind[request_ns] == KIND_COPY) || (state_kind[request_ns] == KIND_CAW);
      piece_req.first <= request_first[request_ns];
      piece_req.fused <= (state_kind[request_ns] == KIND_CAW);
      piece_req.command_blocks <= cmd_blocks_t'(state_blocks[request_ns]);
      piece_req.left_before <= cmd_blocks_t'(request_left[request_ns]);
      piece_req.left_after <= cmd_blocks_t'(request_left[request_ns])
          - cmd_blocks_t'(request_blocks);
      piece_req.copy <= (state_kind[request_ns] == KIND_COPY);
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      req_bytes[request_ns][req_tail[request_ns]] <= request_bytes;
    end
  end

  // Hold a Write Zeroes with PRACT while its tenant has a zero piece on the way to the write stream
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      zero_wait[n] = (state_kind[n] == KIND_ZEROES_PI) && zero_busy[TENANT_IDX_W'(state_tenant[n])];
    end
  end

  assign request_zero = (state_kind[request_ns] == KIND_ZEROES_PI);
  assign gnt_zero = req_zero[req_head[gnt_index]][gnt_index];
  assign zero_sent_index = NS_IDX_W'(zero_sent_ns);

  // Free the tenant of a zero request that its command leaves behind when it ends for SQ deletion,
  // because that piece will be dropped at its grant and never reach the write stream. Its flag is
  // cleared so the drop frees nothing. A grant dropped in the end cycle itself frees the tenant
  // as usual.
  assign end_drop = gnt_drop && !gnt_from_stale && (gnt_index == select_ns);
  assign zero_orphan = end_fire && deleted[select_ns]
      && (state_kind[select_ns] == KIND_ZEROES_PI) && (ahead[select_ns] != '0) && !end_drop;

  // Mark each request of a zero piece, and free its tenant when its data has gone or its grant
  // is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_busy   <= '0;
      req_zero[0] <= '0;
      req_zero[1] <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        zero_tenant[n] <= '0;
      end
    end else begin
      if (request_valid) begin
        req_zero[req_tail[request_ns]][request_ns] <= request_zero;
      end
      if (request_valid && request_zero) begin
        zero_busy[TENANT_IDX_W'(state_tenant[request_ns])] <= 1'b1;
        zero_tenant[request_ns] <= state_tenant[request_ns];
      end
      if (zero_sent_valid) begin
        zero_busy[TENANT_IDX_W'(zero_tenant[zero_sent_index])] <= 1'b0;
      end
      if (gnt_drop && gnt_zero) begin
        zero_busy[TENANT_IDX_W'(zero_tenant[gnt_index])] <= 1'b0;
      end
      if (zero_orphan) begin
        req_zero[~req_tail[select_ns]][select_ns] <= 1'b0;
        zero_busy[TENANT_IDX_W'(zero_tenant[select_ns])] <= 1'b0;
      end
    end
  end

  // Keep one barrier command of a namespace at a time in the space engine, from its request to
  // the engine's release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      space_open  <= '0;
      space_owner <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (request_grant[n] && space_kind[n]) begin
          space_open[n]  <= 1'b1;
          space_owner[n] <= 1'b1;
        end else if (space_release_valid && (release_index == NS_IDX_W'(n))) begin
          space_open[n] <= 1'b0;
        end
        if (load_valid && (load_index == NS_IDX_W'(n))) begin
          space_owner[n] <= 1'b0;
        end
      end
    end
  end

  // Advance the request cursors and count pieces ahead
  // Hand the requests of a command ended for deletion over to stale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_first <= '0;
      req_head <= '0;
      req_tail <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        request_left[n] <= '0;
        request_edge[n] <= '0;
        ahead[n] <= '0;
        stale[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        logic granted_n;
        logic drop_n;
        logic ended_n;
        logic [AHEAD_W-1:0] ahead_next;
        granted_n = granted_fire && (select_ns == NS_IDX_W'(n));
        drop_n = gnt_drop && (gnt_index == NS_IDX_W'(n));
        ended_n = end_fire && (select_ns == NS_IDX_W'(n)) && deleted[n];
        ahead_next = ahead[n] + AHEAD_W'(request_grant[n]) - AHEAD_W'(granted_n) -
            AHEAD_W'(drop_n && !gnt_from_stale);
        if (request_grant[n]) begin
          request_first[n] <= 1'b0;
          request_left[n] <= request_left[n] - request_blocks;
          request_edge[n] <= (request_edge[n] == request_blocks) ? request_reload
              : request_edge[n] - request_blocks;
          req_tail[n] <= !req_tail[n];
        end
        if (piece_gnt_valid && piece_gnt_ready && (gnt_index == NS_IDX_W'(n))) begin
          req_head[n] <= !req_head[n];
        end
        if (ended_n) begin
          ahead[n] <= '0;
          stale[n] <= stale[n] - AHEAD_W'(drop_n && gnt_from_stale) + ahead_next;
        end else begin
          ahead[n] <= ahead_next;
          stale[n] <= stale[n] - AHEAD_W'(drop_n && gnt_from_stale);
        end
      end
      if (load_valid) begin
        request_first[load_index] <= 1'b1;
        request_left[load_index]  <= (load.kind == KIND_COPY) ? '0 : load.blocks;
        request_edge[load_index]  <= load.to_edge;
      end
      if (go_match && !copy_go.resume) begin
        request_first[go_index] <= 1'b1;
        request_left[go_index]  <= copy_go.blocks;
      end
    end
  end

  // Let the next destination piece of a Copy be requested once the engine has walked the last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_hold <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (request_grant[n] && (state_kind[n] == KIND_COPY) && (request_blocks != request_left[n])) begin
          copy_hold[n] <= 1'b1;
        end else if (go_match && copy_go.resume && (go_index == NS_IDX_W'(n))) begin
          copy_hold[n] <= 1'b0;
        end
      end
      if (load_valid) begin
        copy_hold[load_index] <= 1'b0;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{load, copy_go};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_gnt_valid |-> (ahead[gnt_index] != '0) || (stale[gnt_index] != '0))
  else $error("fxn_track_split_request: grant for a namespace with no piece requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> !free_ns[request_ns] || delete_seen[request_ns])
  else $error("fxn_track_split_request: live request made while the namespace is admitted free");
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> (3'(ahead[request_ns]) + 3'(stale[request_ns])) < 3'(PIECE_AHEAD))
  else $error("fxn_track_split_request: more than two pieces of a namespace requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_bytes
  ))
  else $error("fxn_track_split_request: dropped grant changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> ahead[load_index] == '0)
  else $error("fxn_track_split_request: command loaded with pieces of the last still requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      space_release_valid |-> space_open[release_index])
  else $error("fxn_track_split_request: barrier command finished that was never requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_sent_valid |-> zero_busy[TENANT_IDX_W'(zero_tenant[zero_sent_index])])
  else $error("fxn_track_split_request: zero piece sent for a tenant with none requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_drop && gnt_zero |-> zero_busy[TENANT_IDX_W'(zero_tenant[gnt_index])])
  else $error("fxn_track_split_request: zero piece dropped for a tenant with none requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_sent_valid && gnt_drop && gnt_zero |-> zero_tenant[zero_sent_index] != zero_tenant[gnt_index])
  else $error("fxn_track_split_request: zero pieces of one tenant sent and dropped in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_orphan |-> (ahead[select_ns] == AHEAD_W'(1)) && req_zero[~req_tail[select_ns]][select_ns]
      && zero_busy[TENANT_IDX_W'(zero_tenant[select_ns])])
  else $error("fxn_track_split_request: zero request left by an ended command not found");
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && request_zero |-> !zero_busy[TENANT_IDX_W'(state_tenant[request_ns])])
  else
    $error(
        "fxn_track_split_request: second zero piece requested for tenant %0d",
        state_tenant[request_ns]
    );
`endif

endmodule
