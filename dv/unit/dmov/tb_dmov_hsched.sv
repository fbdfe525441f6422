// Host-out round robin unit testbench

module tb_dmov_hsched;
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_TAG = CFG.num_tag;
  localparam int NUM_TENANT = CFG.num_tenant;
  localparam int TAG_AW = $clog2(NUM_TAG);
  localparam int SEG_DEPTH = 32;
  localparam int MAX_SEGS = 6;
  localparam int LAND_SLACK = 3;

  typedef struct {
    dmov_piece_t piece;
    bit err;
    status_t status;
    seg_t data[$];
    seg_t meta[$];
    longint granted;
    longint land_at;
    longint landed;
    longint entered;
    bit segs_in;
    bit out;
    int segs_left;
    int progress;
    longint ready_at;
    int streams_open;
    // Answers as the walker sends them, metadata parts first
    bit feed_meta[$];
    seg_t feed_seg[$];
    int data_total;
    int meta_total;
    bit early;
    bit hold_next;
  } piece_model_t;

  // One turn handed out, as host-out and the builders see it
  typedef struct {
    int id;
    int tenant;
    int blocks;
    bit pause;
    int next_block;
  } turn_model_t;

  logic clk;
  logic rst_n;
  logic piece_valid;
  logic piece_ready;
  dmov_piece_t piece;
  logic summary_valid;
  logic summary_ready;
  logic summary_err;
  status_t summary_status;
  logic data_seg_valid;
  logic data_seg_ready;
  seg_t data_seg;
  logic meta_seg_valid;
  logic meta_seg_ready;
  seg_t meta_seg;
  logic grant_valid;
  logic [TAG_AW-1:0] grant_tag;
  logic land_valid;
  logic [TAG_AW-1:0] land_tag;
  logic out_valid;
  logic out_ready;
  dmov_piece_t out_piece;
  logic out_err;
  status_t out_status;
  logic out_data_seg_valid;
  logic out_data_seg_ready;
  seg_t out_data_seg;
  logic out_meta_seg_valid;
  logic out_meta_seg_ready;
  seg_t out_meta_seg;
  logic [DMOV_NBLK_W-1:0] out_start_block;
  logic out_hold;
  logic out_pending;
  logic out_late;
  logic out_stopped;
  logic [DMOV_LIST_BYTES_W-1:0] stream_data_bytes;
  logic stream_data_open;
  logic [DMOV_LIST_BYTES_W-1:0] stream_meta_bytes;
  logic stream_meta_open;
  logic stream_full;
  logic late_valid;
  tag_t late_tag;
  logic late_err;
  status_t late_status;
  logic others_waiting;
  logic turn_valid;
  tenant_t turn_tenant;
  logic turn_finished;
  logic [DMOV_NBLK_W-1:0] turn_next_block;
  logic turn_hold_next;
  logic [1:0] end_valid;
  logic [1:0] end_pause;
  logic [1:0] rest_valid;
  seg_t rest_seg[2];

  fxn_dmov_hsched #(
      .CFG(CFG),
      .SEG_DEPTH(SEG_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary_err(summary_err),
      .summary_status(summary_status),
      .data_seg_valid(data_seg_valid),
      .data_seg_ready(data_seg_ready),
      .data_seg(data_seg),
      .meta_seg_valid(meta_seg_valid),
      .meta_seg_ready(meta_seg_ready),
      .meta_seg(meta_seg),
      .grant_valid(grant_valid),
      .grant_tag(grant_tag),
      .land_valid(land_valid),
      .land_tag(land_tag),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_piece(out_piece),
      .out_err(out_err),
      .out_status(out_status),
      .out_data_seg_valid(out_data_seg_valid),
      .out_data_seg_ready(out_data_seg_ready),
      .out_data_seg(out_data_seg),
      .out_meta_seg_valid(out_meta_seg_valid),
      .out_meta_seg_ready(out_meta_seg_ready),
      .out_meta_seg(out_meta_seg),
      .out_start_block(out_start_block),
      .out_hold(out_hold),
      .out_pending(out_pending),
      .out_late(out_late),
      .out_stopped(out_stopped),
      .others_waiting(others_waiting),
      .late_valid(late_valid),
      .late_tag(late_tag),
      .late_err(late_err),
      .late_status(late_status),
      .stream_data_bytes(stream_data_bytes),
      .stream_data_open(stream_data_open),
      .stream_meta_bytes(stream_meta_bytes),
      .stream_meta_open(stream_meta_open),
      .stream_full(stream_full),
      .turn_valid(turn_valid),
      .turn_tenant(turn_tenant),
      .turn_finished(turn_finished),
      .turn_next_block(turn_next_block),
      .turn_hold_next(turn_hold_next),
      .turn_stopped(1'b0),
      .turn_need_data('0),
      .turn_need_meta('0),
      .data_turn_end_valid(end_valid[0]),
      .data_turn_end_pause(end_pause[0]),
      .data_rest_valid(rest_valid[0]),
      .data_rest_seg(rest_seg[0]),
      .meta_turn_end_valid(end_valid[1]),
      .meta_turn_end_pause(end_pause[1]),
      .meta_rest_valid(rest_valid[1]),
      .meta_rest_seg(rest_seg[1])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int num_pieces = 3000;
  int tenants_used = 6;
  int land_spread = 400;
  int long_percent = 0;
  int early_count = 0;
  int late_count = 0;
  int errors = 0;
  bit trace = 0;
  bit gate_mode = 0;
  longint cycle = 0;

  piece_model_t pieces[int];
  int granted_order[$];
  int walk_order[$];
  int tenant_queue[NUM_TENANT][$];
  int served_order[$];
  int pending_id = -1;
  int late_check_id = -1;
  int data_expect[$];
  int meta_expect[$];
  int free_tags[$];
  int tag_owner[NUM_TAG];
  int passes[NUM_TENANT][NUM_TENANT];
  int next_id = 0;
  int served = 0;
  int turns = 0;
  int pauses = 0;
  int rests = 0;
  bit tenant_busy[NUM_TENANT];
  turn_model_t stream_turns[2][$];
  turn_model_t report_queue[$];
  longint report_at[$];
  int max_passes = 0;
  longint land_queue_at[$];
  int land_queue_id[$];

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // Make a piece with random tenant, answers and summary. A long piece has more segments than a
  // ring holds, and its metadata comes in parts that each fit.
  function automatic int new_piece(int tag);
    piece_model_t model;
    int id = next_id++;
    bit long_answer = ($urandom_range(0, 99) < long_percent);
    int data_count = long_answer ? $urandom_range(SEG_DEPTH + 1, 5 * SEG_DEPTH) :
        $urandom_range(1, MAX_SEGS - 1);
    int meta_count = 0;
    int data_fed = 0;
    int meta_fed = 0;
    model.piece = '0;
    model.piece.tag = tag_t'(tag);
    model.piece.slot = slot_t'($urandom);
    model.piece.tenant = ($urandom_range(0, 9) == 0) ? tenant_t'(NUM_TENANT - 1) :
        tenant_t'($urandom_range(0, tenants_used - 1));
    model.piece.op = POP_READ;
    model.piece.vbase = DMOV_VCHUNK_W'($urandom);
    model.piece.blocks = DMOV_NBLK_W'($urandom_range(1, 128));
    model.piece.has_meta = ($urandom_range(0, 2) == 0);
    model.err = ($urandom_range(0, 15) == 0);
    model.status = model.err ? status_t'($urandom_range(1, 255)) : '0;
    for (int index = 0; index < data_count; index++) begin
      seg_t seg;
      seg.tag = tag_t'(tag);
      seg.addr = {$urandom, $urandom};
      seg.length = SEG_LEN_W'($urandom);
      seg.last = (index == data_count - 1);
      seg.err = seg.last && model.err;
      seg.status = seg.err ? model.status : '0;
      model.data.push_back(seg);
    end
    if (model.piece.has_meta) begin
      meta_count = long_answer ? $urandom_range(1, 3 * SEG_DEPTH) : $urandom_range(1, 2);
      for (int index = 0; index < meta_count; index++) begin
        seg_t seg;
        seg.tag = tag_t'(tag);
        seg.addr = {$urandom, $urandom};
        seg.length = SEG_LEN_W'($urandom);
        seg.last = (index == meta_count - 1);
        seg.err = 1'b0;
        seg.status = '0;
        model.meta.push_back(seg);
      end
    end
    while (data_fed < data_count || meta_fed < meta_count) begin
      int part;
      part = $urandom_range(1, SEG_DEPTH);
      for (int index = 0; index < part && meta_fed < meta_count; index++) begin
        model.feed_meta.push_back(1'b1);
        model.feed_seg.push_back(model.meta[meta_fed++]);
      end
      part = long_answer ? $urandom_range(1, 2 * SEG_DEPTH) : data_count;
      for (int index = 0; index < part && data_fed < data_count; index++) begin
        model.feed_meta.push_back(1'b0);
        model.feed_seg.push_back(model.data[data_fed++]);
      end
    end
    model.data_total = data_count;
    model.meta_total = meta_count;
    model.early = 1'b0;
    model.granted = cycle;
    model.land_at = cycle + $urandom_range(1, land_spread);
    model.landed = -1;
    model.entered = -1;
    model.segs_left = model.data.size() + model.meta.size();
    model.progress = 0;
    model.ready_at = -1;
    model.streams_open = model.piece.has_meta ? 2 : 1;
    pieces[id] = model;
    return id;
  endfunction

  // Grant pieces and schedule their landing
  initial begin
    grant_valid = 1'b0;
    grant_tag   = '0;
    for (int tag = 0; tag < NUM_TAG; tag++) begin
      free_tags.push_back(tag);
      tag_owner[tag] = -1;
    end
    @(posedge rst_n);
    repeat (2) @(posedge clk);
    while (next_id < num_pieces) begin
      if (free_tags.size() != 0 && $urandom_range(0, 3) != 0) begin
        automatic int pick = $urandom_range(0, free_tags.size() - 1);
        automatic int tag = free_tags[pick];
        automatic int id;
        free_tags.delete(pick);
        id = new_piece(tag);
        tag_owner[tag] = id;
        granted_order.push_back(id);
        walk_order.push_back(id);
        grant_valid <= 1'b1;
        grant_tag   <= TAG_AW'(tag);
      end else begin
        grant_valid <= 1'b0;
      end
      @(posedge clk);
    end
    grant_valid <= 1'b0;
  end

  // Land first blocks one a cycle, in the order their times come up
  initial begin
    land_valid = 1'b0;
    land_tag   = '0;
    @(posedge rst_n);
    forever begin
      automatic int due = -1;
      foreach (pieces[id]) begin
        if (pieces[id].landed < 0 && pieces[id].land_at <= cycle && due < 0) due = id;
      end
      if (due >= 0) begin
        pieces[due].landed = cycle;
        land_valid <= 1'b1;
        land_tag   <= TAG_AW'(pieces[due].piece.tag);
      end else begin
        land_valid <= 1'b0;
      end
      @(posedge clk);
    end
  end

  // Feed each piece's answers in parts, metadata first, holding a segment until it is taken
  int walk_id = -1;

  always @(posedge clk) begin
    automatic bit taken = (data_seg_valid && data_seg_ready) || (meta_seg_valid && meta_seg_ready);
    automatic bit hold = (data_seg_valid || meta_seg_valid) && !taken;
    if (!rst_n) begin
      data_seg_valid <= 1'b0;
      meta_seg_valid <= 1'b0;
    end else begin
      if (taken) begin
        void'(pieces[walk_id].feed_meta.pop_front());
        void'(pieces[walk_id].feed_seg.pop_front());
        if (pieces[walk_id].feed_seg.size() == 0) begin
          pieces[walk_id].segs_in = 1'b1;
          walk_id = -1;
        end
      end
      if (walk_id < 0 && walk_order.size() != 0) begin
        walk_id = walk_order.pop_front();
      end
      data_seg_valid <= 1'b0;
      meta_seg_valid <= 1'b0;
      if (walk_id >= 0 && (hold || $urandom_range(0, 3) != 0)) begin
        if (!pieces[walk_id].feed_meta[0]) begin
          data_seg_valid <= 1'b1;
          data_seg <= pieces[walk_id].feed_seg[0];
        end else begin
          meta_seg_valid <= 1'b1;
          meta_seg <= pieces[walk_id].feed_seg[0];
        end
      end
    end
  end

  // Take turns with random stalls, as host-out does
  int busy = 0;
  longint previous_out = 0;

  // A held piece takes 8-block turns and pauses at random, unless its answer failed
  function automatic turn_model_t plan_turn(int id, int start, bit hold);
    turn_model_t turn;
    turn.id = id;
    turn.tenant = pieces[id].piece.tenant;
    turn.blocks = pieces[id].piece.blocks;
    turn.pause = hold && !pieces[id].err && ($urandom_range(0, 2) != 0);
    turn.next_block = turn.pause ? start + 8 : pieces[id].piece.blocks;
    return turn;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= (busy == 0) && !(gate_mode && report_queue.size() != 0) &&
        ($urandom_range(0, 3) != 0);
    if (busy != 0) busy <= busy - 1;

    // Check the held summary a cycle after it was taken
    if (late_check_id >= 0) begin
      if (!late_valid || late_tag != pieces[late_check_id].piece.tag ||
          late_err != pieces[late_check_id].err ||
          (late_err && late_status != pieces[late_check_id].status))
        fail($sformatf("held summary of piece %0d differs", late_check_id));
      late_check_id = -1;
    end

    // Note each piece entering, and the summary of one that entered before its answer was in
    if (piece_valid && piece_ready) begin
      automatic int id = granted_order.pop_front();
      if (piece != pieces[id].piece) fail($sformatf("piece %0d entered out of grant order", id));
      pieces[id].entered = cycle;
      pieces[id].ready_at = cycle;
      tenant_queue[pieces[id].piece.tenant].push_back(id);
      pieces[id].hold_next = (pieces[id].piece.blocks > 8) || !summary_valid;
      if (!summary_valid) begin
        pieces[id].early = 1'b1;
        pending_id = id;
        early_count++;
        if (pieces[id].data_total <= SEG_DEPTH && pieces[id].meta_total <= SEG_DEPTH)
          fail($sformatf("piece %0d of %0d and %0d segments entered before its answer was in", id,
                         pieces[id].data_total, pieces[id].meta_total));
        if (trace) $display("[%0d] piece %0d enters before its answer is in", cycle, id);
      end else if (!pieces[id].segs_in) begin
        fail($sformatf("piece %0d entered with a summary before its answer was in", id));
      end
    end else if (summary_valid && summary_ready) begin
      if (pending_id < 0 || !pieces[pending_id].segs_in) begin
        fail("summary taken with no piece waiting for it");
      end else begin
        late_check_id = pending_id;
        pending_id = -1;
        late_count++;
      end
    end

    // Offer pieces in grant order, each with its summary once its answer is in
    if (pending_id >= 0) begin
      piece_valid <= 1'b0;
      summary_valid <= pieces[pending_id].segs_in;
      summary_err <= pieces[pending_id].err;
      summary_status <= pieces[pending_id].status;
    end else if (granted_order.size() != 0) begin
      piece_valid <= 1'b1;
      summary_valid <= pieces[granted_order[0]].segs_in;
      piece <= pieces[granted_order[0]].piece;
      summary_err <= pieces[granted_order[0]].err;
      summary_status <= pieces[granted_order[0]].status;
    end else begin
      piece_valid   <= 1'b0;
      summary_valid <= 1'b0;
    end

    // Check each turn served
    if (out_valid && out_ready) begin
      automatic int tag = out_piece.tag;
      automatic int id = tag_owner[tag];
      automatic int tenant = out_piece.tenant;
      busy <= $urandom_range(0, 12);
      previous_out <= cycle;
      if (id < 0 || pieces[id].out) begin
        fail($sformatf("tag %0d served with no piece waiting", tag));
      end else begin
        automatic int left = pieces[id].piece.blocks - pieces[id].progress;
        // A piece whose summary is pending stays held, so that host-out can end its turn early
        automatic bit want_hold = pieces[id].hold_next;
        automatic turn_model_t turn;
        // A piece that entered before its answer was in may be served with its summary pending
        if (out_piece != pieces[id].piece)
          fail($sformatf("piece %0d served with other fields", id));
        else if (out_pending && (!pieces[id].early || out_err))
          fail($sformatf("piece %0d served with a pending summary", id));
        else if (!out_pending && (out_err != pieces[id].err ||
                                  (out_err && out_status != pieces[id].status)))
          fail($sformatf("piece %0d served with another summary", id));
        if (out_stopped) fail($sformatf("piece %0d served as stopped, which no turn reported", id));
        if (out_late && !pieces[id].early)
          fail($sformatf("piece %0d served with a late summary it never had", id));
        if (pieces[id].landed < 0) fail($sformatf("piece %0d served before it landed", id));
        if (tenant_queue[tenant].size() == 0 || tenant_queue[tenant][0] != id)
          fail($sformatf("piece %0d of tenant %0d served out of its tenant's order", id, tenant));
        if (tenant_busy[tenant]) fail($sformatf("tenant %0d served while its turn is out", tenant));
        if (int'(out_start_block) != pieces[id].progress)
          fail($sformatf("piece %0d resumed at block %0d, not %0d", id, out_start_block,
                         pieces[id].progress));
        if (out_hold != want_hold) fail($sformatf("piece %0d held %0d with %0d blocks left", id,
                                                  out_hold, left));
        turn = plan_turn(id, pieces[id].progress, out_hold);
        turns++;
        if (trace) $display("[%0d] turn of piece %0d tag %0d tenant %0d from block %0d of %0d, hold %0d, pause %0d",
                            cycle, id, tag, tenant, out_start_block, pieces[id].piece.blocks, out_hold, turn.pause);
        stream_turns[0].push_back(turn);
        if (pieces[id].piece.has_meta) stream_turns[1].push_back(turn);
        if (out_hold) begin
          // Take nothing more while a held turn is out, as the port does in gate mode
          if (gate_mode) out_ready <= 1'b0;
          tenant_busy[tenant] = 1'b1;
          report_queue.push_back(turn);
          report_at.push_back(cycle + $urandom_range(1, 30));
        end
        pieces[id].progress = turn.next_block;
        if (!turn.pause) begin
          void'(tenant_queue[tenant].pop_front());
          pieces[id].out = 1'b1;
          served++;
          if (served % 500 == 0) $display("[%0d] %0d pieces served in %0d turns", cycle, served, turns);
        end

        // Count each tenant passed over while its landed oldest piece waited
        for (int other = 0; other < NUM_TENANT; other++) begin
          if (other == tenant) begin
            for (int waiting = 0; waiting < NUM_TENANT; waiting++) passes[other][waiting] = 0;
          end else if (tenant_queue[other].size() != 0 && (gate_mode || !tenant_busy[other])) begin
            automatic int head = tenant_queue[other][0];
            if (pieces[head].landed >= 0 && pieces[head].landed + LAND_SLACK < previous_out &&
                pieces[head].ready_at >= 0 && pieces[head].ready_at + LAND_SLACK < previous_out) begin
              passes[other][tenant]++;
              if (passes[other][tenant] > max_passes) max_passes = passes[other][tenant];
              if (passes[other][tenant] > 1)
                fail($sformatf("tenant %0d served twice while tenant %0d waited", tenant, other));
            end
          end
        end
      end
    end
  end

  // Report the ends of held turns in order, one a cycle, some time after they were taken
  always @(posedge clk) begin
    turn_valid <= 1'b0;
    if (rst_n && report_queue.size() != 0 && report_at[0] <= cycle) begin
      automatic turn_model_t turn = report_queue.pop_front();
      automatic int id = turn.id;
      automatic int tenant = turn.tenant;
      automatic int left = turn.blocks - turn.next_block;
      void'(report_at.pop_front());
      if (trace) $display("[%0d] report piece %0d tenant %0d pause %0d next %0d", cycle, id, tenant,
                          turn.pause, turn.next_block);
      turn_valid <= 1'b1;
      turn_tenant <= tenant_t'(tenant);
      turn_finished <= !turn.pause;
      turn_next_block <= DMOV_NBLK_W'(turn.next_block);
      turn_hold_next <= (left > 8) || (pending_id == id);
      if (turn.pause) pieces[id].hold_next = (left > 8) || (pending_id == id);
      tenant_busy[tenant] = 1'b0;
      if (turn.pause) begin
        pieces[id].ready_at = cycle + 1;
        pauses++;
      end else if (tenant_queue[tenant].size() != 0) begin
        automatic int head = tenant_queue[tenant][0];
        if (pieces[head].ready_at < cycle + 1) pieces[head].ready_at = cycle + 1;
      end
    end
  end

  // Take each turn's segments as a builder does. A paused turn takes some of its piece's segments
  // and may hand back part of the last one. A finished turn takes all that are left.
  logic [1:0] take_ready;

  assign out_data_seg_ready = take_ready[0];
  assign out_meta_seg_ready = take_ready[1];

  for (genvar stream = 0; stream < 2; stream++) begin : g_builder
    int taken_count;
    int plan_count;
    bit planned;
    bit cut;
    seg_t last_taken;

    always @(posedge clk) begin
      automatic logic seg_valid_now = (stream == 0) ? out_data_seg_valid : out_meta_seg_valid;
      automatic seg_t seg_now = (stream == 0) ? out_data_seg : out_meta_seg;
      automatic logic seg_ready_now = (stream == 0) ? out_data_seg_ready : out_meta_seg_ready;
      // Drive random pause and rest flags while no turn ends, since only end_valid qualifies them
      end_valid[stream] <= 1'b0;
      rest_valid[stream] <= $urandom_range(0, 1);
      end_pause[stream] <= $urandom_range(0, 1);
      if (!rst_n) begin
        planned = 1'b0;
        take_ready[stream] <= 1'b0;
      end else begin
        if (seg_valid_now && seg_ready_now) begin
          if (stream_turns[stream].size() == 0) begin
            fail($sformatf("segment on stream %0d with no turn served", stream));
          end else begin
            automatic int id = stream_turns[stream][0].id;
            automatic seg_t want = (stream == 0) ? pieces[id].data.pop_front() :
                pieces[id].meta.pop_front();
            if (seg_now != want)
              fail($sformatf("segment %0d of stream %0d of piece %0d differs: %p, not %p", taken_count,
                             stream, id, seg_now, want));
            last_taken = want;
            if (trace) $display("[%0d] stream %0d takes segment of piece %0d, %0d left", cycle, stream, id,
                                (stream == 0) ? pieces[id].data.size() : pieces[id].meta.size());
            taken_count++;
            pieces[id].segs_left--;
          end
        end

        if (stream_turns[stream].size() != 0) begin
          automatic turn_model_t turn = stream_turns[stream][0];
          automatic int id = turn.id;
          automatic int left = (stream == 0) ? pieces[id].data.size() : pieces[id].meta.size();
          if (!planned) begin
            planned = 1'b1;
            taken_count = 0;
            plan_count = turn.pause ? $urandom_range(1, left) : left;
            cut = turn.pause && ((plan_count == left) || ($urandom_range(0, 1) == 0));
          end
          if (taken_count < plan_count) begin
            take_ready[stream] <= ($urandom_range(0, 2) != 0);
          end else begin
            take_ready[stream] <= 1'b0;
          end
          // End the turn once its segments are taken and no segment is in flight
          if (taken_count == plan_count && !(seg_valid_now && seg_ready_now) &&
              $urandom_range(0, 3) == 0) begin
            end_valid[stream] <= 1'b1;
            end_pause[stream] <= turn.pause;
            rest_valid[stream] <= 1'b0;
            if (trace) $display("[%0d] stream %0d ends turn of piece %0d after %0d segments, pause %0d, cut %0d",
                                cycle, stream, id, taken_count, turn.pause, cut);
            if (turn.pause && cut) begin
              automatic seg_t rest = '0;
              automatic int used = $urandom_range(0, int'(last_taken.length) - 1);
              rest.tag = last_taken.tag;
              rest.addr = last_taken.addr + addr_t'(used);
              rest.length = last_taken.length - SEG_LEN_W'(used);
              if (rest.length == '0) rest.length = 1;
              rest.last = last_taken.last;
              rest.bucket = last_taken.bucket;
              rest_valid[stream] <= 1'b1;
              rest_seg[stream] <= rest;
              if (stream == 0) pieces[id].data.push_front(rest);
              else pieces[id].meta.push_front(rest);
              pieces[id].segs_left++;
              rests++;
            end
            void'(stream_turns[stream].pop_front());
            planned = 1'b0;
            take_ready[stream] <= 1'b0;
            // Free the piece once both streams have ended its last turn
            if (!turn.pause) begin
              pieces[id].streams_open--;
              if (pieces[id].streams_open == 0) begin
                if (pieces[id].segs_left != 0)
                  fail($sformatf("piece %0d ended with %0d segments left", id, pieces[id].segs_left));
                release_tag(id);
              end
            end
          end
        end else begin
          take_ready[stream] <= 1'b0;
        end
      end
    end
  end

  // Free a tag once its piece and every segment of it have gone
  function automatic void release_tag(int id);
    int tag = pieces[id].piece.tag;
    tag_owner[tag] = -1;
    free_tags.push_back(tag);
    pieces.delete(id);
  endfunction

  initial begin
    automatic int limit;
    void'($value$plusargs("pieces=%d", num_pieces));
    trace = $test$plusargs("trace");
    gate_mode = $test$plusargs("gate");
    void'($value$plusargs("tenants=%d", tenants_used));
    void'($value$plusargs("land_spread=%d", land_spread));
    void'($value$plusargs("long=%d", long_percent));
    limit = num_pieces * (40 + 3 * long_percent) + 20000;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display(
        "tb_dmov_hsched: %0d pieces over %0d tenants and tenant %0d, landing within %0d cycles%s, %0d%% with answers longer than the rings",
        num_pieces, tenants_used, NUM_TENANT - 1, land_spread,
        gate_mode ? ", one held turn out at a time" : "", long_percent);
    while (served < num_pieces && cycle < limit) @(posedge clk);
    repeat (200) @(posedge clk);
    if (served != num_pieces) fail($sformatf("%0d of %0d pieces served", served, num_pieces));
    if (pieces.size() != 0) begin
      automatic int first_id;
      void'(pieces.first(first_id));
      fail($sformatf("%0d pieces still hold segments, the first piece %0d with %0d, served %0d",
                     pieces.size(), first_id, pieces[first_id].segs_left, pieces[first_id].out));
    end
    $display("[%0d] %0d pieces served in %0d turns, %0d pauses, %0d rests, at most %0d passes of one tenant over another",
             cycle, served, turns, pauses, rests, max_passes);
    $display("%0d pieces entered before their answers were in, %0d summaries came after", early_count,
             late_count);
    if (long_percent > 0 && (early_count == 0 || late_count != early_count))
      fail($sformatf("%0d pieces entered early and %0d summaries came late", early_count, late_count));
    if (long_percent == 0 && early_count != 0)
      fail($sformatf("%0d pieces with short answers entered early", early_count));
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
