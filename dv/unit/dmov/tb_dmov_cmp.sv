// Compare engine unit testbench

module tb_dmov_cmp;
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_TAG = CFG.num_tag;
  localparam int PCHUNK_W = $clog2(CFG.buf_lines) - 3;
  localparam int VCHUNK_W = PCHUNK_W + 1;
  localparam int LINE_AW = PCHUNK_W + 3;
  localparam int TAG_AW = $clog2(NUM_TAG);
  localparam int READ_LATENCY = 3;

  typedef enum int {
    DIFF_NONE,
    DIFF_DATA,
    DIFF_META,
    DIFF_PI_ONLY
  } diff_kind_e;

  typedef struct {
    int tag;
    dmov_cmp_landed_t rec;
    status_t host_status;
    bit pi_on;
    bit guard32;
    int blocks;
    int md;
    diff_kind_e diff;
    int diff_block;
    int diff_beat;
    int media_fail;
    status_t media_status;
    piece_evt_t want_evt;
    dmov_free_t want_free;
    int limit;
    int take_stamp;
  } piece_model_t;

  logic clk;
  logic rst_n;
  logic rec_write_en;
  logic [TAG_AW-1:0] rec_write_tag;
  dmov_cmp_landed_t rec_write_data;
  logic landed_en;
  logic [TAG_AW-1:0] landed_tag;
  status_t landed_status;
  logic pi_set_valid;
  tag_t pi_set_tag;
  pi_ctl_t pi_set_ctl;
  logic media_valid;
  logic media_ready;
  piece_evt_t media_evt;
  logic land_take;
  logic land_commit;
  logic go_valid;
  logic go_ready;
  tag_t go_tag;
  dmov_landed_t go_info;
  logic host_valid;
  logic host_ready;
  logic [HDATA_W-1:0] host_data;
  logic [META_W-1:0] host_meta;
  logic host_last;
  logic map_write_en;
  logic [VCHUNK_W-1:0] map_write_addr;
  logic [PCHUNK_W-1:0] map_write_data;
  logic rd_valid;
  logic rd_ready;
  logic [LINE_AW-1:0] rd_line;
  logic rd_data_valid;
  logic rd_data_ready;
  logic [HDATA_W-1:0] rd_data;
  logic [META_W-1:0] rd_meta;
  logic evt_valid;
  logic evt_ready;
  piece_evt_t evt;
  logic free_valid;
  logic free_ready;
  logic [DMOV_VCHUNK_W-1:0] free_start;
  logic [DMOV_NCHUNK_W-1:0] free_count;
  tenant_t free_tenant;

  fxn_dmov_cmp #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rec_write_en(rec_write_en),
      .rec_write_tag(rec_write_tag),
      .rec_write_data(rec_write_data),
      .landed_en(landed_en),
      .landed_tag(landed_tag),
      .landed_status(landed_status),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .media_valid(media_valid),
      .media_ready(media_ready),
      .media_evt(media_evt),
      .land_take(land_take),
      .land_commit(land_commit),
      .go_valid(go_valid),
      .go_ready(go_ready),
      .go_tag(go_tag),
      .go_info(go_info),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_data(host_data),
      .host_meta(host_meta),
      .host_last(host_last),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail('0),
      .map_filled((VCHUNK_W + 1)'(2 ** VCHUNK_W)),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_line(rd_line),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data(rd_data),
      .rd_meta(rd_meta),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant)
  );

  piece_model_t pieces[int];
  logic [HDATA_W-1:0] line_data[int];
  logic [META_W-1:0] line_meta[int];
  int go_order[$];
  int free_tags[$];
  int errors;
  int done_count;
  int equal_count;
  int unequal_count;
  int media_error_count;
  int host_error_count;
  int caw_kept;
  int stall_pct;
  int take_count;
  int commit_count;
  int pending_commits;
  int frees_checked;
  dmov_free_t want_frees[int][$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic int phys_chunk(input int vchunk);
    return (vchunk ^ 'h15a) % (2 ** PCHUNK_W);
  endfunction

  function automatic int phys_line(input int vline);
    return phys_chunk(vline / 8) * 8 + vline % 8;
  endfunction

  // Media-format line of a block: data from the tag and position, metadata on the last M/8 beats
  function automatic void media_line(input piece_model_t piece, input int block, input int beat,
                                     output logic [HDATA_W-1:0] data,
                                     output logic [META_W-1:0] meta);
    int beats = piece.rec.compare.lba_4k ? 64 : 8;
    for (int w = 0; w < HDATA_W / 32; w++)
    data[32*w+:32] = {piece.tag[11:0], block[7:0], beat[5:0], w[5:0]};
    meta = '0;
    if (beat >= beats - piece.md / 8) meta = {piece.tag[15:0], block[15:0], beat[15:0], 16'hc0de};
  endfunction

  // PI lanes are the last one or two metadata lanes of the block
  function automatic bit pi_lane(input piece_model_t piece, input int beat);
    int beats = piece.rec.compare.lba_4k ? 64 : 8;
    return piece.pi_on && ((beat == beats - 1) || (piece.guard32 && beat == beats - 2));
  endfunction

  task automatic plan_piece(input int tag);
    piece_model_t piece;
    int beats;
    int chunks;
    int vbase;
    piece.tag = tag;
    piece.rec = '0;
    piece.rec.compare.lba_4k = ($urandom_range(0, 4) == 0);
    piece.blocks = $urandom_range(1, piece.rec.compare.lba_4k ? 2 : 9);
    piece.pi_on = $urandom_range(0, 1);
    piece.guard32 = piece.pi_on && $urandom_range(0, 1);
    piece.md = piece.guard32 ? 16 * $urandom_range(1, 2) :
        8 * $urandom_range(piece.pi_on ? 1 : 0, 3);
    beats = piece.rec.compare.lba_4k ? 64 : 8;
    chunks = piece.blocks * beats / 8 + 2;
    vbase = tag * 40;
    piece.rec.compare.vbase = DMOV_VCHUNK_W'(vbase);
    piece.rec.compare.chunks = DMOV_NCHUNK_W'(chunks);
    piece.rec.compare.data_chunks = DMOV_NCHUNK_W'(chunks);
    piece.rec.compare.blocks = DMOV_NBLK_W'(piece.blocks);
    piece.rec.compare.md8 = 4'(piece.md / 8);
    piece.rec.compare.tenant = tenant_t'($urandom);
    piece.rec.media_vbase = DMOV_VCHUNK_W'(vbase + chunks);
    piece.rec.media_chunks = DMOV_NCHUNK_W'(piece.blocks * beats / 8);
    piece.rec.caw = $urandom_range(0, 1);
    piece.host_status = ($urandom_range(0, 11) == 0) ?
        make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0) : STATUS_SUCCESS;

    // Pick the difference and the media outcome
    piece.diff = diff_kind_e'($urandom_range(0, 3));
    if (piece.diff == DIFF_META && piece.md <= (piece.pi_on ? (piece.guard32 ? 16 : 8) : 0))
      piece.diff = DIFF_DATA;
    if (piece.diff == DIFF_PI_ONLY && !piece.pi_on) piece.diff = DIFF_NONE;
    piece.diff_block = $urandom_range(0, piece.blocks - 1);
    piece.diff_beat  = $urandom_range(0, beats - 1);
    if (piece.diff == DIFF_META || piece.diff == DIFF_PI_ONLY) begin
      do piece.diff_beat = $urandom_range(beats - piece.md / 8, beats - 1);
          while ((piece.diff == DIFF_PI_ONLY) != pi_lane(piece, piece.diff_beat));
    end
    piece.media_fail   = -1;
    piece.media_status = STATUS_SUCCESS;
    case ($urandom_range(
        0, 7
    ))
      0: begin
        piece.media_fail = $urandom_range(0, piece.blocks - 1);
        piece.media_status =
            make_status(SCT_MEDIA, SC_GUARD_CHECK + 8'($urandom_range(0, 2)), 1'b0);
      end
      1: begin
        piece.media_fail   = 0;
        piece.media_status = make_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
      end
      default: ;
    endcase

    // Expected outcome: host landing error, then a miscompare ahead of the failing block, then the
    // media error
    piece.limit = (piece.media_fail >= 0) ? piece.media_fail : piece.blocks;
    piece.want_evt.tag = tag_t'(tag);
    piece.want_evt.kind = PEV_CMP_DONE;
    piece.want_evt.blk = '0;
    if (piece.host_status != STATUS_SUCCESS) begin
      piece.limit = 0;
      piece.want_evt.status = piece.host_status;
      host_error_count++;
    end else if ((piece.diff == DIFF_DATA || piece.diff == DIFF_META) &&
                 piece.diff_block < piece.limit) begin
      piece.want_evt.status = make_status(SCT_MEDIA, SC_COMPARE_FAILURE, 1'b0);
      piece.want_evt.blk = NLB_W'(piece.diff_block);
      unequal_count++;
    end else if (piece.media_fail >= 0) begin
      piece.want_evt.status = piece.media_status;
      piece.want_evt.blk = NLB_W'(piece.media_fail);
      media_error_count++;
    end else begin
      piece.want_evt.status = STATUS_SUCCESS;
      equal_count++;
    end
    piece.want_free.start  = piece.rec.compare.vbase;
    piece.want_free.tenant = piece.rec.compare.tenant;
    piece.want_free.count  = DMOV_NCHUNK_W'(chunks) + piece.rec.media_chunks;
    if (piece.rec.caw && piece.want_evt.status == STATUS_SUCCESS) caw_kept++;
    else if (piece.rec.caw) piece.want_free.count += DMOV_NCHUNK_W'(chunks);

    // Land the media region
    for (int block = 0; block < piece.blocks; block++) begin
      for (int beat = 0; beat < beats; beat++) begin
        logic [HDATA_W-1:0] data;
        logic [META_W-1:0] meta;
        int vline = (vbase + chunks) * 8 + block * beats + beat;
        media_line(piece, block, beat, data, meta);
        line_data[phys_line(vline)] = data;
        line_meta[phys_line(vline)] = meta;
      end
    end
    pieces[tag] = piece;
    want_frees[int'(piece.want_free.start)].push_back(piece.want_free);
  endtask

  // Chunk map, written once. Only the lower half of the virtual chunks is used, so no two of them
  // share a physical chunk.
  task automatic write_map();
    for (int vchunk = 0; vchunk < 2 ** VCHUNK_W; vchunk++) begin
      map_write_en   <= 1'b1;
      map_write_addr <= VCHUNK_W'(vchunk);
      map_write_data <= PCHUNK_W'(phys_chunk(vchunk));
      @(posedge clk);
    end
    map_write_en <= 1'b0;
  endtask

  // Write the compare record, then deliver the landing strobe and the media outcome in either
  // order. A piece whose host landing failed gets no media read.
  task automatic deliver(input int tag);
    piece_model_t piece = pieces[tag];
    bit host_ok = (piece.host_status == STATUS_SUCCESS);
    bit media_first = host_ok && $urandom_range(0, 1);
    pi_set_valid <= 1'b1;
    pi_set_tag <= tag_t'(tag);
    pi_set_ctl <= '0;
    pi_set_ctl.pi_type <= piece.pi_on ? 2'($urandom_range(1, 3)) : 2'd0;
    pi_set_ctl.guard32 <= piece.guard32;
    rec_write_en <= 1'b1;
    rec_write_tag <= TAG_AW'(tag);
    rec_write_data <= piece.rec;
    @(posedge clk);
    pi_set_valid <= 1'b0;
    rec_write_en <= 1'b0;
    for (int step = 0; step < (host_ok ? 2 : 1); step++) begin
      repeat ($urandom_range(0, 6)) @(posedge clk);
      if ((step == 0) == media_first) begin
        land_media(tag);
      end else begin
        landed_en <= 1'b1;
        landed_tag <= TAG_AW'(tag);
        landed_status <= piece.host_status;
        @(posedge clk);
        landed_en <= 1'b0;
      end
    end
  endtask

  // Land the piece's beats, with their commits trailing behind, then report the media outcome
  task automatic land_media(input int tag);
    piece_model_t piece = pieces[tag];
    int beats = piece.blocks * (piece.rec.compare.lba_4k ? 64 : 8);
    for (int beat = 0; beat < beats; beat++) begin
      land_take <= 1'b1;
      @(posedge clk);
    end
    land_take <= 1'b0;
    pieces[tag].take_stamp = take_count;
    media_valid <= 1'b1;
    media_evt.tag <= tag_t'(tag);
    media_evt.kind <= PEV_MEDIA_DONE;
    media_evt.status <= piece.media_status;
    media_evt.blk <= NLB_W'((piece.media_fail >= 0) ? piece.media_fail : 0);
    do @(posedge clk); while (!media_ready);
    media_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (land_take) begin
      take_count <= take_count + 1;
      pending_commits <= pending_commits + 1;
    end
    land_commit <= 1'b0;
    if (pending_commits > 0 && $urandom_range(0, 3) == 0) begin
      land_commit <= 1'b1;
      commit_count <= commit_count + 1;
      pending_commits <= pending_commits - 1 + (land_take ? 1 : 0);
    end
  end

  // Go handshakes and the host stream of each compared piece
  logic [HDATA_W-1:0] host_lines[$];
  logic [META_W-1:0] host_metas[$];
  bit host_lasts[$];

  always @(posedge clk) begin
    go_ready <= ($urandom_range(0, 99) >= stall_pct);
    if (rst_n && go_valid && go_ready) begin
      automatic int tag = int'(go_tag);
      automatic piece_model_t piece = pieces[tag];
      automatic int beats = piece.rec.compare.lba_4k ? 64 : 8;
      if (int'(go_info.blocks) != piece.limit || piece.limit == 0) begin
        $error("tag %0d: compare go for %0d blocks, expected %0d", tag, go_info.blocks,
               piece.limit);
        errors++;
      end
      if (commit_count < piece.take_stamp) begin
        $error("tag %0d: compare started before its media lines were committed", tag);
        errors++;
      end
      for (int block = 0; block < piece.limit; block++) begin
        for (int beat = 0; beat < beats; beat++) begin
          logic [HDATA_W-1:0] data;
          logic [META_W-1:0] meta;
          int lane;
          media_line(piece, block, beat, data, meta);

          // Draw the lane before the flip, because Verilator evaluates a random index on the
          // left of a compound assignment once to read and again to write
          if (block == piece.diff_block && beat == piece.diff_beat) begin
            if (piece.diff == DIFF_DATA) begin
              lane = $urandom_range(0, 63);
              data[8*lane+:8] ^= 8'h01;
            end
            if (piece.diff == DIFF_META || piece.diff == DIFF_PI_ONLY) begin
              lane = $urandom_range(0, 7);
              meta[8*lane+:8] ^= 8'h80;
            end
          end
          host_lines.push_back(data);
          host_metas.push_back(meta);
          host_lasts.push_back(block == piece.limit - 1 && beat == beats - 1);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_valid <= 1'b0;
    end else begin
      if (host_valid && host_ready) begin
        void'(host_lines.pop_front());
        void'(host_metas.pop_front());
        void'(host_lasts.pop_front());
        host_valid <= 1'b0;
      end
      if ((!host_valid || host_ready) && host_lines.size() > (host_valid && !host_ready ? 1 : 0) &&
          $urandom_range(
              0, 99
          ) >= stall_pct) begin
        host_valid <= 1'b1;
        host_data  <= host_lines[0];
        host_meta  <= host_metas[0];
        host_last  <= host_lasts[0];
      end
    end
  end

  // Buffer read port with a fixed latency
  int read_queue[$];
  int read_ready_at[$];
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    rd_ready <= ($urandom_range(0, 99) >= stall_pct);
    if (rst_n && rd_valid && rd_ready) begin
      read_queue.push_back(int'(rd_line));
      read_ready_at.push_back(int'(cycle) + READ_LATENCY);
    end
    if (rd_data_valid && rd_data_ready) begin
      void'(read_queue.pop_front());
      void'(read_ready_at.pop_front());
      rd_data_valid <= 1'b0;
    end
    if ((!rd_data_valid || rd_data_ready) && read_queue.size() > 0 && read_ready_at[0] <= int'(cycle)) begin
      rd_data_valid <= 1'b1;
      rd_data <= line_data.exists(read_queue[0]) ? line_data[read_queue[0]] : 'x;
      rd_meta <= line_meta.exists(read_queue[0]) ? line_meta[read_queue[0]] : 'x;
    end
  end

  // Outcome checks


  always @(posedge clk) begin
    evt_ready  <= ($urandom_range(0, 99) >= stall_pct);
    free_ready <= ($urandom_range(0, 99) >= stall_pct);
    if (rst_n && evt_valid && evt_ready) begin
      automatic int tag = int'(evt.tag);
      if (!pieces.exists(tag)) begin
        $error("event for tag %0d without a piece", tag);
        errors++;
      end else if (evt !== pieces[tag].want_evt) begin
        $error("tag %0d: event %p, expected %p", tag, evt, pieces[tag].want_evt);
        errors++;
      end else begin
        done_count++;
        free_tags.push_back(tag);
      end
    end
    if (rst_n && free_valid && free_ready) begin
      if (!want_frees.exists(int'(free_start)) || want_frees[int'(free_start)].size() == 0) begin
        $error("free at chunk %0d matches no piece", free_start);
        errors++;
      end else begin
        automatic dmov_free_t want = want_frees[int'(free_start)].pop_front();
        if (want.count != free_count || want.tenant != free_tenant) begin
          $error("free at chunk %0d of %0d chunks, expected %0d", free_start, free_count,
                 want.count);
          errors++;
        end
        frees_checked++;
      end
    end
  end

  task automatic run_phase(input string name, input int count, input int stalls);
    int issued = 0;
    int target = done_count + count;
    stall_pct = stalls;
    $display("phase %s: %0d pieces, %0d%% stalls", name, count, stalls);
    while (issued < count) begin
      if (free_tags.size() != 0) begin
        int tag = free_tags.pop_front();
        pieces.delete(tag);
        plan_piece(tag);
        deliver(tag);
        issued++;
      end else begin
        @(posedge clk);
      end
    end
    while (done_count < target && cycle < 4_000_000) @(posedge clk);
    $display(
        "  %0d done: %0d equal, %0d unequal, %0d media errors, %0d host errors, %0d CAW kept, %0d frees",
        done_count, equal_count, unequal_count, media_error_count, host_error_count, caw_kept,
        frees_checked);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    take_count = 0;
    commit_count = 0;
    pending_commits = 0;
    rec_write_en = 1'b0;
    landed_en = 1'b0;
    media_valid = 1'b0;
    pi_set_valid = 1'b0;
    land_take = 1'b0;
    map_write_en = 1'b0;
    rd_data_valid = 1'b0;
    for (int tag = 0; tag < 12; tag++) free_tags.push_back(tag);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    write_map();
    repeat (3) @(posedge clk);

    run_phase("flowing", 400, 5);
    run_phase("stalled", 200, 50);

    if (errors == 0 && host_lines.size() == 0 && read_queue.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #4000000;
    $error("watchdog: test did not finish");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
