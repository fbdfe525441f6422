// Data mover drain and events

module fxn_dmov_drain
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type PEVT_T = piece_evt_t,
    parameter type SEG_T = seg_t,
    parameter type HWR_REQ_T = hwr_req_t,
    parameter type HWR_BEAT_T = hwr_beat_t,
    parameter type MBEAT_T = med_beat_t,
    parameter int unsigned SIDE_W = 8,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Granted read pieces, their segments and summaries
    input  logic                                                    read_piece_valid,
    output logic                                                    read_piece_take,
    input  dmov_piece_t                                             read_piece,
    input  logic                                                    grant_valid,
    input  logic                                                    grant_media_in,
    input  logic             [       TAG_AW-1:0]                    grant_tag,
    input  logic                                                    summary_valid,
    output logic                                                    summary_take,
    input  logic                                                    summary_err,
    input  status_t                                                 summary_status,
    input  logic                                                    data_seg_valid,
    output logic                                                    data_seg_ready,
    input  logic                                                    meta_seg_valid,
    output logic                                                    meta_seg_ready,
    input  SEG_T                                                    seg,
    // Media read blocks as they are taken
    input  logic                                                    mbeat_valid,
    input  logic                                                    mbeat_ready,
    input  MBEAT_T                                                  mbeat,
    // Chunk map
    input  logic                                                    map_write_en,
    input  logic             [     VCHUNK_W-1:0]                    map_write_addr,
    input  logic             [     PCHUNK_W-1:0]                    map_write_data,
    input  logic             [     VCHUNK_W-1:0]                    map_tail,
    input  logic             [       VCHUNK_W:0]                    map_filled,
    // Media-side buffer port
    input  logic                                                    commit_valid,
    input  logic             [      LINE_AW-1:0]                    commit_line,
    input  logic             [       SIDE_W-1:0]                    commit_side,
    output logic                                                    rd_valid,
    input  logic                                                    rd_ready,
    output logic             [      LINE_AW-1:0]                    rd_line,
    input  logic                                                    rd_data_valid,
    output logic                                                    rd_data_ready,
    input  logic             [      HDATA_W-1:0]                    rd_data,
    input  logic             [       META_W-1:0]                    rd_meta,
    // Compare records from host-in, protection settings and media outcomes
    input  logic                                                    cmp_write_en,
    input  logic             [       TAG_AW-1:0]                    cmp_write_tag,
    input  dmov_cmp_landed_t                                        cmp_write_data,
    input  logic                                                    cmp_landed_en,
    input  logic             [       TAG_AW-1:0]                    cmp_landed_tag,
    input  status_t                                                 cmp_landed_status,
    input  logic                                                    pi_set_valid,
    input  tag_t                                                    pi_set_tag,
    input  pi_ctl_t                                                 pi_set_ctl,
    input  logic                                                    cmp_media_valid,
    output logic                                                    cmp_media_ready,
    input  PEVT_T                                                   cmp_media_evt,
    // Compare host data through media-out
    output logic                                                    cmp_go_valid,
    input  logic                                                    cmp_go_ready,
    output tag_t                                                    cmp_go_tag,
    output dmov_landed_t                                            cmp_go_info,
    input  logic                                                    cmp_host_valid,
    output logic                                                    cmp_host_ready,
    input  logic             [      HDATA_W-1:0]                    cmp_host_data,
    input  logic             [       META_W-1:0]                    cmp_host_meta,
    input  logic                                                    cmp_host_last,
    // Host lists from host-in toward the engine that owns them
    input  logic                                                    list_record_en,
    input  logic             [       TAG_AW-1:0]                    list_record_tag,
    input  dmov_list_rec_t                                          list_record,
    output logic                                                    list_landed_room,
    input  logic                                                    list_landed_en,
    input  logic             [       TAG_AW-1:0]                    list_landed_tag,
    input  status_t                                                 list_landed_status,
    output logic                                                    list_landed_valid,
    input  logic                                                    list_landed_ready,
    output list_landed_t                                            list_landed,
    input  logic                                                    list_req_valid,
    output logic                                                    list_req_ready,
    input  list_req_t                                               list_req,
    output logic                                                    list_data_valid,
    input  logic                                                    list_data_ready,
    output logic             [      HDATA_W-1:0]                    list_data,
    // Host writes
    output logic                                                    hwr_valid,
    input  logic                                                    hwr_ready,
    output HWR_REQ_T                                                hwr,
    output logic                                                    hwr_beat_valid,
    input  logic                                                    hwr_beat_ready,
    output HWR_BEAT_T                                               hwr_beat,
    // Events of host-in and media-out, and all events toward the tracker
    input  logic                                                    hin_evt_valid,
    output logic                                                    hin_evt_ready,
    input  piece_evt_t                                              hin_evt,
    input  logic                                                    mout_evt_valid,
    output logic                                                    mout_evt_ready,
    input  piece_evt_t                                              mout_evt,
    output logic                                                    evt_valid,
    input  logic                                                    evt_ready,
    output PEVT_T                                                   evt,
    // Chunk release of host-out, the Compare engine and the list reader
    output logic             [              2:0]                    free_valid,
    input  logic             [              2:0]                    free_ready,
    output logic             [              2:0][     VCHUNK_W-1:0] free_start,
    output logic             [              2:0][DMOV_NCHUNK_W-1:0] free_count,
    output logic             [              2:0][     TENANT_W-1:0] free_tenant,
    output logic                                                    detach_valid,
    input  logic                                                    detach_ready,
    output logic             [     VCHUNK_W-1:0]                    detach_start,
    output logic             [DMOV_NCHUNK_W-1:0]                    detach_count,
    output tenant_t                                                 detach_tenant,
    input  logic                                                    detach_chunk_valid,
    input  logic             [     PCHUNK_W-1:0]                    detach_chunk,
    output logic                                                    loose_free_valid,
    input  logic                                                    loose_free_ready,
    output logic             [     PCHUNK_W-1:0]                    loose_free_chunk,
    output tenant_t                                                 loose_free_tenant
);

  localparam int unsigned PIECE_DEPTH = 512;

  logic [1:0] read_seg_valid;
  logic [1:0] read_seg_take;
  seg_t read_data_seg;
  seg_t read_meta_seg;
  logic [DMOV_VCHUNK_W-1:0] hout_free_start;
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
  logic served_pending;
  logic served_late;
  logic served_stopped;
  logic turn_stopped;
  logic [DMOV_LIST_BYTES_W-1:0] turn_need_data;
  logic [DMOV_LIST_BYTES_W-1:0] turn_need_meta;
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
      .summary_err(summary_err),
      .summary_status(summary_status),
      .data_seg_valid(data_seg_valid),
      .data_seg_ready(data_seg_ready),
      .data_seg(seg),
      .meta_seg_valid(meta_seg_valid),
      .meta_seg_ready(meta_seg_ready),
      .meta_seg(seg),
      .grant_valid(grant_valid && grant_media_in),
      .grant_tag(grant_tag),
      .land_valid(first_landed),
      .land_tag(mbeat.tag[TAG_AW-1:0]),
      .out_valid(served_valid),
      .out_ready(served_ready),
      .out_piece(served_piece),
      .out_err(served_err),
      .out_status(served_status),
      .out_start_block(served_start_block),
      .out_hold(served_hold),
      .out_pending(served_pending),
      .out_late(served_late),
      .out_stopped(served_stopped),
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
      .turn_stopped(turn_stopped),
      .turn_need_data(turn_need_data),
      .turn_need_meta(turn_need_meta),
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
      .piece_pending(served_pending),
      .piece_late(served_late),
      .piece_stopped(served_stopped),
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
      .turn_stopped(turn_stopped),
      .turn_need_data(turn_need_data),
      .turn_need_meta(turn_need_meta),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .commit_valid(commit_valid),
      .commit_line(commit_line),
      .commit_side(commit_side),
      .rd_valid(share_rd_valid[0]),
      .rd_ready(share_rd_ready[0]),
      .rd_line(share_rd_line[0]),
      .rd_data_valid(share_rd_data_valid[0]),
      .rd_data_ready(share_rd_data_ready[0]),
      .rd_data(rd_data),
      .rd_meta(rd_meta),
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
      .land_commit(commit_valid),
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
      .rd_data(rd_data),
      .rd_meta(rd_meta),
      .evt_valid(cmp_evt_valid),
      .evt_ready(cmp_evt_ready),
      .evt(cmp_evt),
      .free_valid(free_valid[1]),
      .free_ready(free_ready[1]),
      .free_start(cmp_free_start),
      .free_count(free_count[1]),
      .free_tenant(free_tenant[1])
  );

  assign free_start[1] = VCHUNK_W'(cmp_free_start);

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
      .rd_data(rd_data),
      .free_valid(free_valid[2]),
      .free_ready(free_ready[2]),
      .free_start(free_start[2]),
      .free_count(free_count[2]),
      .free_tenant(free_tenant[2]),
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
      .USERS  (3)
  ) u_rshare (
      .clk(clk),
      .rst_n(rst_n),
      .user_rd_valid(share_rd_valid),
      .user_rd_ready(share_rd_ready),
      .user_rd_line(share_rd_line),
      .user_rd_data_valid(share_rd_data_valid),
      .user_rd_data_ready(share_rd_data_ready),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_line(rd_line),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready)
  );

  assign free_valid[0]   = hout_free_valid;
  assign hout_free_ready = free_ready[0];
  assign free_start[0]   = VCHUNK_W'(hout_free_start);
  assign free_count[0]   = hout_free_count;
  assign free_tenant[0]  = hout_free_tenant;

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
  fxn_dmov_evt #(
      .PEVT_T(PEVT_T)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .hin_evt_valid(hin_evt_valid),
      .hin_evt_ready(hin_evt_ready),
      .hin_evt(hin_evt),
      .hwr_evt_valid(hwr_evt_valid),
      .hwr_evt_ready(hwr_evt_ready),
      .hwr_evt(hwr_evt),
      .mout_evt_valid(mout_evt_valid),
      .mout_evt_ready(mout_evt_ready),
      .mout_evt(mout_evt),
      .cmp_evt_valid(cmp_evt_valid),
      .cmp_evt_ready(cmp_evt_ready),
      .cmp_evt(cmp_evt),
      .list_evt_valid(list_evt_valid),
      .list_evt_ready(list_evt_ready),
      .list_evt(list_evt),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  logic unused_status;
  assign unused_status = ^{hout_free_start, cmp_free_start, served_summary_take, mbeat};

endmodule
