// Tracker piece steps

module fxn_track_split_step
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter  int unsigned NUM_NS   = 32,
    parameter  int unsigned NUM_TAG  = 512,
    parameter  int unsigned NUM_QP   = 129,
    localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Commands from the namespace queues
    input  logic                          load_valid,
    input  ns_t                           load_ns,
    input  trk_load_t                     load,
    input  logic           [  NUM_NS-1:0] load_flush_mask,
    output logic           [  NUM_NS-1:0] active,
    // Finished pieces of the two kept-apart classes
    input  logic                          retire_valid,
    input  trk_class_t                    retire_class,
    // Failed pieces
    input  logic                          cancel_valid,
    input  ns_t                           cancel_ns,
    input  slot_t                         cancel_slot,
    // Dataset Management lists checked by the space engine
    input  logic                          space_go_valid,
    input  ns_t                           space_go_ns,
    input  slot_t                         space_go_slot,
    input  logic                          space_go_ok,
    // SQs being deleted, and waiting commands of theirs taken out of the namespace queues
    input  logic           [  NUM_QP-1:0] sq_deleting,
    input  logic                          scrub_end_valid,
    output logic                          scrub_end_ready,
    input  slot_t                         scrub_end_slot,
    // Copy destination runs from the Copy engine
    input  logic                          copy_go_valid,
    input  copy_go_t                      copy_go,
    output logic                          go_match,
    // Grants and request state from the request stage
    input  logic                          gnt_select,
    input  logic           [NS_IDX_W-1:0] gnt_index,
    input  logic                          piece_gnt_free,
    input  logic           [  NUM_NS-1:0] ahead_none,
    input  logic           [  NUM_NS-1:0] space_blocked,
    // State of the command being split in each namespace
    output logic           [  NUM_NS-1:0] cancel,
    output logic           [  NUM_NS-1:0] deleted,
    output logic           [  NUM_NS-1:0] delete_seen,
    output logic           [  NUM_NS-1:0] data_kind,
    output logic           [  NUM_NS-1:0] space_kind,
    output logic           [  NUM_NS-1:0] list_open,
    output logic           [  NUM_NS-1:0] class_wait,
    output cmd_kind_e                     state_kind     [NUM_NS],
    output tenant_t                       state_tenant   [NUM_NS],
    output blkcnt_t                       state_blocks   [NUM_NS],
    output blkcnt_t                       state_left     [NUM_NS],
    output logic           [         4:0] state_shift    [NUM_NS],
    output logic           [  NUM_NS-1:0] state_4k,
    // Step of the selected command
    output logic           [NS_IDX_W-1:0] select_ns,
    output logic                          pick_load,
    output logic                          granted_fire,
    output logic                          end_fire,
    output blkcnt_t                       step_blocks,
    // Data bytes of each issued piece, by tag, for the window release
    output logic                          issue_valid,
    output tag_t                          issue_tag,
    output bytes_t                        issue_bytes,
    // Tags
    input  logic                          tag_valid,
    output logic                          tag_take,
    input  tag_t                          tag,
    // Pieces
    output logic                          piece_valid,
    input  logic                          piece_ready,
    output trk_piece_t                    piece,
    // End of splitting per command
    output logic                          split_end_valid,
    input  logic                          split_end_ready,
    output trk_split_end_t                split_end
);

  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned CLASS_COUNT_W = $clog2(NUM_TAG + 1);
  localparam int unsigned QP_SPAN = 2 ** QID_W;

  typedef logic [CLASS_COUNT_W-1:0] class_count_t;

  // Per-namespace command being split
  slot_t state_slot[NUM_NS];
  lba_t state_slba[NUM_NS];
  logic [EDGE_W-1:0] state_edge[NUM_NS];
  blkcnt_t state_offset[NUM_NS];
  blkcnt_t state_count[NUM_NS];
  logic [NUM_NS-1:0] state_fua;
  logic [NUM_NS-1:0] state_deac;
  logic [NUM_NS-1:0] state_lr;
  logic [NUM_NS-1:0] flush_mask;
  slot_t state_second[NUM_NS];
  granule_t state_granule[NUM_NS];
  logic [NUM_NS-1:0] state_spans;
  logic [NUM_NS-1:0] state_atomic;
  logic [NUM_NS-1:0] state_multi;
  qid_t state_sqid[NUM_NS];

  // Commands ended for SQ deletion before their first piece
  logic [QP_SPAN-1:0] deleting_span;
  logic load_deleting;
  logic [NUM_NS-1:0] delete_now;
  logic [NUM_NS-1:0] cut_ok;
  logic select_free;

  // Copy phases after the list piece: the wait for the engine, then destination pieces one walk at
  // a time
  logic [NUM_NS-1:0] copy_wait;
  logic [NUM_NS-1:0] copy_run;
  logic [NUM_NS-1:0] copy_empty;
  logic [NS_IDX_W-1:0] go_index;
  logic copy_hold_step;

  // Pieces in flight per namespace and class
  class_count_t atomic_count[NUM_NS];
  class_count_t multi_count[NUM_NS];
  logic [NS_IDX_W-1:0] retire_index;

  logic [NUM_NS-1:0] list_due;
  logic [NUM_NS-1:0] list_blocked;
  logic [NS_IDX_W-1:0] space_go_index;
  logic space_go_match;
  logic step_list;
  logic [NUM_NS-1:0] local_ok;
  logic select_granted;

  logic [NS_IDX_W-1:0] load_index;
  logic [NS_IDX_W-1:0] cancel_index;
  logic [NUM_NS-1:0] unused_pick_grant;
  logic [NS_IDX_W-1:0] pick_ns;
  logic pick_valid;
  logic select_valid;

  logic step_live;
  logic step_cancel;
  cmd_kind_e step_kind;
  blkcnt_t step_left;
  logic [EDGE_W-1:0] step_edge;
  blkcnt_t step_cap;
  blkcnt_t step_nearest;
  logic [EDGE_W-1:0] step_reload;
  logic [NUM_NS-1:0] step_lowest;
  logic [NUM_NS-1:0] step_mask_left;
  logic [NS_IDX_W-1:0] step_flush_ns;
  logic step_piece;
  logic step_end;
  logic step_last;
  blkcnt_t step_end_count;
  piece_op_e step_op;
  ns_t step_target;
  logic piece_free;
  logic end_space;
  logic step_fire;
  trk_split_end_t end_entry;
  trk_split_end_t scrub_entry;
  logic end_take;
  trk_piece_t step_out;
  logic [$clog2(END_DEPTH + 1)-1:0] unused_end_count;

  assign load_index = NS_IDX_W'(load_ns);
  assign retire_index = NS_IDX_W'(retire_class.ns);
  assign cancel_index = NS_IDX_W'(cancel_ns);
  assign go_index = NS_IDX_W'(copy_go.ns);
  assign space_go_index = NS_IDX_W'(space_go_ns);
  assign space_go_match = space_go_valid && active[space_go_index]
      && (state_kind[space_go_index] == KIND_DSM) && (state_slot[space_go_index] == space_go_slot);
  assign go_match = copy_go_valid && active[go_index] && (state_kind[go_index] == KIND_COPY) &&
      (state_slot[go_index] == copy_go.slot);

  // Find the commands each namespace can step without a grant
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      space_kind[n] = kind_is_space(state_kind[n]);
      data_kind[n] = (state_kind[n] == KIND_READ) || (state_kind[n] == KIND_WRITE)
          || (state_kind[n] == KIND_ZEROES_PI)
          || (state_kind[n] == KIND_COMPARE) || (state_kind[n] == KIND_CAW)
          || (state_kind[n] == KIND_VERIFY) || space_kind[n]
          || ((state_kind[n] == KIND_COPY) && copy_run[n]);
      // A Dataset Management list lands in the space engine's context of its namespace, so it waits
      // until the barrier command before it has left that context
      list_blocked[n] = space_kind[n] && space_blocked[n];
      // A list stepped in this cycle must not be picked again, or its command would end there
      local_ok[n] = active[n] && (!data_kind[n] || (cancel[n] && (ahead_none[n] || deleted[n]))
          || (list_due[n] && !list_blocked[n] && !cancel[n]
          && !(step_fire && step_list && (select_ns == NS_IDX_W'(n)))))
          && !(copy_wait[n] && !copy_empty[n]);
    end
  end

  // Hold an atomic write while multi-piece commands of its namespace run, and the reverse
  // The wait is applied before the request, because only older pieces of the namespace
  // are counted and their count can only fall before the grant.
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      class_wait[n] = (state_atomic[n] && (multi_count[n] != '0))
          || (state_multi[n] && (atomic_count[n] != '0));
    end
  end

  // Choose the next step, a granted piece first, else a Flush or an end in turn
  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(local_ok),
      .advance(pick_load && !gnt_select),
      .grant(unused_pick_grant),
      .grant_index(pick_ns),
      .grant_valid(pick_valid)
  );

  assign pick_load = !select_valid || step_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
      select_ns <= '0;
      select_granted <= 1'b0;
      select_free <= 1'b0;
    end else if (pick_load) begin
      select_valid <= gnt_select || pick_valid;
      select_ns <= gnt_select ? gnt_index : pick_ns;
      select_granted <= gnt_select;
      select_free <= gnt_select && piece_gnt_free;
    end
  end

  // Find loaded commands whose SQ is being deleted and that have issued nothing
  assign deleting_span = QP_SPAN'(sq_deleting);
  assign load_deleting = deleting_span[load.sqid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delete_seen <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        delete_seen[n] <= deleting_span[state_sqid[n]];
      end
      if (load_valid) begin
        delete_seen[load_index] <= load_deleting;
      end
    end
  end

  // Cut a command that has issued pieces, except a Copy still in its list check and a Dataset
  // Management command past its list, whose engines hold the list until the next step comes
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      cut_ok[n] = (state_count[n] == '0) || (state_kind[n] == KIND_READ)
          || (state_kind[n] == KIND_WRITE) || (state_kind[n] == KIND_COMPARE)
          || (state_kind[n] == KIND_VERIFY) || (state_kind[n] == KIND_ZEROES_PI)
          || ((state_kind[n] == KIND_COPY) && copy_run[n]);
      delete_now[n] = delete_seen[n] && active[n] && !deleted[n] && cut_ok[n]
          && !(select_valid && (select_ns == NS_IDX_W'(n)))
          && !(gnt_select && pick_load && (gnt_index == NS_IDX_W'(n)));
    end
  end

  // Wait for the engine's run of each Copy once its list piece has gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wait  <= '0;
      copy_run   <= '0;
      copy_empty <= '0;
    end else begin
      if (step_fire && step_list && (step_kind == KIND_COPY)) begin
        copy_wait[select_ns] <= 1'b1;
      end
      if (go_match && !copy_go.resume) begin
        copy_wait[go_index]  <= 1'b0;
        copy_run[go_index]   <= (copy_go.blocks != '0);
        copy_empty[go_index] <= (copy_go.blocks == '0);
      end
      if (load_valid) begin
        copy_wait[load_index]  <= 1'b0;
        copy_run[load_index]   <= 1'b0;
        copy_empty[load_index] <= 1'b0;
      end
    end
  end

  // Request no other piece of a command with a list until its list piece has gone, and for Dataset
  // Management until the space engine has checked the list, so the deallocate piece raises its
  // barrier with nothing of the list left to wait for. A list that fails to land cancels the
  // command and is never checked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open <= '0;
    end else begin
      if (step_fire && step_list && (step_kind != KIND_DSM)) begin
        list_open[select_ns] <= 1'b0;
      end
      if (space_go_match) begin
        list_open[space_go_index] <= 1'b0;
      end
      if (load_valid) begin
        list_open[load_index] <= (load.kind == KIND_COPY) ||
            ((load.kind == KIND_DSM) && (load.blocks != BLKCNT_W'(1)));
      end
    end
  end

  // Size the next piece of the selected command
  assign step_live = active[select_ns];
  assign step_cancel = cancel[select_ns];
  assign step_kind = state_kind[select_ns];
  assign step_left = state_left[select_ns];
  assign step_edge = state_edge[select_ns];
  assign step_cap = state_4k[select_ns] ? CAP_4K : CAP_512;
  assign step_nearest = (step_edge < step_left) ? step_edge : step_left;
  assign step_blocks = space_kind[select_ns] ? step_left
      : (step_cap < step_nearest) ? step_cap : step_nearest;
  assign step_reload = (state_shift[select_ns] >= 5'(EDGE_W)) ? EDGE_FAR
      : EDGE_W'(1) << state_shift[select_ns];

  // Find the next namespace of a flush of all namespaces
  assign step_lowest = flush_mask & (~flush_mask + 1'b1);
  assign step_mask_left = flush_mask & ~step_lowest;

  always_comb begin
    step_flush_ns = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (step_lowest[n]) begin
        step_flush_ns = NS_IDX_W'(n);
      end
    end
  end

  always_comb begin
    step_piece = 1'b0;
    step_last = 1'b0;
    step_op = POP_READ;
    step_list = 1'b0;
    step_target = ns_t'(select_ns);
    if (step_live && !select_granted && !step_cancel && list_due[select_ns]) begin
      // Fetch a host list ahead of every other piece of its command
      step_piece = 1'b1;
      step_list = 1'b1;
      step_op = POP_LIST;
    end else if (step_live && (select_granted || !step_cancel)) begin
      case (step_kind)
        KIND_READ, KIND_WRITE, KIND_COMPARE, KIND_CAW, KIND_VERIFY, KIND_ZEROES, KIND_UNCORR,
            KIND_DSM, KIND_ZEROES_PI: begin
          step_piece = select_granted;
          step_last  = (step_blocks == step_left);
          case (step_kind)
            KIND_WRITE: step_op = POP_WRITE;
            KIND_COMPARE: step_op = POP_COMPARE;
            KIND_CAW: step_op = POP_CAW;
            KIND_VERIFY: step_op = POP_VERIFY;
            KIND_ZEROES: step_op = POP_WRITE_ZEROES;
            KIND_ZEROES_PI: step_op = POP_ZEROES_PI;
            KIND_UNCORR: step_op = POP_WRITE_UNCORR;
            KIND_DSM: step_op = POP_DEALLOCATE;
            default: step_op = POP_READ;
          endcase
        end
        KIND_FLUSH: begin
          step_piece = 1'b1;
          step_last = 1'b1;
          step_op = POP_FLUSH;
        end
        KIND_COPY: begin
          if (copy_run[select_ns]) begin
            step_piece = select_granted;
            step_last = (step_blocks == step_left);
            step_op = POP_COPY_WRITE;
          end else begin
            step_piece = 1'b0;
          end
        end
        KIND_FLUSH_ALL: begin
          step_piece = (flush_mask != '0);
          step_last = (step_mask_left == '0);
          step_op = POP_FLUSH;
          step_target = ns_t'(step_flush_ns);
        end
        default: begin
          step_piece = 1'b0;
        end
      endcase
    end
  end

  // A Copy picked again while it waits for its run neither steps nor ends
  assign copy_hold_step = step_live && (step_kind == KIND_COPY) && !copy_run[select_ns] &&
      copy_wait[select_ns] && !copy_empty[select_ns];
  assign step_end = step_live && !copy_hold_step && (!step_piece || step_last);
  assign step_end_count = state_count[select_ns] + BLKCNT_W'(step_piece);
  assign step_fire = select_valid
      && (!step_piece || (piece_free && tag_valid))
      && (!step_end || end_space);
  assign tag_take = step_fire && step_piece;
  assign granted_fire = step_fire && select_granted;
  assign end_fire = step_fire && step_end;

  // Update the command state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      cancel <= '0;
      deleted <= '0;
      list_due <= '0;
      state_4k <= '0;
      state_fua <= '0;
      state_deac <= '0;
      state_lr <= '0;
      flush_mask <= '0;
      state_spans <= '0;
      state_atomic <= '0;
      state_multi <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        state_second[n] <= '0;
        state_granule[n] <= '0;
        state_slot[n] <= '0;
        state_kind[n] <= KIND_NONE;
        state_slba[n] <= '0;
        state_left[n] <= '0;
        state_blocks[n] <= '0;
        state_edge[n] <= '0;
        state_offset[n] <= '0;
        state_count[n] <= '0;
        state_shift[n] <= '0;
        state_tenant[n] <= '0;
        state_sqid[n] <= '0;
      end
    end else begin
      if (cancel_valid && active[cancel_index] && (state_slot[cancel_index] == cancel_slot)) begin
        cancel[cancel_index] <= 1'b1;
      end
      for (int n = 0; n < NUM_NS; n++) begin
        if (delete_now[n]) begin
          cancel[n]  <= 1'b1;
          deleted[n] <= 1'b1;
        end
      end
      if (step_fire && step_live) begin
        state_count[select_ns] <= step_end_count;
        if (step_kind == KIND_FLUSH_ALL) begin
          flush_mask <= step_mask_left;
        end
        if (step_list) begin
          list_due[select_ns] <= 1'b0;
        end
        if (step_piece && !step_list) begin
          if (step_edge == step_blocks) begin
            state_granule[select_ns] <= state_granule[select_ns] + 1'b1;
          end
          state_left[select_ns] <= step_left - step_blocks;
          state_offset[select_ns] <= state_offset[select_ns] + step_blocks;
          state_edge[select_ns] <= (step_edge == step_blocks) ? step_reload
              : step_edge - step_blocks;
        end
        if (step_end) begin
          active[select_ns] <= 1'b0;
        end
      end
      if (go_match && !copy_go.resume) begin
        state_left[go_index]   <= copy_go.blocks;
        state_blocks[go_index] <= copy_go.blocks;
      end
      // A deallocate piece whose list failed its check carries one block and raises no barrier
      if (space_go_match && !space_go_ok) begin
        state_left[space_go_index] <= BLKCNT_W'(1);
      end
      if (load_valid) begin
        active[load_index] <= 1'b1;
        cancel[load_index] <= load_deleting;
        deleted[load_index] <= load_deleting;
        state_sqid[load_index] <= load.sqid;
        // A Dataset Management list is at least 16 bytes, and without one the command is a block
        list_due[load_index] <= (load.kind == KIND_COPY) ||
            ((load.kind == KIND_DSM) && (load.blocks != BLKCNT_W'(1)));
        state_slot[load_index] <= load.slot;
        state_kind[load_index] <= load.kind;
        state_slba[load_index] <= load.slba;
        state_left[load_index] <= load.blocks;
        state_blocks[load_index] <= load.blocks;
        state_edge[load_index] <= load.to_edge;
        state_offset[load_index] <= '0;
        state_count[load_index] <= '0;
        state_shift[load_index] <= load.granule_shift;
        state_4k[load_index] <= load.lba_4k;
        state_tenant[load_index] <= load.tenant;
        state_fua[load_index] <= load.fua;
        state_deac[load_index] <= load.deac;
        state_lr[load_index] <= load.lr;
        state_second[load_index] <= load.second_slot;
        state_granule[load_index] <= load.granule;
        state_spans[load_index] <= load.spans;
        state_atomic[load_index] <= load.atomic;
        state_multi[load_index] <= load.multi;
        if (load.kind == KIND_FLUSH_ALL) begin
          flush_mask <= load_flush_mask;
        end
      end
    end
  end

  // Count pieces of each class from split to finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        atomic_count[n] <= '0;
        multi_count[n]  <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (step_fire && step_piece && (select_ns == NS_IDX_W'(n)) && state_atomic[n]
            && !(retire_valid && retire_class.atomic && (retire_index == NS_IDX_W'(n)))) begin
          atomic_count[n] <= atomic_count[n] + 1'b1;
        end else if (retire_valid && retire_class.atomic && (retire_index == NS_IDX_W'(n))
            && !(step_fire && step_piece && (select_ns == NS_IDX_W'(n)) && state_atomic[n])) begin
          atomic_count[n] <= atomic_count[n] - 1'b1;
        end
        if (step_fire && step_piece && (select_ns == NS_IDX_W'(n)) && state_multi[n]
            && !(retire_valid && retire_class.multi && (retire_index == NS_IDX_W'(n)))) begin
          multi_count[n] <= multi_count[n] + 1'b1;
        end else if (retire_valid && retire_class.multi && (retire_index == NS_IDX_W'(n))
            && !(step_fire && step_piece && (select_ns == NS_IDX_W'(n)) && state_multi[n])) begin
          multi_count[n] <= multi_count[n] - 1'b1;
        end
      end
    end
  end

  // Hold the piece for the issue stage in a skid, so the credit handshake stops there
  always_comb begin
    step_out.tag = tag;
    step_out.slot = state_slot[select_ns];
    step_out.second_slot = state_second[select_ns];
    step_out.granule = state_granule[select_ns];
    step_out.spans = state_spans[select_ns];
    step_out.atomic = state_atomic[select_ns];
    step_out.multi = state_multi[select_ns];
    step_out.op = step_op;
    step_out.ns = step_target;
    step_out.home_ns = ns_t'(select_ns);
    step_out.tenant = state_tenant[select_ns];
    step_out.slba_base = state_slba[select_ns];
    step_out.blk_offset = state_offset[select_ns];
    // A list piece carries its length in bytes
    if (step_op == POP_FLUSH) begin
      step_out.nblk = '0;
    end else if (step_op == POP_LIST) begin
      step_out.nblk = step_left;
    end else begin
      step_out.nblk = step_blocks;
    end
    step_out.last = step_last;
    step_out.fua  = state_fua[select_ns];
    step_out.deac = state_deac[select_ns];
    step_out.lr   = state_lr[select_ns];
  end

  fxn_lib_skid #(
      .T(trk_piece_t)
  ) u_piece_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_fire && step_piece),
      .in_ready(piece_free),
      .in_data(step_out),
      .out_valid(piece_valid),
      .out_ready(piece_ready),
      .out_data(piece)
  );

  // Report the bytes that the rate limiter charged to the window
  assign issue_valid = step_fire && step_piece;
  assign issue_tag = tag;
  assign issue_bytes = (select_granted && !select_free && !space_kind[select_ns])
      ? bytes_t'(step_blocks) << (state_4k[select_ns] ? 12 : 9) : '0;

  // Queue the end of each command, a scrubbed one in a cycle without a step end
  assign end_entry.slot = state_slot[select_ns];
  assign end_entry.count = step_end_count;
  assign end_entry.deleted = deleted[select_ns];
  assign scrub_entry.slot = scrub_end_slot;
  assign scrub_entry.count = '0;
  assign scrub_entry.deleted = 1'b1;
  assign end_take = step_fire && step_end;
  assign scrub_end_ready = end_space && !end_take;

  fxn_lib_fifo #(
      .T(trk_split_end_t),
      .DEPTH(END_DEPTH)
  ) u_end (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(end_take || scrub_end_valid),
      .in_ready(end_space),
      .in_data(end_take ? end_entry : scrub_entry),
      .out_valid(split_end_valid),
      .out_ready(split_end_ready),
      .out_data(split_end),
      .count(unused_end_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid && select_granted |-> !deleted[select_ns])
  else $error("fxn_track_split_step: piece granted to a command ended for SQ deletion");
  assert property (@(posedge clk) disable iff (!rst_n)
      step_fire && step_end && deleted[select_ns] |-> !step_piece && ((step_end_count == '0)
      || cut_ok[select_ns]))
  else $error("fxn_track_split_step: command cut for SQ deletion in a state that can't be cut");
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid && select_granted |-> active[select_ns] && data_kind[select_ns])
  else $error("fxn_track_split_step: grant for a namespace with no data command");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !active[load_index])
  else $error("fxn_track_split_step: load over a live command");
  assert property (@(posedge clk) disable iff (!rst_n)
      step_fire && step_piece && (step_kind != KIND_FLUSH) && (step_kind != KIND_FLUSH_ALL)
      && !step_list |-> step_blocks != '0 && step_blocks <= step_left)
  else $error("fxn_track_split_step: empty or oversized piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && !piece_ready |=> piece_valid && $stable(
      piece
  ))
  else $error("fxn_track_split_step: piece changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && retire_class.atomic |-> atomic_count[retire_index] != '0)
  else $error("fxn_track_split_step: atomic piece retired with none counted");
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && retire_class.multi |-> multi_count[retire_index] != '0)
  else $error("fxn_track_split_step: multi-piece command piece retired with none counted");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state_atomic[select_ns] && state_multi[select_ns]))
  else $error("fxn_track_split_step: command in both classes");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (load.kind == KIND_CAW) |-> !load.multi
      && (load.blocks <= (load.lba_4k ? CAP_4K : CAP_512))
      && ((load.granule_shift >= 5'(NLB_W)) || (32'(load.blocks) <= (32'd1 << load.granule_shift))))
  else $error("fxn_track_split_step: fused pair larger than one piece or two granules");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && kind_is_space(
      load.kind
  ) |-> load.to_edge == EDGE_FAR && !load.multi)
  else $error("fxn_track_split_step: barrier command split at a granule edge");
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid && select_granted && (step_kind == KIND_DSM) |-> !list_open[select_ns])
  else $error("fxn_track_split_step: deallocate piece granted before its list was checked");
  assert property (@(posedge clk) disable iff (!rst_n)
      space_go_valid |-> space_go_match && list_open[space_go_index] && !list_due[space_go_index])
  else $error("fxn_track_split_step: list check for a namespace not waiting for one");
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_go_valid && !copy_go.resume |-> go_match && copy_wait[go_index])
  else $error("fxn_track_split_step: Copy run for a namespace not waiting for one");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load.kind != KIND_NONE)
  else $error("fxn_track_split_step: command with an unsupported opcode");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (load.kind == KIND_FLUSH_ALL) |-> load_index == '0)
  else $error("fxn_track_split_step: flush of all namespaces outside queue 0");
`endif

endmodule
