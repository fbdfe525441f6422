// Compare engine

module fxn_dmov_cmp
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Compare region records, and the strobe once every host region has landed
    input  logic                                 rec_write_en,
    input  logic             [       TAG_AW-1:0] rec_write_tag,
    input  dmov_cmp_landed_t                     rec_write_data,
    input  logic                                 landed_en,
    input  logic             [       TAG_AW-1:0] landed_tag,
    input  status_t                              landed_status,
    // Protection settings by tag
    input  logic                                 pi_set_valid,
    input  tag_t                                 pi_set_tag,
    input  pi_ctl_t                              pi_set_ctl,
    // Media read outcome of each Compare piece
    input  logic                                 media_valid,
    output logic                                 media_ready,
    input  piece_evt_t                           media_evt,
    // Media beats taken by the landing, and landed lines committed to the buffer
    input  logic                                 land_take,
    input  logic                                 land_commit,
    // Host compare region, streamed in media format by the media write aligner
    output logic                                 go_valid,
    input  logic                                 go_ready,
    output tag_t                                 go_tag,
    output dmov_landed_t                         go_info,
    input  logic                                 host_valid,
    output logic                                 host_ready,
    input  logic             [      HDATA_W-1:0] host_data,
    input  logic             [       META_W-1:0] host_meta,
    input  logic                                 host_last,
    // Chunk map
    input  logic                                 map_write_en,
    input  logic             [     VCHUNK_W-1:0] map_write_addr,
    input  logic             [     PCHUNK_W-1:0] map_write_data,
    input  logic             [     VCHUNK_W-1:0] map_tail,
    input  logic             [       VCHUNK_W:0] map_filled,
    // Buffer read port for the media region
    output logic                                 rd_valid,
    input  logic                                 rd_ready,
    output logic             [      LINE_AW-1:0] rd_line,
    input  logic                                 rd_data_valid,
    output logic                                 rd_data_ready,
    input  logic             [      HDATA_W-1:0] rd_data,
    input  logic             [       META_W-1:0] rd_meta,
    // Outcome toward the tracker and the allocator
    output logic                                 evt_valid,
    input  logic                                 evt_ready,
    output piece_evt_t                           evt,
    output logic                                 free_valid,
    input  logic                                 free_ready,
    output logic             [DMOV_VCHUNK_W-1:0] free_start,
    output logic             [DMOV_NCHUNK_W-1:0] free_count,
    output tenant_t                              free_tenant
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  // A piece reads as landed while the commit count is less than half the count range past its
  // stamp, so 24 bits let a piece wait behind 8 million landed beats before its stamp aliases
  localparam int unsigned SEQ_W = 24;
  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned LINE_CNT_W = DMOV_NBLK_W + 6;
  localparam int unsigned BEAT_W = 6;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned READER_DEPTH = 4;
  localparam int unsigned LOCAL_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(LOCAL_DEPTH + 1);
  localparam int unsigned RESULT_DEPTH = 2;

  typedef struct packed {
    status_t status;
    logic [NLB_W-1:0] blk;
    logic [SEQ_W-1:0] stamp;
  } outcome_t;

  typedef struct packed {
    logic pi_on;
    logic guard32;
  } pi_bits_t;

  typedef struct packed {
    tag_t tag;
    dmov_cmp_landed_t rec;
    pi_bits_t pi;
    logic [DMOV_NBLK_W-1:0] limit;
    logic host_err;
    status_t host_status;
    logic media_err;
    status_t media_status;
    logic [NLB_W-1:0] media_blk;
  } job_t;

  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] vbase;
    logic [LINE_CNT_W-1:0] lines;
  } reader_job_t;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0]  meta;
  } line_t;

  // Note which half of each piece has arrived
  logic [NUM_TAG-1:0] host_seen;
  logic [NUM_TAG-1:0] media_seen;
  logic strobe_valid;
  logic [TAG_AW-1:0] strobe_tag;
  status_t strobe_status;
  logic strobe_ok;
  logic media_take;
  logic landed_complete;
  logic media_complete;
  logic start_push;
  tag_t start_push_tag;
  logic start_in_ready;
  logic [SEQ_W-1:0] take_seq;
  logic [SEQ_W-1:0] commit_seq;
  outcome_t outcome_in;

  // Register the landing strobe, whose tag comes from a wide read in host landing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_valid <= 1'b0;
    end else begin
      strobe_valid <= landed_en;
    end
  end

  always_ff @(posedge clk) begin
    if (landed_en) begin
      strobe_tag <= landed_tag;
      strobe_status <= landed_status;
      strobe_ok <= (landed_status == STATUS_SUCCESS);
    end
  end

  // The landing strobe has no ready, so a media outcome steps aside in its cycle. A piece whose
  // host landing failed gets no media read, so it starts on the strobe alone.
  assign media_ready = !strobe_valid;
  assign media_take = media_valid && media_ready;
  assign landed_complete = strobe_valid && (!strobe_ok || media_seen[strobe_tag]);
  assign media_complete = media_take && host_seen[TAG_AW'(media_evt.tag)];
  assign start_push = landed_complete || media_complete;
  assign start_push_tag = landed_complete ? tag_t'(strobe_tag) : media_evt.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_seen  <= '0;
      media_seen <= '0;
    end else begin
      if (strobe_valid) begin
        host_seen[strobe_tag]  <= strobe_ok && !media_seen[strobe_tag];
        media_seen[strobe_tag] <= 1'b0;
      end
      if (media_take) begin
        media_seen[TAG_AW'(media_evt.tag)] <= !host_seen[TAG_AW'(media_evt.tag)];
        host_seen[TAG_AW'(media_evt.tag)]  <= 1'b0;
      end
    end
  end

  // Count landed beats in and committed lines out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seq   <= '0;
      commit_seq <= '0;
    end else begin
      if (land_take) begin
        take_seq <= take_seq + 1'b1;
      end
      if (land_commit) begin
        commit_seq <= commit_seq + 1'b1;
      end
    end
  end

  // Keep each piece's records by tag
  logic start_valid;
  logic start_pop;
  tag_t start_tag;
  dmov_cmp_landed_t s1_rec;
  status_t s1_host_status;
  logic s1_host_err;
  pi_bits_t s1_pi;
  outcome_t s1_outcome;
  pi_bits_t pi_bits_in;
  logic [$clog2(NUM_TAG+1)-1:0] start_count;

  assign outcome_in.status = media_evt.status;
  assign outcome_in.blk = media_evt.blk;
  assign outcome_in.stamp = take_seq;
  assign pi_bits_in.pi_on = (pi_set_ctl.pi_type != '0);
  assign pi_bits_in.guard32 = pi_set_ctl.guard32;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(dmov_cmp_landed_t))
  ) u_records (
      .clk(clk),
      .write_en(rec_write_en),
      .write_addr(rec_write_tag),
      .write_data(rec_write_data),
      .read_en(start_pop),
      .read_addr(TAG_AW'(start_tag)),
      .read_data(s1_rec)
  );

  // Keep the failure flag beside the status, so the dispatch decision skips a status compare
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(status_t) + 1)
  ) u_landed (
      .clk(clk),
      .write_en(strobe_valid),
      .write_addr(strobe_tag),
      .write_data({!strobe_ok, strobe_status}),
      .read_en(start_pop),
      .read_addr(TAG_AW'(start_tag)),
      .read_data({s1_host_err, s1_host_status})
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(outcome_t))
  ) u_outcomes (
      .clk(clk),
      .write_en(media_take),
      .write_addr(TAG_AW'(media_evt.tag)),
      .write_data(outcome_in),
      .read_en(start_pop),
      .read_addr(TAG_AW'(start_tag)),
      .read_data(s1_outcome)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(pi_bits_t))
  ) u_pi_bits (
      .clk(clk),
      .write_en(pi_set_valid),
      .write_addr(TAG_AW'(pi_set_tag)),
      .write_data(pi_bits_in),
      .read_en(start_pop),
      .read_addr(TAG_AW'(start_tag)),
      .read_data(s1_pi)
  );

  // Queue pieces that have both halves, in the order they completed
  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(NUM_TAG)
  ) u_starts (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_push),
      .in_ready(start_in_ready),
      .in_data(start_push_tag),
      .out_valid(start_valid),
      .out_ready(start_pop),
      .out_data(start_tag),
      .count(start_count)
  );

  // Dispatch a piece once its media lines are in the buffer
  logic s1_valid;
  tag_t s1_tag;
  logic s1_media_err;
  logic [DMOV_NBLK_W-1:0] s1_limit;
  logic s1_move;
  logic s2_valid;
  tag_t s2_tag;
  dmov_cmp_landed_t s2_rec;
  pi_bits_t s2_pi;
  logic s2_host_err;
  status_t s2_host_status;
  logic s2_media_err;
  status_t s2_media_status;
  logic [NLB_W-1:0] s2_media_blk;
  logic [DMOV_NBLK_W-1:0] s2_limit;
  logic s2_streams;
  logic [SEQ_W-1:0] s2_stamp;
  logic [SEQ_W-1:0] s2_gap;
  logic s2_landed;
  logic s2_leave;
  logic job_in_ready;
  logic reader_in_ready;
  job_t job_in;
  reader_job_t reader_in;

  assign s1_media_err = (s1_outcome.status != STATUS_SUCCESS);

  // Compare only the blocks ahead of the lowest failing one
  always_comb begin
    if (s1_host_err) begin
      s1_limit = '0;
    end else if (s1_media_err && (s1_outcome.blk < NLB_W'(s1_rec.compare.blocks))) begin
      s1_limit = DMOV_NBLK_W'(s1_outcome.blk);
    end else begin
      s1_limit = s1_rec.compare.blocks;
    end
  end

  assign s1_move   = s1_valid && (!s2_valid || s2_leave);
  assign start_pop = start_valid && (!s1_valid || s1_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (!s1_valid || s1_move) begin
      s1_valid <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start_pop) begin
      s1_tag <= start_tag;
    end
  end

  // Register the read records, so the go handshake starts at flops and not at the late RAM clock
  always_ff @(posedge clk) begin
    if (s1_move) begin
      s2_tag <= s1_tag;
      s2_rec <= s1_rec;
      s2_pi <= s1_pi;
      s2_host_err <= s1_host_err;
      s2_host_status <= s1_host_status;
      s2_media_err <= s1_media_err;
      s2_media_status <= s1_outcome.status;
      s2_media_blk <= s1_outcome.blk;
      s2_limit <= s1_limit;
      s2_streams <= (s1_limit != '0);
      s2_stamp <= s1_outcome.stamp;
    end
  end

  // Note the landing one cycle after the commit count passes the stamp. A piece that failed host
  // landing has no media lines to wait for, and its outcome entry is stale.
  assign s2_gap = s2_stamp - commit_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_landed <= 1'b0;
    end else if (s1_move) begin
      s2_valid  <= 1'b1;
      s2_landed <= s1_host_err;
    end else if (s2_leave) begin
      s2_valid  <= 1'b0;
      s2_landed <= 1'b0;
    end else if (s2_valid) begin
      s2_landed <= s2_landed || (s2_gap == '0) || s2_gap[SEQ_W-1];
    end
  end

  assign go_valid = s2_valid && s2_landed && s2_streams && job_in_ready && reader_in_ready;
  assign s2_leave = s2_valid && s2_landed && job_in_ready && reader_in_ready &&
      (!s2_streams || go_ready);

  always_comb begin
    go_tag = s2_tag;
    go_info = s2_rec.compare;
    go_info.blocks = s2_limit;
    job_in.tag = s2_tag;
    job_in.rec = s2_rec;
    job_in.pi = s2_pi;
    job_in.limit = s2_limit;
    job_in.host_err = s2_host_err;
    job_in.host_status = s2_host_status;
    job_in.media_err = s2_media_err;
    job_in.media_status = s2_media_status;
    job_in.media_blk = s2_media_blk;
    reader_in.vbase = s2_rec.media_vbase;
    reader_in.lines = s2_rec.compare.lba_4k ? LINE_CNT_W'({s2_limit, 6'b0}) :
        LINE_CNT_W'({s2_limit, 3'b0});
  end

  logic job_valid;
  logic job_pop;
  job_t job;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  fxn_lib_fifo #(
      .T(job_t),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s2_leave),
      .in_ready(job_in_ready),
      .in_data(job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job),
      .count(job_count)
  );

  // Read the media region line by line
  logic reader_valid;
  logic reader_pop;
  reader_job_t reader;
  logic [$clog2(READER_DEPTH+1)-1:0] reader_count;
  logic [LINE_CNT_W-1:0] read_line;
  logic [CREDIT_W-1:0] credits_used;
  logic read_issue;
  logic xlate_ready;
  logic local_pop;

  fxn_lib_fifo #(
      .T(reader_job_t),
      .DEPTH(READER_DEPTH)
  ) u_readers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s2_leave && s2_streams),
      .in_ready(reader_in_ready),
      .in_data(reader_in),
      .out_valid(reader_valid),
      .out_ready(reader_pop),
      .out_data(reader),
      .count(reader_count)
  );

  // Issue a read only with room for its line, so the shared port never waits on this engine
  assign read_issue = reader_valid && xlate_ready && (credits_used != CREDIT_W'(LOCAL_DEPTH));
  assign reader_pop = read_issue && (read_line == reader.lines - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line <= '0;
      credits_used <= '0;
    end else begin
      if (read_issue) begin
        read_line <= reader_pop ? '0 : read_line + 1'b1;
      end
      credits_used <= credits_used + CREDIT_W'(read_issue) - CREDIT_W'(local_pop);
    end
  end

  logic unused_read_payload;

  fxn_dmov_xlate #(
      .T(logic),
      .PCHUNK_W(PCHUNK_W)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .in_valid(read_issue),
      .in_ready(xlate_ready),
      .in_vline({reader.vbase[VCHUNK_W-1:0], 3'b0} + VLINE_W'(read_line)),
      .in_data(1'b0),
      .out_valid(rd_valid),
      .out_ready(rd_ready),
      .out_line(rd_line),
      .out_data(unused_read_payload)
  );

  line_t local_in;
  line_t local_line;
  logic local_valid;
  logic local_in_ready;
  logic [$clog2(LOCAL_DEPTH+1)-1:0] local_count;

  assign local_in.data = rd_data;
  assign local_in.meta = rd_meta;
  assign rd_data_ready = local_in_ready;

  fxn_lib_fifo #(
      .T(line_t),
      .DEPTH(LOCAL_DEPTH)
  ) u_lines (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_data_valid),
      .in_ready(local_in_ready),
      .in_data(local_in),
      .out_valid(local_valid),
      .out_ready(local_pop),
      .out_data(local_line),
      .count(local_count)
  );

  // Pair host and media lines
  logic advance;
  logic fire;
  logic fire_skip;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] last_beat;
  logic [DMOV_NBLK_W-1:0] block;
  logic pi_lane;

  logic c1_valid;
  logic c1_last;
  logic c1_skip;
  logic c1_mask;
  logic [DMOV_NBLK_W-1:0] c1_block;
  line_t c1_host;
  line_t c1_media;
  job_t c1_job;

  logic c2_valid;
  logic c2_last;
  logic c2_diff;
  logic [DMOV_NBLK_W-1:0] c2_block;
  job_t c2_job;

  logic result_room;
  logic evt_in_ready;
  logic free_in_ready;

  assign result_room = evt_in_ready && free_in_ready;
  assign advance = !(c2_valid && c2_last && !result_room);
  assign fire_skip = advance && job_valid && (job.limit == '0);
  assign fire = advance && job_valid && (job.limit != '0) && host_valid && local_valid;
  assign host_ready = fire;
  assign local_pop = fire;
  assign job_pop = fire_skip || (fire && host_last);

  // Leave the PI lanes out of the metadata compare
  assign last_beat = job.rec.compare.lba_4k ? BEAT_W'(63) : BEAT_W'(7);
  assign pi_lane = job.pi.pi_on &&
      ((beat == last_beat) || (job.pi.guard32 && (beat == last_beat - 1'b1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat  <= '0;
      block <= '0;
    end else if (fire) begin
      if (host_last) begin
        beat  <= '0;
        block <= '0;
      end else if (beat == last_beat) begin
        beat  <= '0;
        block <= block + 1'b1;
      end else begin
        beat <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else if (advance) begin
      c1_valid <= fire || fire_skip;
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      c1_last <= fire_skip || host_last;
      c1_skip <= fire_skip;
      c1_mask <= pi_lane;
      c1_block <= block;
      c1_host.data <= host_data;
      c1_host.meta <= host_meta;
      c1_media <= local_line;
      c1_job <= job;
      c2_last <= c1_last;
      c2_diff <= !c1_skip && ((c1_host.data != c1_media.data) ||
                              (!c1_mask && (c1_host.meta != c1_media.meta)));
      c2_block <= c1_block;
      c2_job <= c1_job;
    end
  end

  // Keep the first differing block of the piece
  logic found;
  logic [DMOV_NBLK_W-1:0] found_block;
  logic found_now;
  logic [DMOV_NBLK_W-1:0] found_block_now;
  logic result_push;
  logic success;
  piece_evt_t evt_in;
  dmov_free_t free_in;
  dmov_free_t free_out;

  assign found_now = found || c2_diff;
  assign found_block_now = found ? found_block : c2_block;
  assign result_push = advance && c2_valid && c2_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found <= 1'b0;
    end else if (advance && c2_valid) begin
      found <= !c2_last && found_now;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && c2_valid && !found) begin
      found_block <= c2_block;
    end
  end

  // Report the host landing error, then a miscompare, then the media error
  always_comb begin
    evt_in.tag = c2_job.tag;
    evt_in.kind = PEV_CMP_DONE;
    success = 1'b0;
    if (c2_job.host_err) begin
      evt_in.status = c2_job.host_status;
      evt_in.blk = '0;
    end else if (found_now) begin
      evt_in.status = make_status(SCT_MEDIA, SC_COMPARE_FAILURE, 1'b0);
      evt_in.blk = NLB_W'(found_block_now);
    end else if (c2_job.media_err) begin
      evt_in.status = c2_job.media_status;
      evt_in.blk = c2_job.media_blk;
    end else begin
      evt_in.status = STATUS_SUCCESS;
      evt_in.blk = '0;
      success = 1'b1;
    end
  end

  // Hand the write region of a matching Compare-and-Write on to the media write stream
  assign free_in = dmov_cmp_free(c2_job.rec, success);

  logic [$clog2(RESULT_DEPTH+1)-1:0] evt_count;
  logic [$clog2(RESULT_DEPTH+1)-1:0] free_fifo_count;

  fxn_lib_fifo #(
      .T(piece_evt_t),
      .DEPTH(RESULT_DEPTH)
  ) u_evt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_push),
      .in_ready(evt_in_ready),
      .in_data(evt_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(evt_count)
  );

  fxn_lib_fifo #(
      .T(dmov_free_t),
      .DEPTH(RESULT_DEPTH)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_push),
      .in_ready(free_in_ready),
      .in_data(free_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data(free_out),
      .count(free_fifo_count)
  );

  assign free_start  = free_out.start;
  assign free_count  = free_out.count;
  assign free_tenant = free_out.tenant;

  logic unused_status;
  assign unused_status = ^{start_count, job_count, reader_count, local_count, evt_count, free_fifo_count,
                          pi_set_ctl, media_evt.kind, c2_job.pi, c2_job.limit};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start_push |-> start_in_ready)
  else $error("fxn_dmov_cmp: start queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> local_in_ready)
  else $error("fxn_dmov_cmp: media line without a credit");
  assert property (@(posedge clk) disable iff (!rst_n) strobe_valid |-> !host_seen[strobe_tag])
  else $error("fxn_dmov_cmp: second landing strobe for one tag");
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe_valid && !strobe_ok |-> !media_seen[strobe_tag])
  else $error("fxn_dmov_cmp: media outcome for a piece whose host landing failed");
  assert property (@(posedge clk) disable iff (!rst_n)
      media_take |-> !media_seen[TAG_AW'(media_evt.tag)])
  else $error("fxn_dmov_cmp: second media outcome for one tag");
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && !host_last |-> !((beat == last_beat) && (block == job.limit - 1'b1)))
  else $error("fxn_dmov_cmp: host stream longer than the compared blocks");
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && host_last |-> (beat == last_beat) && (block == job.limit - 1'b1))
  else $error("fxn_dmov_cmp: host stream ended inside the compared blocks");
  assert property (@(posedge clk) disable iff (!rst_n) go_valid && !go_ready |=> go_valid && $stable(
      {go_tag, go_info}
  ))
  else $error("fxn_dmov_cmp: compare go changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) s2_landed |-> s2_valid)
  else $error("fxn_dmov_cmp: go stage landed without a piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_landed |-> s2_host_err || (s2_gap == '0) || s2_gap[SEQ_W-1])
  else $error("fxn_dmov_cmp: piece dispatched ahead of its media lines");
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !s2_leave |=> s2_valid && $stable(
      {s2_tag, s2_limit, s2_streams, s2_stamp, s2_host_err}
  ))
  else $error("fxn_dmov_cmp: go stage changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) s2_landed && !s2_leave |=> s2_landed)
  else $error("fxn_dmov_cmp: go stage lost its landing");
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2_streams == (s2_limit != '0))
  else $error("fxn_dmov_cmp: go stage streams flag differs from its limit");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_limit <= (s2_host_err ? '0 : s2_rec.compare.blocks))
  else $error("fxn_dmov_cmp: go stage limit past the compared blocks");
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else $error("fxn_dmov_cmp: event changed under backpressure");
`endif

endmodule
