// Data mover

module fxn_dmov
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t,
    parameter type PEVT_T = piece_evt_t,
    parameter type SEG_REQ_T = seg_req_t,
    parameter type SEG_T = seg_t,
    parameter type HRD_REQ_T = hrd_req_t,
    parameter type HRD_BEAT_T = hrd_beat_t,
    parameter type HWR_REQ_T = hwr_req_t,
    parameter type HWR_BEAT_T = hwr_beat_t,
    parameter type MBEAT_T = med_beat_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ns_cfg_t                   ns_cfg            [    CFG.num_ns],
    input  tenant_cfg_t               tenant_cfg        [CFG.num_tenant],
    // Context broadcast
    input  logic                      ctx_valid,
    input  CTX_T                      ctx,
    // Pieces from the tracker
    input  logic                      piece_valid,
    output logic                      piece_ready,
    input  PIECE_T                    piece,
    // Credit grants reported to the tracker
    output logic                      credit_valid,
    output piece_credit_t             credit,
    input  logic                      credit_room,
    output logic [CFG.num_tenant-1:0] tenant_hold,
    output logic                      evt_valid,
    input  logic                      evt_ready,
    output PEVT_T                     evt,
    // Host segments
    output logic                      seg_req_valid,
    input  logic                      seg_req_ready,
    output SEG_REQ_T                  seg_req,
    input  logic                      seg_valid,
    output logic                      seg_ready,
    input  SEG_T                      seg,
    // Host reads and writes
    output logic                      hrd_valid,
    input  logic                      hrd_ready,
    output HRD_REQ_T                  hrd,
    input  logic                      hrd_beat_valid,
    output logic                      hrd_beat_ready,
    input  HRD_BEAT_T                 hrd_beat,
    output logic                      hwr_valid,
    input  logic                      hwr_ready,
    output HWR_REQ_T                  hwr,
    output logic                      hwr_beat_valid,
    input  logic                      hwr_beat_ready,
    output HWR_BEAT_T                 hwr_beat,
    // Media read blocks
    input  logic                      mbeat_valid,
    output logic                      mbeat_ready,
    input  MBEAT_T                    mbeat,
    // Media write stream, in the order of write go
    input  logic                      wr_go_valid,
    output logic                      wr_go_ready,
    input  tag_t                      wr_go_tag,
    output logic                      med_wr_tvalid,
    input  logic                      med_wr_tready,
    output logic        [HDATA_W-1:0] med_wr_tdata,
    output logic        [ META_W-1:0] med_wr_tmeta,
    output tag_t                      med_wr_tid,
    output logic                      med_wr_tlast,
    output logic                      med_wr_tuser_abort,
    // Protection settings of each read piece, toward the media port
    output logic                      pi_set_valid,
    output tag_t                      pi_set_tag,
    output pi_ctl_t                   pi_set_ctl,
    input  logic                      verify_slot_request,
    // Media outcome of Compare reads
    input  logic                      cmp_media_valid,
    output logic                      cmp_media_ready,
    input  PEVT_T                     cmp_media_evt,
    // Host lists toward the engine that owns them
    output logic                      list_landed_valid,
    input  logic                      list_landed_ready,
    output list_landed_t              list_landed,
    input  logic                      list_req_valid,
    output logic                      list_req_ready,
    input  list_req_t                 list_req,
    output logic                      list_data_valid,
    input  logic                      list_data_ready,
    output logic        [HDATA_W-1:0] list_data,
    // Copy destination pieces and their staging regions
    output logic                      copy_piece_valid,
    output copy_piece_t               copy_piece,
    input  logic                      copy_piece_room,
    input  logic                      copy_stage_valid,
    output logic                      copy_stage_ready,
    input  copy_stage_t               copy_stage
);

  import fxn_dmov_pkg::*;

  localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3;
  localparam int unsigned VCHUNK_W = PCHUNK_W + 1;
  localparam int unsigned LINE_AW = PCHUNK_W + 3;
  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned SIDE_W = 8;
  // Queue as many pieces as there are media tags, because one-block reads need hundreds in flight
  localparam int unsigned PIECE_DEPTH = 512;
  localparam int unsigned ROUTE_DEPTH = 64;
  localparam int unsigned SEG_DEPTH = 64;
  localparam int unsigned PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);

  typedef struct packed {
    logic err;
    status_t status;
  } summary_t;

  // Credit and chunk allocation
  localparam int unsigned NUM_FREE_SRC = 6;
  localparam int unsigned SINK_SLACK = 7;

  logic grant_valid;
  dmov_piece_t granted;
  logic grant_host_in;
  logic grant_media_in;
  logic grant_host_out;
  logic [VCHUNK_W-1:0] grant_media_vbase;
  logic ctx_strip;
  logic pi_ctl_valid;
  logic queue_valid;
  logic queue_host_in;
  logic queue_host_out;
  dmov_piece_t queue_held;
  dmov_piece_t queue_piece;
  logic alloc_job_valid;
  dmov_job_t alloc_job;
  logic sink_room;
  logic [NUM_FREE_SRC-1:0] free_valid;
  logic [NUM_FREE_SRC-1:0] free_ready;
  logic [NUM_FREE_SRC-1:0][VCHUNK_W-1:0] free_start;
  logic [NUM_FREE_SRC-1:0][DMOV_NCHUNK_W-1:0] free_count;
  logic [NUM_FREE_SRC-1:0][TENANT_W-1:0] free_tenant;
  logic [DMOV_VCHUNK_W-1:0] mout_free_start;
  logic [DMOV_VCHUNK_W-1:0] hout_free_start;
  logic alloc_piece_valid;
  logic alloc_piece_ready;
  logic credit_piece_valid;
  logic credit_piece_ready;
  logic zero_piece;
  logic zero_piece_ready;
  logic zero_record_valid;
  logic zero_record_ready;
  logic [TAG_AW-1:0] zero_record_tag;
  dmov_landed_t zero_record;
  logic [TAG_AW-1:0] landed_write_tag;
  logic landed_write_strip;
  logic mout_sent_valid;
  logic mout_sent_ready;
  piece_evt_t mout_sent;
  logic mout_evt_valid;
  logic mout_evt_ready;
  piece_evt_t mout_evt;
  logic map_write_en;
  logic [VCHUNK_W-1:0] map_write_addr;
  logic [PCHUNK_W-1:0] map_write_data;
  logic [VCHUNK_W-1:0] map_tail;
  logic [VCHUNK_W:0] map_filled;
  logic detach_valid;
  logic detach_ready;
  logic [VCHUNK_W-1:0] detach_start;
  logic [DMOV_NCHUNK_W-1:0] detach_count;
  tenant_t detach_tenant;
  logic detach_chunk_valid;
  logic [PCHUNK_W-1:0] detach_chunk;
  logic loose_free_valid;
  logic loose_free_ready;
  logic [PCHUNK_W-1:0] loose_free_chunk;
  tenant_t loose_free_tenant;
  logic stage_land;
  logic stage_record;
  logic stage_free;
  logic min_write_en;
  logic [TAG_AW-1:0] min_write_tag;
  logic [VCHUNK_W-1:0] min_write_vbase;
  logic min_write_lba_4k;
  dmov_landed_t stage_landed;
  logic landed_write_en;
  localparam int unsigned LAND_SEQ_W = 16;
  logic [LAND_SEQ_W-1:0] land_take_seq;
  logic [LAND_SEQ_W-1:0] land_commit_seq;
  logic [LAND_SEQ_W-1:0] record_stamp;
  logic [LAND_SEQ_W-1:0] record_gap;
  logic record_stamped;
  logic record_landed;
  logic [1:0] commit_valid;

  fxn_dmov_alloc #(
      .CFG(CFG),
      .NUM_FREE_SRC(NUM_FREE_SRC)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .ctx_data_aligned((ctx.psdt == PSDT_PRP) && (ctx.prp1[5:0] == '0)),
      .ctx_meta_offset(ctx.mptr[5:0]),
      .ctx_strip(ctx_strip),
      .ctx_meta_sgl(ctx.psdt == PSDT_SGL_META),
      .piece_valid(credit_piece_valid),
      .piece_ready(credit_piece_ready),
      .piece(piece),
      .sink_room(sink_room),
      .copy_room(copy_piece_room),
      .credit_room(credit_room),
      .tenant_hold(tenant_hold),
      .grant_valid(grant_valid),
      .grant(granted),
      .grant_host_in(grant_host_in),
      .grant_media_in(grant_media_in),
      .grant_host_out(grant_host_out),
      .grant_media_vbase(grant_media_vbase),
      .job_valid(alloc_job_valid),
      .job(alloc_job),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant),
      .detach_valid(detach_valid),
      .detach_ready(detach_ready),
      .detach_start(detach_start),
      .detach_count(detach_count),
      .detach_tenant(detach_tenant),
      .detach_chunk_valid(detach_chunk_valid),
      .detach_chunk(detach_chunk),
      .loose_free_valid(loose_free_valid),
      .loose_free_ready(loose_free_ready),
      .loose_free_chunk(loose_free_chunk),
      .loose_free_tenant(loose_free_tenant),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled)
  );

  // Report each grant to the tracker
  assign credit_valid = grant_valid;
  assign credit.tag = granted.tag;
  assign credit.tenant = granted.tenant;
  assign credit.op = granted.op;

  // Tell the Copy engine where each destination piece stages its blocks
  assign copy_piece_valid = grant_valid && (granted.op == POP_COPY_WRITE);
  assign copy_piece.tag = granted.tag;
  assign copy_piece.slot = granted.slot;
  assign copy_piece.tenant = granted.tenant;
  assign copy_piece.vbase = COPY_VCHUNK_W'(granted.vbase);
  assign copy_piece.chunks = CHUNK_W'(granted.chunks);
  assign copy_piece.blocks = COPY_NBLK_W'(granted.blocks);
  assign copy_piece.lba_4k = granted.lba_4k;

  // Serve the engine's staging requests in cycles the data mover leaves free
  assign stage_land = copy_stage_valid && (copy_stage.kind == STAGE_LAND);
  assign stage_record = copy_stage_valid && (copy_stage.kind == STAGE_RECORD);
  assign stage_free = copy_stage_valid && (copy_stage.kind == STAGE_FREE);
  assign copy_stage_ready = (stage_land && !(grant_valid && grant_media_in)) ||
      (stage_record && record_landed && !landed_write_en) || (stage_free && free_ready[5]);

  // Record a staged piece only once every media beat taken before its request is in the buffer,
  // so its write never streams a line that is still on its way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_take_seq <= '0;
      land_commit_seq <= '0;
      record_stamped <= 1'b0;
    end else begin
      if (mbeat_valid && mbeat_ready) begin
        land_take_seq <= land_take_seq + 1'b1;
      end
      if (commit_valid[1]) begin
        land_commit_seq <= land_commit_seq + 1'b1;
      end
      if (stage_record && copy_stage_ready) begin
        record_stamped <= 1'b0;
      end else if (stage_record) begin
        record_stamped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_record && !record_stamped) begin
      record_stamp <= land_take_seq;
    end
  end

  assign record_gap = record_stamp - land_commit_seq;
  assign record_landed = record_stamped && ((record_gap == '0) || record_gap[LAND_SEQ_W-1]);

  assign min_write_en = (grant_valid && grant_media_in) || stage_land;
  assign min_write_tag = (grant_valid && grant_media_in) ? granted.tag[TAG_AW-1:0] :
      copy_stage.tag[TAG_AW-1:0];
  assign min_write_vbase = (grant_valid && grant_media_in) ? grant_media_vbase :
      VCHUNK_W'(copy_stage.vbase);
  assign min_write_lba_4k = (grant_valid && grant_media_in) ? granted.lba_4k : copy_stage.lba_4k;

  always_comb begin
    stage_landed = '0;
    stage_landed.vbase = DMOV_VCHUNK_W'(copy_stage.vbase);
    stage_landed.chunks = DMOV_NCHUNK_W'(copy_stage.chunks);
    stage_landed.data_chunks = DMOV_NCHUNK_W'(copy_stage.chunks);
    stage_landed.blocks = DMOV_NBLK_W'(copy_stage.blocks);
    stage_landed.lba_4k = copy_stage.lba_4k;
    stage_landed.tenant = copy_stage.tenant;
    stage_landed.raw = 1'b1;
  end

  assign free_valid[5] = stage_free;
  assign free_start[5] = VCHUNK_W'(copy_stage.vbase);
  assign free_count[5] = DMOV_NCHUNK_W'(copy_stage.chunks);
  assign free_tenant[5] = copy_stage.tenant;

  // Take pieces of zero blocks apart, because they need no credit and no host data
  assign zero_piece = (piece.op == POP_ZEROES_PI);
  assign credit_piece_valid = alloc_piece_valid && !zero_piece;
  assign alloc_piece_ready = zero_piece ? zero_piece_ready : credit_piece_ready;

  fxn_dmov_zero #(
      .CFG(CFG),
      .PIECE_T(PIECE_T)
  ) u_zero (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .piece_valid(alloc_piece_valid && zero_piece),
      .piece_ready(zero_piece_ready),
      .piece(piece),
      .record_valid(zero_record_valid),
      .record_ready(zero_record_ready),
      .record_tag(zero_record_tag),
      .record(zero_record),
      .sent_valid(mout_sent_valid),
      .sent_ready(mout_sent_ready),
      .sent(mout_sent),
      .evt_valid(mout_evt_valid),
      .evt_ready(mout_evt_ready),
      .evt(mout_evt)
  );

  // Protection settings by slot and tag
  fxn_dmov_pictl #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T)
  ) u_pictl (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(ctx_strip),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .alloc_piece_valid(alloc_piece_valid),
      .alloc_piece_ready(alloc_piece_ready),
      .slot_request(verify_slot_request),
      .ctl_valid(pi_ctl_valid),
      .read_ctl_valid(pi_set_valid),
      .ctl_tag(pi_set_tag),
      .ctl(pi_set_ctl)
  );

  // Queue granted pieces a cycle after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= 1'b0;
      queue_host_in <= 1'b0;
      queue_host_out <= 1'b0;
    end else begin
      queue_valid <= grant_valid && (grant_host_in || grant_host_out);
      queue_host_in <= grant_valid && grant_host_in;
      queue_host_out <= grant_valid && grant_host_out;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      queue_held <= granted;
    end
  end

  assign queue_piece = queue_held;

  // Queue granted pieces per direction
  logic write_piece_valid;
  logic write_piece_take;
  dmov_piece_t write_piece;
  logic read_piece_valid;
  logic read_piece_take;
  dmov_piece_t read_piece;
  logic [PIECE_COUNT_W-1:0] write_piece_count;
  logic [PIECE_COUNT_W-1:0] read_piece_count;
  logic [PIECE_COUNT_W-1:0] job_count;
  logic write_piece_in_ready;
  logic read_piece_in_ready;
  logic job_in_ready;

  // Keep room for every piece still in the allocator's sizing stages
  assign sink_room = (write_piece_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK)) &&
      (read_piece_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK)) &&
      (job_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK));

  fxn_lib_fifo #(
      .T(dmov_piece_t),
      .DEPTH(PIECE_DEPTH)
  ) u_write_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_valid && queue_host_in),
      .in_ready(write_piece_in_ready),
      .in_data(queue_piece),
      .out_valid(write_piece_valid),
      .out_ready(write_piece_take),
      .out_data(write_piece),
      .count(write_piece_count)
  );

  fxn_lib_fifo #(
      .T(dmov_piece_t),
      .DEPTH(PIECE_DEPTH)
  ) u_read_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_valid && queue_host_out),
      .in_ready(read_piece_in_ready),
      .in_data(queue_piece),
      .out_valid(read_piece_valid),
      .out_ready(read_piece_take),
      .out_data(read_piece),
      .count(read_piece_count)
  );

  // Ask the walker for each piece's host segments
  logic job_valid;
  logic job_take;
  dmov_job_t job;
  logic route_in_ready;
  logic route_push;
  dmov_route_t route_in;
  logic route_valid;
  logic route_pop;
  dmov_route_t route;
  logic [$clog2(ROUTE_DEPTH+1)-1:0] route_count;


  // Hold as many jobs as pieces, so credit and media reads run ahead of a slow list read
  fxn_lib_fifo #(
      .T(dmov_job_t),
      .DEPTH(PIECE_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_job_valid),
      .in_ready(job_in_ready),
      .in_data(alloc_job),
      .out_valid(job_valid),
      .out_ready(job_take),
      .out_data(job),
      .count(job_count)
  );

  fxn_dmov_wreq #(
      .CFG(CFG)
  ) u_wreq (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .ctx_strip(ctx_strip),
      .job_valid(job_valid),
      .job_ready(job_take),
      .job(job),
      .landed_tag(landed_write_tag),
      .landed_strip(landed_write_strip),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .route_push(route_push),
      .route_room(route_in_ready),
      .route(route_in)
  );

  fxn_lib_fifo #(
      .T(dmov_route_t),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(route_push),
      .in_ready(route_in_ready),
      .in_data(route_in),
      .out_valid(route_valid),
      .out_ready(route_pop),
      .out_data(route),
      .count(route_count)
  );

  // Route answers to the side that asked
  logic write_seg_ready;
  logic read_data_seg_ready;
  logic read_meta_seg_ready;
  logic summary_in_ready;
  logic seg_take;
  logic summary_push;
  logic summary_err;
  status_t summary_status;
  summary_t summary_in;
  logic write_seg_valid;
  logic write_seg_take;
  dmov_seg_t write_seg;
  logic [1:0] read_seg_valid;
  logic [1:0] read_seg_take;
  seg_t read_data_seg;
  seg_t read_meta_seg;
  logic summary_valid;
  logic summary_take;
  summary_t summary;

  assign summary_push = seg_take && !route.is_write && route.final_seg && seg.last;

  always_comb begin
    if (route.is_write) begin
      seg_ready = write_seg_ready;
    end else begin
      seg_ready = route_valid && (route.is_meta ? read_meta_seg_ready : read_data_seg_ready) &&
          (!(route.final_seg && seg.last) || summary_in_ready);
    end
  end

  assign seg_take = seg_valid && seg_ready;
  assign route_pop = seg_take && seg.last;
  assign summary_in.err = summary_err || seg.err;
  assign summary_in.status = summary_err ? summary_status : seg.status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_err <= 1'b0;
      summary_status <= STATUS_SUCCESS;
    end else if (seg_take && !route.is_write) begin
      if (summary_push) begin
        summary_err <= 1'b0;
        summary_status <= STATUS_SUCCESS;
      end else if (seg.err && !summary_err) begin
        summary_err <= 1'b1;
        summary_status <= seg.status;
      end
    end
  end

  logic [PIECE_COUNT_W-1:0] summary_count;

  fxn_dmov_hseg #(
      .DEPTH(SEG_DEPTH)
  ) u_write_segs (
      .clk(clk),
      .rst_n(rst_n),
      .seg_valid(seg_valid && route_valid && route.is_write),
      .seg_ready(write_seg_ready),
      .seg(seg),
      .route(route),
      .out_valid(write_seg_valid),
      .out_ready(write_seg_take),
      .out(write_seg)
  );

  fxn_lib_fifo #(
      .T(summary_t),
      .DEPTH(PIECE_DEPTH)
  ) u_summaries (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(summary_push),
      .in_ready(summary_in_ready),
      .in_data(summary_in),
      .out_valid(summary_valid),
      .out_ready(summary_take),
      .out_data(summary),
      .count(summary_count)
  );

  // Line buffer
  logic [1:0] buf_wr_valid;
  logic [1:0] buf_wr_ready;
  logic [1:0][LINE_AW-1:0] buf_wr_line;
  logic [1:0][HDATA_W-1:0] buf_wr_data;
  logic [1:0][META_W-1:0] buf_wr_meta;
  logic [1:0][SIDE_W-1:0] buf_wr_side;
  logic [1:0][LINE_AW-1:0] commit_line;
  logic [1:0][SIDE_W-1:0] commit_side;
  logic [1:0] buf_rd_valid;
  logic [1:0] buf_rd_ready;
  logic [1:0][LINE_AW-1:0] buf_rd_line;
  logic [1:0] buf_rd_data_valid;
  logic [1:0] buf_rd_data_ready;
  logic [1:0][HDATA_W-1:0] buf_rd_data;
  logic [1:0][META_W-1:0] buf_rd_meta;

  fxn_dmov_buf #(
      .LINES (CFG.buf_lines),
      .SIDE_W(SIDE_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(buf_wr_valid),
      .wr_ready(buf_wr_ready),
      .wr_line(buf_wr_line),
      .wr_data(buf_wr_data),
      .wr_meta(buf_wr_meta),
      .wr_side(buf_wr_side),
      .commit_valid(commit_valid),
      .commit_line(commit_line),
      .commit_side(commit_side),
      .rd_valid(buf_rd_valid),
      .rd_ready(buf_rd_ready),
      .rd_line(buf_rd_line),
      .rd_data_valid(buf_rd_data_valid),
      .rd_data_ready(buf_rd_data_ready),
      .rd_data(buf_rd_data),
      .rd_meta(buf_rd_meta)
  );

  // Host-in: write piece data from the host
  logic side_write_en;
  logic [TAG_AW-1:0] side_write_tag;
  logic [META_W-1:0] side_write_data;
  dmov_landed_t landed_write_data;
  logic hin_evt_valid;
  logic hin_evt_ready;
  piece_evt_t hin_evt;
  logic cmp_write_en;
  logic [TAG_AW-1:0] cmp_write_tag;
  dmov_cmp_landed_t cmp_write_data;
  logic cmp_landed_en;
  logic [TAG_AW-1:0] cmp_landed_tag;
  status_t cmp_landed_status;
  logic list_record_en;
  logic [TAG_AW-1:0] list_record_tag;
  dmov_list_rec_t list_record;
  logic list_landed_room;
  logic list_landed_en;
  logic [TAG_AW-1:0] list_landed_tag;
  status_t list_landed_status;

  fxn_dmov_hin #(
      .CFG(CFG),
      .SIDE_W(SIDE_W)
  ) u_hin (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .piece_valid(write_piece_valid),
      .piece_ready(write_piece_take),
      .piece(write_piece),
      .seg_valid(write_seg_valid),
      .seg_ready(write_seg_take),
      .seg(write_seg),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .wr_valid(buf_wr_valid[0]),
      .wr_ready(buf_wr_ready[0]),
      .wr_line(buf_wr_line[0]),
      .wr_data(buf_wr_data[0]),
      .wr_meta(buf_wr_meta[0]),
      .wr_side(buf_wr_side[0]),
      .commit_valid(commit_valid[0]),
      .commit_side(commit_side[0]),
      .landed_write_en(landed_write_en),
      .landed_write_tag(landed_write_tag),
      .landed_write_data(landed_write_data),
      .cmp_write_en(cmp_write_en),
      .cmp_write_tag(cmp_write_tag),
      .cmp_write_data(cmp_write_data),
      .cmp_landed_en(cmp_landed_en),
      .cmp_landed_tag(cmp_landed_tag),
      .cmp_landed_status(cmp_landed_status),
      .list_record_en(list_record_en),
      .list_record_tag(list_record_tag),
      .list_record(list_record),
      .list_landed_room(list_landed_room),
      .list_landed_en(list_landed_en),
      .list_landed_tag(list_landed_tag),
      .list_landed_status(list_landed_status),
      .evt_valid(hin_evt_valid),
      .evt_ready(hin_evt_ready),
      .evt(hin_evt),
      .side_write_en(side_write_en),
      .side_write_tag(side_write_tag),
      .side_write_data(side_write_data),
      .free_valid(free_valid[0]),
      .free_ready(free_ready[0]),
      .free_start(free_start[0]),
      .free_count(free_count[0]),
      .free_tenant(free_tenant[0])
  );

  // Media-out: landed write pieces to the media
  logic cmp_go_valid;
  logic cmp_go_ready;
  tag_t cmp_go_tag;
  dmov_landed_t cmp_go_info;
  logic cmp_host_valid;
  logic cmp_host_ready;
  logic [HDATA_W-1:0] cmp_host_data;
  logic [META_W-1:0] cmp_host_meta;
  logic cmp_host_last;

  fxn_dmov_mout #(
      .CFG(CFG)
  ) u_mout (
      .clk(clk),
      .rst_n(rst_n),
      .landed_write_en(landed_write_en),
      .landed_write_tag(landed_write_tag),
      .landed_write_data(landed_write_data),
      .landed_write_strip(landed_write_strip),
      .stage_write_en(stage_record && !landed_write_en),
      .stage_write_tag(copy_stage.tag[TAG_AW-1:0]),
      .stage_write_data(stage_landed),
      .side_write_en(side_write_en),
      .side_write_tag(side_write_tag),
      .side_write_data(side_write_data),
      .zero_write_valid(zero_record_valid),
      .zero_write_ready(zero_record_ready),
      .zero_write_tag(zero_record_tag),
      .zero_write_data(zero_record),
      .pi_set_valid(pi_ctl_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .wr_go_valid(wr_go_valid),
      .wr_go_ready(wr_go_ready),
      .wr_go_tag(wr_go_tag),
      .cmp_go_valid(cmp_go_valid),
      .cmp_go_ready(cmp_go_ready),
      .cmp_go_tag(cmp_go_tag),
      .cmp_go_info(cmp_go_info),
      .cmp_host_valid(cmp_host_valid),
      .cmp_host_ready(cmp_host_ready),
      .cmp_host_data(cmp_host_data),
      .cmp_host_meta(cmp_host_meta),
      .cmp_host_last(cmp_host_last),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .rd_valid(buf_rd_valid[0]),
      .rd_ready(buf_rd_ready[0]),
      .rd_line(buf_rd_line[0]),
      .rd_data_valid(buf_rd_data_valid[0]),
      .rd_data_ready(buf_rd_data_ready[0]),
      .rd_data(buf_rd_data[0]),
      .rd_meta(buf_rd_meta[0]),
      .med_wr_tvalid(med_wr_tvalid),
      .med_wr_tready(med_wr_tready),
      .med_wr_tdata(med_wr_tdata),
      .med_wr_tmeta(med_wr_tmeta),
      .med_wr_tid(med_wr_tid),
      .med_wr_tlast(med_wr_tlast),
      .med_wr_tuser_abort(med_wr_tuser_abort),
      .evt_valid(mout_sent_valid),
      .evt_ready(mout_sent_ready),
      .evt(mout_sent),
      .free_valid(free_valid[1]),
      .free_ready(free_ready[1]),
      .free_start(mout_free_start),
      .free_count(free_count[1]),
      .free_tenant(free_tenant[1])
  );

  assign free_start[1] = VCHUNK_W'(mout_free_start);

  // Media-in: read blocks land in media format
  fxn_dmov_min #(
      .CFG(CFG),
      .SIDE_W(SIDE_W)
  ) u_min (
      .clk(clk),
      .rst_n(rst_n),
      .table_write_en(min_write_en),
      .table_write_tag(min_write_tag),
      .table_write_vbase(min_write_vbase),
      .table_write_lba_4k(min_write_lba_4k),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .wr_valid(buf_wr_valid[1]),
      .wr_ready(buf_wr_ready[1]),
      .wr_line(buf_wr_line[1]),
      .wr_data(buf_wr_data[1]),
      .wr_meta(buf_wr_meta[1]),
      .wr_side(buf_wr_side[1])
  );

  // Host-out: read pieces to host memory
  logic [2:0] share_rd_valid;
  logic [2:0] share_rd_ready;
  logic [2:0][LINE_AW-1:0] share_rd_line;
  logic [2:0] share_rd_data_valid;
  logic [2:0] share_rd_data_ready;
  logic hout_free_valid;
  logic hout_free_ready;
  logic [DMOV_NCHUNK_W-1:0] hout_free_count;
  tenant_t hout_free_tenant;
  logic data_chunk_valid;
  logic data_chunk_ready;
  dmov_chunk_t data_chunk;
  logic meta_chunk_valid;
  logic meta_chunk_ready;
  dmov_chunk_t meta_chunk;
  logic done_valid;
  logic done_ready;
  tag_t done_tag;
  status_t done_status;
  logic done_has_meta;

  logic served_valid;
  logic served_ready;
  dmov_piece_t served_piece;
  logic served_err;
  status_t served_status;
  logic served_summary_take;
  logic first_landed;
  logic [DMOV_NBLK_W-1:0] served_start_block;
  logic served_hold;
  logic others_waiting;
  logic turn_valid;
  tenant_t turn_tenant;
  logic turn_finished;
  logic [DMOV_NBLK_W-1:0] turn_next_block;
  logic turn_hold_next;
  logic [1:0] builder_turn_end_valid;
  logic [1:0] builder_turn_end_pause;
  logic [1:0] builder_rest_valid;
  seg_t [1:0] builder_rest_seg;

  // Serve landed read pieces by tenant in turn, with their host segments
  assign first_landed = mbeat_valid && mbeat_ready && mbeat.last && (mbeat.blk_idx == '0);

  fxn_dmov_hsched #(
      .CFG(CFG),
      .SEG_DEPTH(PIECE_DEPTH)
  ) u_hsched (
      .clk(clk),
      .rst_n(rst_n),
      .piece_valid(read_piece_valid),
      .piece_ready(read_piece_take),
      .piece(read_piece),
      .summary_valid(summary_valid),
      .summary_ready(summary_take),
      .summary_err(summary.err),
      .summary_status(summary.status),
      .data_seg_valid(seg_take && !route.is_write && !route.is_meta),
      .data_seg_ready(read_data_seg_ready),
      .data_seg(seg),
      .meta_seg_valid(seg_take && !route.is_write && route.is_meta),
      .meta_seg_ready(read_meta_seg_ready),
      .meta_seg(seg),
      .grant_valid(grant_valid && grant_media_in),
      .grant_tag(granted.tag[TAG_AW-1:0]),
      .land_valid(first_landed),
      .land_tag(mbeat.tag[TAG_AW-1:0]),
      .out_valid(served_valid),
      .out_ready(served_ready),
      .out_piece(served_piece),
      .out_err(served_err),
      .out_status(served_status),
      .out_start_block(served_start_block),
      .out_hold(served_hold),
      .others_waiting(others_waiting),
      .turn_valid(turn_valid),
      .turn_tenant(turn_tenant),
      .turn_finished(turn_finished),
      .turn_next_block(turn_next_block),
      .turn_hold_next(turn_hold_next),
      .out_data_seg_valid(read_seg_valid[0]),
      .out_data_seg_ready(read_seg_take[0]),
      .out_data_seg(read_data_seg),
      .out_meta_seg_valid(read_seg_valid[1]),
      .out_meta_seg_ready(read_seg_take[1]),
      .out_meta_seg(read_meta_seg),
      .data_turn_end_valid(builder_turn_end_valid[0]),
      .data_turn_end_pause(builder_turn_end_pause[0]),
      .data_rest_valid(builder_rest_valid[0]),
      .data_rest_seg(builder_rest_seg[0]),
      .meta_turn_end_valid(builder_turn_end_valid[1]),
      .meta_turn_end_pause(builder_turn_end_pause[1]),
      .meta_rest_valid(builder_rest_valid[1]),
      .meta_rest_seg(builder_rest_seg[1])
  );

  fxn_dmov_hout #(
      .CFG(CFG),
      .SIDE_W(SIDE_W)
  ) u_hout (
      .clk(clk),
      .rst_n(rst_n),
      .piece_valid(served_valid),
      .piece_ready(served_ready),
      .piece(served_piece),
      .summary_valid(served_valid),
      .summary_ready(served_summary_take),
      .summary_err(served_err),
      .summary_status(served_status),
      .piece_start_block(served_start_block),
      .piece_hold(served_hold),
      .others_waiting(others_waiting),
      .turn_valid(turn_valid),
      .turn_tenant(turn_tenant),
      .turn_finished(turn_finished),
      .turn_next_block(turn_next_block),
      .turn_hold_next(turn_hold_next),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .commit_valid(commit_valid[1]),
      .commit_line(commit_line[1]),
      .commit_side(commit_side[1]),
      .rd_valid(share_rd_valid[0]),
      .rd_ready(share_rd_ready[0]),
      .rd_line(share_rd_line[0]),
      .rd_data_valid(share_rd_data_valid[0]),
      .rd_data_ready(share_rd_data_ready[0]),
      .rd_data(buf_rd_data[1]),
      .rd_meta(buf_rd_meta[1]),
      .data_valid(data_chunk_valid),
      .data_ready(data_chunk_ready),
      .data_chunk(data_chunk),
      .meta_valid(meta_chunk_valid),
      .meta_ready(meta_chunk_ready),
      .meta_chunk(meta_chunk),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_tag(done_tag),
      .done_status(done_status),
      .done_has_meta(done_has_meta),
      .free_valid(hout_free_valid),
      .free_ready(hout_free_ready),
      .free_start(hout_free_start),
      .free_count(hout_free_count),
      .free_tenant(hout_free_tenant)
  );

  // Compare engine
  logic cmp_evt_valid;
  logic cmp_evt_ready;
  piece_evt_t cmp_evt;
  logic [DMOV_VCHUNK_W-1:0] cmp_free_start;

  fxn_dmov_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .rec_write_en(cmp_write_en),
      .rec_write_tag(cmp_write_tag),
      .rec_write_data(cmp_write_data),
      .landed_en(cmp_landed_en),
      .landed_tag(cmp_landed_tag),
      .landed_status(cmp_landed_status),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .media_valid(cmp_media_valid),
      .media_ready(cmp_media_ready),
      .media_evt(cmp_media_evt),
      .land_take(mbeat_valid && mbeat_ready),
      .land_commit(commit_valid[1]),
      .go_valid(cmp_go_valid),
      .go_ready(cmp_go_ready),
      .go_tag(cmp_go_tag),
      .go_info(cmp_go_info),
      .host_valid(cmp_host_valid),
      .host_ready(cmp_host_ready),
      .host_data(cmp_host_data),
      .host_meta(cmp_host_meta),
      .host_last(cmp_host_last),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .rd_valid(share_rd_valid[1]),
      .rd_ready(share_rd_ready[1]),
      .rd_line(share_rd_line[1]),
      .rd_data_valid(share_rd_data_valid[1]),
      .rd_data_ready(share_rd_data_ready[1]),
      .rd_data(buf_rd_data[1]),
      .rd_meta(buf_rd_meta[1]),
      .evt_valid(cmp_evt_valid),
      .evt_ready(cmp_evt_ready),
      .evt(cmp_evt),
      .free_valid(free_valid[3]),
      .free_ready(free_ready[3]),
      .free_start(cmp_free_start),
      .free_count(free_count[3]),
      .free_tenant(free_tenant[3])
  );

  assign free_start[3] = VCHUNK_W'(cmp_free_start);

  // Host list reader
  logic list_evt_valid;
  logic list_evt_ready;
  piece_evt_t list_evt;

  fxn_dmov_list #(
      .CFG(CFG)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .record_en(list_record_en),
      .record_tag(list_record_tag),
      .record(list_record),
      .landed_room(list_landed_room),
      .landed_en(list_landed_en),
      .landed_tag(list_landed_tag),
      .landed_status(list_landed_status),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(list_landed_ready),
      .list_landed(list_landed),
      .list_req_valid(list_req_valid),
      .list_req_ready(list_req_ready),
      .list_req(list_req),
      .list_data_valid(list_data_valid),
      .list_data_ready(list_data_ready),
      .list_data(list_data),
      .rd_valid(share_rd_valid[2]),
      .rd_ready(share_rd_ready[2]),
      .rd_line(share_rd_line[2]),
      .rd_data_valid(share_rd_data_valid[2]),
      .rd_data_ready(share_rd_data_ready[2]),
      .rd_data(buf_rd_data[1]),
      .free_valid(free_valid[4]),
      .free_ready(free_ready[4]),
      .free_start(free_start[4]),
      .free_count(free_count[4]),
      .free_tenant(free_tenant[4]),
      .detach_valid(detach_valid),
      .detach_ready(detach_ready),
      .detach_start(detach_start),
      .detach_count(detach_count),
      .detach_tenant(detach_tenant),
      .detach_chunk_valid(detach_chunk_valid),
      .detach_chunk(detach_chunk),
      .loose_free_valid(loose_free_valid),
      .loose_free_ready(loose_free_ready),
      .loose_free_chunk(loose_free_chunk),
      .loose_free_tenant(loose_free_tenant),
      .evt_valid(list_evt_valid),
      .evt_ready(list_evt_ready),
      .evt(list_evt)
  );

  // Share the media-side read port between host-out, the Compare engine and the list reader
  fxn_dmov_rshare #(
      .LINE_AW(LINE_AW),
      .USERS(3)
  ) u_rshare (
      .clk(clk),
      .rst_n(rst_n),
      .user_rd_valid(share_rd_valid),
      .user_rd_ready(share_rd_ready),
      .user_rd_line(share_rd_line),
      .user_rd_data_valid(share_rd_data_valid),
      .user_rd_data_ready(share_rd_data_ready),
      .rd_valid(buf_rd_valid[1]),
      .rd_ready(buf_rd_ready[1]),
      .rd_line(buf_rd_line[1]),
      .rd_data_valid(buf_rd_data_valid[1]),
      .rd_data_ready(buf_rd_data_ready[1])
  );

  assign free_valid[2]   = hout_free_valid;
  assign hout_free_ready = free_ready[2];
  assign free_start[2]   = VCHUNK_W'(hout_free_start);
  assign free_count[2]   = hout_free_count;
  assign free_tenant[2]  = hout_free_tenant;

  // Host write builders for data and separate metadata
  logic [1:0] burst_valid;
  logic [1:0] burst_ready;
  dmov_burst_t [1:0] burst;
  logic [1:0] line_valid;
  logic [1:0] line_ready;
  dmov_hline_t [1:0] line;
  logic hwr_evt_valid;
  logic hwr_evt_ready;
  piece_evt_t hwr_evt;

  fxn_dmov_hwb u_data_builder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_chunk_valid),
      .in_ready(data_chunk_ready),
      .in_chunk(data_chunk),
      .seg_valid(read_seg_valid[0]),
      .seg_ready(read_seg_take[0]),
      .seg(read_data_seg),
      .burst_valid(burst_valid[0]),
      .burst_ready(burst_ready[0]),
      .burst(burst[0]),
      .line_valid(line_valid[0]),
      .line_ready(line_ready[0]),
      .line(line[0]),
      .turn_end_valid(builder_turn_end_valid[0]),
      .turn_end_pause(builder_turn_end_pause[0]),
      .rest_valid(builder_rest_valid[0]),
      .rest_seg(builder_rest_seg[0])
  );

  fxn_dmov_hwb u_meta_builder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(meta_chunk_valid),
      .in_ready(meta_chunk_ready),
      .in_chunk(meta_chunk),
      .seg_valid(read_seg_valid[1]),
      .seg_ready(read_seg_take[1]),
      .seg(read_meta_seg),
      .burst_valid(burst_valid[1]),
      .burst_ready(burst_ready[1]),
      .burst(burst[1]),
      .line_valid(line_valid[1]),
      .line_ready(line_ready[1]),
      .line(line[1]),
      .turn_end_valid(builder_turn_end_valid[1]),
      .turn_end_pause(builder_turn_end_pause[1]),
      .rest_valid(builder_rest_valid[1]),
      .rest_seg(builder_rest_seg[1])
  );

  fxn_dmov_hwr u_hwr (
      .clk(clk),
      .rst_n(rst_n),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst(burst),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line(line),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_tag(done_tag),
      .done_status(done_status),
      .done_has_meta(done_has_meta),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .evt_valid(hwr_evt_valid),
      .evt_ready(hwr_evt_ready),
      .evt(hwr_evt)
  );

  // Merge the event sources
  localparam int unsigned EVT_SOURCES = 5;

  logic [EVT_SOURCES-1:0] evt_request;
  logic [EVT_SOURCES-1:0] evt_grant;
  logic [2:0] evt_index;
  logic evt_pick;
  logic evt_in_ready;
  logic wr_sent_valid;
  piece_evt_t evt_pick_data;

  assign wr_sent_valid = mout_evt_valid;
  assign evt_request = {list_evt_valid, cmp_evt_valid, wr_sent_valid, hwr_evt_valid, hin_evt_valid} &
      {EVT_SOURCES{evt_in_ready}};

  fxn_lib_rr_arb #(
      .N(EVT_SOURCES)
  ) u_evt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(evt_request),
      .advance(1'b1),
      .grant(evt_grant),
      .grant_index(evt_index),
      .grant_valid(evt_pick)
  );

  assign hin_evt_ready  = evt_grant[0];
  assign hwr_evt_ready  = evt_grant[1];
  assign mout_evt_ready = evt_grant[2];
  assign cmp_evt_ready  = evt_grant[3];
  assign list_evt_ready = evt_grant[4];

  always_comb begin
    case (evt_index)
      3'd1: evt_pick_data = hwr_evt;
      3'd2: evt_pick_data = mout_evt;
      3'd3: evt_pick_data = cmp_evt;
      3'd4: evt_pick_data = list_evt;
      default: evt_pick_data = hin_evt;
    endcase
  end

  fxn_lib_skid #(
      .T(piece_evt_t)
  ) u_evt_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(evt_pick),
      .in_ready(evt_in_ready),
      .in_data(evt_pick_data),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt)
  );

  logic unused_status;
  assign unused_status = ^{route_count, commit_line[0], mout_free_start, copy_stage.blocks,
                          hout_free_start, cmp_free_start, summary_count, served_summary_take};

  logic unused_inputs;
  assign unused_inputs = ^{ctx.prp1[ADDR_W-1:6], ctx.mptr[ADDR_W-1:6], ctx};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else $error("fxn_dmov: event changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) seg_req_valid && !seg_req_ready |=>
      seg_req_valid && $stable(
      seg_req
  ))
  else $error("fxn_dmov: segment request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> write_piece_in_ready && read_piece_in_ready)
  else $error("fxn_dmov: granted piece finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) copy_stage_valid && !copy_stage_ready |=>
      copy_stage_valid && $stable(
      copy_stage
  ))
  else $error("fxn_dmov: staging request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_job_valid |-> job_in_ready)
  else $error("fxn_dmov: granted piece finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !route_valid |-> !seg_ready)
  else $error("fxn_dmov: segment taken without a request");
  assert property (@(posedge clk) disable iff (!rst_n) seg_take && seg.err |-> seg.last)
  else $error("fxn_dmov: error segment not last");

  // Follow the tag of every media beat from the landing port to its buffer write
  localparam int unsigned LANDING_SLOTS = 16;
  localparam int unsigned LANDING_W = $clog2(LANDING_SLOTS);

  logic [TAG_AW-1:0] landing_tag[LANDING_SLOTS];
  logic [LANDING_W-1:0] landing_head;
  logic [LANDING_W-1:0] landing_tail;
  logic [LANDING_W:0] landing_size;
  logic [LANDING_W:0] landing_count[CFG.num_tag];
  logic landing_take;
  logic [TAG_AW-1:0] landing_take_tag;
  logic [TAG_AW-1:0] landing_done_tag;

  assign landing_take = mbeat_valid && mbeat_ready;
  assign landing_take_tag = mbeat.tag[TAG_AW-1:0];
  assign landing_done_tag = landing_tag[landing_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_head <= '0;
      landing_tail <= '0;
      landing_size <= '0;
      for (int tag = 0; tag < CFG.num_tag; tag++) begin
        landing_count[tag] <= '0;
      end
    end else begin
      if (landing_take) begin
        landing_tail <= landing_tail + 1'b1;
      end
      if (commit_valid[1]) begin
        landing_head <= landing_head + 1'b1;
      end
      landing_size <= landing_size + (LANDING_W + 1)'(landing_take) - (LANDING_W + 1)'(commit_valid[1]);
      if (!(landing_take && commit_valid[1] && (landing_take_tag == landing_done_tag))) begin
        if (landing_take) begin
          landing_count[landing_take_tag] <= landing_count[landing_take_tag] + 1'b1;
        end
        if (commit_valid[1]) begin
          landing_count[landing_done_tag] <= landing_count[landing_done_tag] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (landing_take) begin
      landing_tag[landing_tail] <= landing_take_tag;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit_valid[1] |-> landing_size != '0)
  else $error("fxn_dmov: media-in buffer write without a landing beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      landing_take && !commit_valid[1] |-> landing_size != (LANDING_W + 1)'(LANDING_SLOTS))
  else $error("fxn_dmov: more media beats landing than the check follows");

  // Check that a tag is granted again only once every beat of its previous piece is in the
  // buffer. A later beat would be written through chunks that the previous piece has freed.
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> landing_count[granted.tag[TAG_AW-1:0]] == '0)
  else $error("fxn_dmov: tag %0d granted again with media beats still landing", granted.tag);
`endif

endmodule
