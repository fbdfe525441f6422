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
    input  logic                               clk,
    input  logic                               rst_n,
    input  ns_cfg_t                            ns_cfg             [    CFG.num_ns],
    input  tenant_cfg_t                        tenant_cfg         [CFG.num_tenant],
    // Context broadcast
    input  logic                               ctx_valid,
    input  CTX_T                               ctx,
    // Pieces from the tracker
    input  logic                               piece_valid,
    output logic                               piece_ready,
    input  PIECE_T                             piece,
    // Credit grants reported to the tracker
    output logic                               credit_valid,
    output piece_credit_t                      credit,
    input  logic                               credit_room,
    output logic          [CFG.num_tenant-1:0] tenant_hold,
    output logic                               evt_valid,
    input  logic                               evt_ready,
    output PEVT_T                              evt,
    // Host segments
    output logic                               seg_req_valid,
    input  logic                               seg_req_ready,
    output SEG_REQ_T                           seg_req,
    input  logic                               seg_valid,
    output logic                               seg_ready,
    input  SEG_T                               seg,
    // Host reads and writes
    output logic                               hrd_valid,
    input  logic                               hrd_ready,
    output HRD_REQ_T                           hrd,
    input  logic                               hrd_beat_valid,
    output logic                               hrd_beat_ready,
    input  HRD_BEAT_T                          hrd_beat,
    output logic                               hwr_valid,
    input  logic                               hwr_ready,
    output HWR_REQ_T                           hwr,
    output logic                               hwr_beat_valid,
    input  logic                               hwr_beat_ready,
    output HWR_BEAT_T                          hwr_beat,
    // Media read blocks
    input  logic                               mbeat_valid,
    output logic                               mbeat_ready,
    input  MBEAT_T                             mbeat,
    // Media write stream, in the order of write go
    input  logic                               wr_go_valid,
    output logic                               wr_go_ready,
    input  tag_t                               wr_go_tag,
    output logic                               med_wr_tvalid,
    input  logic                               med_wr_tready,
    output logic          [       HDATA_W-1:0] med_wr_tdata,
    output logic          [        META_W-1:0] med_wr_tmeta,
    output tag_t                               med_wr_tid,
    output logic                               med_wr_tlast,
    output logic                               med_wr_tuser_abort,
    // Protection settings of each read piece, toward the media port
    output logic                               pi_set_valid,
    output tag_t                               pi_set_tag,
    output pi_ctl_t                            pi_set_ctl,
    input  logic                               verify_slot_request,
    // Media outcome of Compare reads
    input  logic                               cmp_media_valid,
    output logic                               cmp_media_ready,
    input  PEVT_T                              cmp_media_evt,
    // Host lists toward the engine that owns them
    output logic                               list_landed_valid,
    input  logic                               list_landed_ready,
    output list_landed_t                       list_landed,
    input  logic                               list_req_valid,
    output logic                               list_req_ready,
    input  list_req_t                          list_req,
    output logic                               list_data_valid,
    input  logic                               list_data_ready,
    output logic          [       HDATA_W-1:0] list_data,
    // Copy destination pieces and their staging regions
    output logic                               copy_piece_valid,
    output copy_piece_t                        copy_piece,
    input  logic                               copy_piece_room,
    input  logic                               copy_stage_valid,
    output logic                               copy_stage_ready,
    input  copy_stage_t                        copy_stage
);

  import fxn_dmov_pkg::*;

  localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3;
  localparam int unsigned VCHUNK_W = PCHUNK_W + 1;
  localparam int unsigned LINE_AW = PCHUNK_W + 3;
  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned SIDE_W = $clog2(DMOV_LAND_SLOTS);
  // Chunk release by host-in, media-out, host-out, the Compare engine and the list reader
  localparam int unsigned FREE_PORTS = 5;

  // Grants and piece queues
  logic ctx_strip;
  logic ctx_sgl;
  logic pi_ctl_valid;
  logic grant_valid;
  logic grant_media_in;
  logic [TAG_AW-1:0] grant_tag;
  logic min_write_en;
  logic [TAG_AW-1:0] min_write_tag;
  logic [VCHUNK_W-1:0] min_write_vbase;
  logic min_write_lba_4k;
  logic write_piece_valid;
  logic write_piece_take;
  dmov_piece_t write_piece;
  logic read_piece_valid;
  logic read_piece_take;
  dmov_piece_t read_piece;
  logic job_valid;
  logic job_take;
  dmov_job_t job;
  logic stage_write_en;
  logic [TAG_AW-1:0] stage_write_tag;
  dmov_landed_t stage_write_data;
  logic zero_record_valid;
  logic zero_record_ready;
  logic [TAG_AW-1:0] zero_record_tag;
  dmov_landed_t zero_record;
  logic mout_sent_valid;
  logic mout_sent_ready;
  piece_evt_t mout_sent;
  logic mout_evt_valid;
  logic mout_evt_ready;
  piece_evt_t mout_evt;

  // Chunk map and release
  logic map_write_en;
  logic [VCHUNK_W-1:0] map_write_addr;
  logic [PCHUNK_W-1:0] map_write_data;
  logic [VCHUNK_W-1:0] map_tail;
  logic [VCHUNK_W:0] map_filled;
  logic [FREE_PORTS-1:0] free_valid;
  logic [FREE_PORTS-1:0] free_ready;
  logic [FREE_PORTS-1:0][VCHUNK_W-1:0] free_start;
  logic [FREE_PORTS-1:0][DMOV_NCHUNK_W-1:0] free_count;
  logic [FREE_PORTS-1:0][TENANT_W-1:0] free_tenant;
  logic [DMOV_VCHUNK_W-1:0] mout_free_start;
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

  // Segments and summaries of read pieces
  logic read_data_seg_valid;
  logic read_data_seg_ready;
  logic read_meta_seg_valid;
  logic read_meta_seg_ready;
  SEG_T read_seg;
  logic summary_valid;
  logic summary_take;
  logic summary_err;
  status_t summary_status;

  // Records of landed pieces
  logic landed_write_en;
  logic [TAG_AW-1:0] landed_write_tag;
  dmov_landed_t landed_write_data;
  logic landed_write_strip;
  logic side_write_en;
  logic [TAG_AW-1:0] side_write_tag;
  logic [META_W-1:0] side_write_data;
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

  // Compare host data through media-out
  logic cmp_go_valid;
  logic cmp_go_ready;
  tag_t cmp_go_tag;
  dmov_landed_t cmp_go_info;
  logic cmp_host_valid;
  logic cmp_host_ready;
  logic [HDATA_W-1:0] cmp_host_data;
  logic [META_W-1:0] cmp_host_meta;
  logic cmp_host_last;

  // Line buffer
  logic [1:0] buf_wr_valid;
  logic [1:0] buf_wr_ready;
  logic [1:0][LINE_AW-1:0] buf_wr_line;
  logic [1:0][HDATA_W-1:0] buf_wr_data;
  logic [1:0][META_W-1:0] buf_wr_meta;
  logic [1:0][SIDE_W-1:0] buf_wr_side;
  logic [1:0] commit_valid;
  logic [1:0][LINE_AW-1:0] commit_line;
  logic [1:0][SIDE_W-1:0] commit_side;
  logic [1:0] buf_rd_valid;
  logic [1:0] buf_rd_ready;
  logic [1:0][LINE_AW-1:0] buf_rd_line;
  logic [1:0] buf_rd_data_valid;
  logic [1:0] buf_rd_data_ready;
  logic [1:0][HDATA_W-1:0] buf_rd_data;
  logic [1:0][META_W-1:0] buf_rd_meta;

  // Events
  logic hin_evt_valid;
  logic hin_evt_ready;
  piece_evt_t hin_evt;

  // Credit grant, zero pieces and the piece queues
  fxn_dmov_grant #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(ctx_strip),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .tenant_hold(tenant_hold),
      .verify_slot_request(verify_slot_request),
      .pi_ctl_valid(pi_ctl_valid),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .copy_piece_valid(copy_piece_valid),
      .copy_piece(copy_piece),
      .copy_piece_room(copy_piece_room),
      .copy_stage_valid(copy_stage_valid),
      .copy_stage_ready(copy_stage_ready),
      .copy_stage(copy_stage),
      .land_done_valid(hin_evt_valid && hin_evt_ready),
      .land_done_tag(hin_evt.tag),
      .grant_valid(grant_valid),
      .grant_media_in(grant_media_in),
      .grant_tag(grant_tag),
      .min_write_en(min_write_en),
      .min_write_tag(min_write_tag),
      .min_write_vbase(min_write_vbase),
      .min_write_lba_4k(min_write_lba_4k),
      .write_piece_valid(write_piece_valid),
      .write_piece_take(write_piece_take),
      .write_piece(write_piece),
      .read_piece_valid(read_piece_valid),
      .read_piece_take(read_piece_take),
      .read_piece(read_piece),
      .job_valid(job_valid),
      .job_take(job_take),
      .job(job),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .land_commit(commit_valid[1]),
      .landed_write_en(landed_write_en),
      .stage_write_en(stage_write_en),
      .stage_write_tag(stage_write_tag),
      .stage_write_data(stage_write_data),
      .zero_record_valid(zero_record_valid),
      .zero_record_ready(zero_record_ready),
      .zero_record_tag(zero_record_tag),
      .zero_record(zero_record),
      .mout_sent_valid(mout_sent_valid),
      .mout_sent_ready(mout_sent_ready),
      .mout_sent(mout_sent),
      .mout_evt_valid(mout_evt_valid),
      .mout_evt_ready(mout_evt_ready),
      .mout_evt(mout_evt),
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

  // Host segments, host-in and media-in
  // Commands whose data goes through an SGL, for the runs of one-block writes
  assign ctx_sgl = (ctx.psdt != PSDT_PRP);

  fxn_dmov_land #(
      .CFG(CFG),
      .SEG_REQ_T(SEG_REQ_T),
      .SEG_T(SEG_T),
      .HRD_REQ_T(HRD_REQ_T),
      .HRD_BEAT_T(HRD_BEAT_T),
      .MBEAT_T(MBEAT_T),
      .SIDE_W(SIDE_W)
  ) u_land (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .ctx_strip(ctx_strip),
      .ctx_sgl(ctx_sgl),
      .job_valid(job_valid),
      .job_take(job_take),
      .job(job),
      .write_piece_valid(write_piece_valid),
      .write_piece_take(write_piece_take),
      .write_piece(write_piece),
      .min_write_en(min_write_en),
      .min_write_tag(min_write_tag),
      .min_write_vbase(min_write_vbase),
      .min_write_lba_4k(min_write_lba_4k),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .read_data_seg_valid(read_data_seg_valid),
      .read_data_seg_ready(read_data_seg_ready),
      .read_meta_seg_valid(read_meta_seg_valid),
      .read_meta_seg_ready(read_meta_seg_ready),
      .read_seg(read_seg),
      .summary_valid(summary_valid),
      .summary_take(summary_take),
      .summary_err(summary_err),
      .summary_status(summary_status),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .wr_valid(buf_wr_valid),
      .wr_ready(buf_wr_ready),
      .wr_line(buf_wr_line),
      .wr_data(buf_wr_data),
      .wr_meta(buf_wr_meta),
      .wr_side(buf_wr_side),
      .commit_valid(commit_valid[0]),
      .commit_side(commit_side[0]),
      .landed_write_en(landed_write_en),
      .landed_write_tag(landed_write_tag),
      .landed_write_data(landed_write_data),
      .landed_write_strip(landed_write_strip),
      .side_write_en(side_write_en),
      .side_write_tag(side_write_tag),
      .side_write_data(side_write_data),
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
      .hin_evt_valid(hin_evt_valid),
      .hin_evt_ready(hin_evt_ready),
      .hin_evt(hin_evt),
      .free_valid(free_valid[0]),
      .free_ready(free_ready[0]),
      .free_start(free_start[0]),
      .free_count(free_count[0]),
      .free_tenant(free_tenant[0])
  );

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

  // Media-out: landed write pieces to the media
  fxn_dmov_mout #(
      .CFG(CFG)
  ) u_mout (
      .clk(clk),
      .rst_n(rst_n),
      .landed_write_en(landed_write_en),
      .landed_write_tag(landed_write_tag),
      .landed_write_data(landed_write_data),
      .landed_write_strip(landed_write_strip),
      .stage_write_en(stage_write_en),
      .stage_write_tag(stage_write_tag),
      .stage_write_data(stage_write_data),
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

  // Host-out, the Compare engine and the list reader on the media-side read port, and the
  // event merge
  fxn_dmov_drain #(
      .CFG(CFG),
      .PEVT_T(PEVT_T),
      .SEG_T(SEG_T),
      .HWR_REQ_T(HWR_REQ_T),
      .HWR_BEAT_T(HWR_BEAT_T),
      .MBEAT_T(MBEAT_T),
      .SIDE_W(SIDE_W)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .read_piece_valid(read_piece_valid),
      .read_piece_take(read_piece_take),
      .read_piece(read_piece),
      .grant_valid(grant_valid),
      .grant_media_in(grant_media_in),
      .grant_tag(grant_tag),
      .summary_valid(summary_valid),
      .summary_take(summary_take),
      .summary_err(summary_err),
      .summary_status(summary_status),
      .data_seg_valid(read_data_seg_valid),
      .data_seg_ready(read_data_seg_ready),
      .meta_seg_valid(read_meta_seg_valid),
      .meta_seg_ready(read_meta_seg_ready),
      .seg(read_seg),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .commit_valid(commit_valid[1]),
      .commit_line(commit_line[1]),
      .commit_side(commit_side[1]),
      .rd_valid(buf_rd_valid[1]),
      .rd_ready(buf_rd_ready[1]),
      .rd_line(buf_rd_line[1]),
      .rd_data_valid(buf_rd_data_valid[1]),
      .rd_data_ready(buf_rd_data_ready[1]),
      .rd_data(buf_rd_data[1]),
      .rd_meta(buf_rd_meta[1]),
      .cmp_write_en(cmp_write_en),
      .cmp_write_tag(cmp_write_tag),
      .cmp_write_data(cmp_write_data),
      .cmp_landed_en(cmp_landed_en),
      .cmp_landed_tag(cmp_landed_tag),
      .cmp_landed_status(cmp_landed_status),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .cmp_media_valid(cmp_media_valid),
      .cmp_media_ready(cmp_media_ready),
      .cmp_media_evt(cmp_media_evt),
      .cmp_go_valid(cmp_go_valid),
      .cmp_go_ready(cmp_go_ready),
      .cmp_go_tag(cmp_go_tag),
      .cmp_go_info(cmp_go_info),
      .cmp_host_valid(cmp_host_valid),
      .cmp_host_ready(cmp_host_ready),
      .cmp_host_data(cmp_host_data),
      .cmp_host_meta(cmp_host_meta),
      .cmp_host_last(cmp_host_last),
      .list_record_en(list_record_en),
      .list_record_tag(list_record_tag),
      .list_record(list_record),
      .list_landed_room(list_landed_room),
      .list_landed_en(list_landed_en),
      .list_landed_tag(list_landed_tag),
      .list_landed_status(list_landed_status),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(list_landed_ready),
      .list_landed(list_landed),
      .list_req_valid(list_req_valid),
      .list_req_ready(list_req_ready),
      .list_req(list_req),
      .list_data_valid(list_data_valid),
      .list_data_ready(list_data_ready),
      .list_data(list_data),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .hin_evt_valid(hin_evt_valid),
      .hin_evt_ready(hin_evt_ready),
      .hin_evt(hin_evt),
      .mout_evt_valid(mout_evt_valid),
      .mout_evt_ready(mout_evt_ready),
      .mout_evt(mout_evt),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .free_valid(free_valid[4:2]),
      .free_ready(free_ready[4:2]),
      .free_start(free_start[4:2]),
      .free_count(free_count[4:2]),
      .free_tenant(free_tenant[4:2]),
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
      .loose_free_tenant(loose_free_tenant)
  );

  logic unused_status;
  assign unused_status = ^{commit_line[0], mout_free_start};

`ifndef SYNTHESIS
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
      grant_valid |-> landing_count[grant_tag] == '0)
  else $error("fxn_dmov: tag %0d granted again with media beats still landing", grant_tag);
`endif

endmodule
