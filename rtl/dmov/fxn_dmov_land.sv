// Data mover landing stages

module fxn_dmov_land
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type SEG_REQ_T = seg_req_t,
    parameter type SEG_T = seg_t,
    parameter type HRD_REQ_T = hrd_req_t,
    parameter type HRD_BEAT_T = hrd_beat_t,
    parameter type MBEAT_T = med_beat_t,
    parameter int unsigned SIDE_W = $clog2(DMOV_LAND_SLOTS),
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  tenant_cfg_t                                       tenant_cfg         [CFG.num_tenant],
    // Context broadcast
    input  logic                                              ctx_valid,
    input  slot_t                                             ctx_slot,
    input  logic                                              ctx_strip,
    input  logic                                              ctx_sgl,
    // Granted pieces
    input  logic                                              job_valid,
    output logic                                              job_take,
    input  dmov_job_t                                         job,
    input  logic                                              write_piece_valid,
    output logic                                              write_piece_take,
    input  dmov_piece_t                                       write_piece,
    input  logic                                              min_write_en,
    input  logic             [       TAG_AW-1:0]              min_write_tag,
    input  logic             [     VCHUNK_W-1:0]              min_write_vbase,
    input  logic                                              min_write_lba_4k,
    // Host segments
    output logic                                              seg_req_valid,
    input  logic                                              seg_req_ready,
    output SEG_REQ_T                                          seg_req,
    input  logic                                              seg_valid,
    output logic                                              seg_ready,
    input  SEG_T                                              seg,
    // Read segments and their summaries toward host-out
    output logic                                              read_data_seg_valid,
    input  logic                                              read_data_seg_ready,
    output logic                                              read_meta_seg_valid,
    input  logic                                              read_meta_seg_ready,
    output SEG_T                                              read_seg,
    output logic                                              summary_valid,
    input  logic                                              summary_take,
    output logic                                              summary_err,
    output status_t                                           summary_status,
    // Host reads of write data
    output logic                                              hrd_valid,
    input  logic                                              hrd_ready,
    output HRD_REQ_T                                          hrd,
    input  logic                                              hrd_beat_valid,
    output logic                                              hrd_beat_ready,
    input  HRD_BEAT_T                                         hrd_beat,
    // Media read blocks
    input  logic                                              mbeat_valid,
    output logic                                              mbeat_ready,
    input  MBEAT_T                                            mbeat,
    // Chunk map
    input  logic                                              map_write_en,
    input  logic             [     VCHUNK_W-1:0]              map_write_addr,
    input  logic             [     PCHUNK_W-1:0]              map_write_data,
    input  logic             [     VCHUNK_W-1:0]              map_tail,
    input  logic             [       VCHUNK_W:0]              map_filled,
    // Buffer writes, host-in first
    output logic             [              1:0]              wr_valid,
    input  logic             [              1:0]              wr_ready,
    output logic             [              1:0][LINE_AW-1:0] wr_line,
    output logic             [              1:0][HDATA_W-1:0] wr_data,
    output logic             [              1:0][ META_W-1:0] wr_meta,
    output logic             [              1:0][ SIDE_W-1:0] wr_side,
    input  logic                                              commit_valid,
    input  logic             [       SIDE_W-1:0]              commit_side,
    // Records of landed write pieces
    output logic                                              landed_write_en,
    output logic             [       TAG_AW-1:0]              landed_write_tag,
    output dmov_landed_t                                      landed_write_data,
    output logic                                              landed_write_strip,
    output logic                                              side_write_en,
    output logic             [       TAG_AW-1:0]              side_write_tag,
    output logic             [       META_W-1:0]              side_write_data,
    output logic                                              cmp_write_en,
    output logic             [       TAG_AW-1:0]              cmp_write_tag,
    output dmov_cmp_landed_t                                  cmp_write_data,
    output logic                                              cmp_landed_en,
    output logic             [       TAG_AW-1:0]              cmp_landed_tag,
    output status_t                                           cmp_landed_status,
    output logic                                              list_record_en,
    output logic             [       TAG_AW-1:0]              list_record_tag,
    output dmov_list_rec_t                                    list_record,
    input  logic                                              list_landed_room,
    output logic                                              list_landed_en,
    output logic             [       TAG_AW-1:0]              list_landed_tag,
    output status_t                                           list_landed_status,
    // Events and chunk release of host-in
    output logic                                              hin_evt_valid,
    input  logic                                              hin_evt_ready,
    output piece_evt_t                                        hin_evt,
    output logic                                              free_valid,
    input  logic                                              free_ready,
    output logic             [     VCHUNK_W-1:0]              free_start,
    output logic             [DMOV_NCHUNK_W-1:0]              free_count,
    output logic             [     TENANT_W-1:0]              free_tenant
);

  localparam int unsigned PIECE_DEPTH = 512;
  localparam int unsigned ROUTE_DEPTH = 64;
  localparam int unsigned SEG_DEPTH = 64;
  localparam int unsigned PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);

  typedef struct packed {
    logic err;
    status_t status;
  } summary_t;

  // Ask the walker for each piece's host segments
  logic route_in_ready;
  logic route_push;
  dmov_route_t route_in;
  logic route_valid;
  logic route_pop;
  dmov_route_t route;
  logic [$clog2(ROUTE_DEPTH+1)-1:0] route_count;

  fxn_dmov_wreq #(
      .CFG(CFG)
  ) u_wreq (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx_slot),
      .ctx_strip(ctx_strip),
      .ctx_sgl(ctx_sgl),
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
  logic summary_in_ready;
  logic seg_take;
  logic summary_push;
  logic data_held_err;
  status_t data_held_status;
  logic meta_held_err;
  status_t meta_held_status;
  logic read_drop;
  summary_t summary_in;
  logic write_seg_valid;
  logic write_seg_take;
  dmov_seg_t write_seg;
  summary_t summary;

  assign summary_push = seg_take && !route.is_write && route.final_seg && seg.last;

  // Drop the later parts of a read list once one of its parts has failed
  assign read_drop = route.is_meta ? meta_held_err : data_held_err;

  always_comb begin
    if (route.is_write) begin
      seg_ready = write_seg_ready;
    end else begin
      seg_ready = route_valid &&
          (read_drop || (route.is_meta ? read_meta_seg_ready : read_data_seg_ready)) &&
          (!(route.final_seg && seg.last) || summary_in_ready);
    end
  end

  assign seg_take  = seg_valid && seg_ready;
  assign route_pop = seg_take && seg.last;

  // Keep the first failure of the data ahead of any failure of the metadata
  always_comb begin
    summary_in.err = data_held_err || meta_held_err || seg.err;
    summary_in.status = seg.status;
    if (data_held_err) begin
      summary_in.status = data_held_status;
    end else if (meta_held_err && !(seg.err && !route.is_meta)) begin
      summary_in.status = meta_held_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_held_err <= 1'b0;
      data_held_status <= STATUS_SUCCESS;
      meta_held_err <= 1'b0;
      meta_held_status <= STATUS_SUCCESS;
    end else if (seg_take && !route.is_write) begin
      if (summary_push) begin
        data_held_err <= 1'b0;
        data_held_status <= STATUS_SUCCESS;
        meta_held_err <= 1'b0;
        meta_held_status <= STATUS_SUCCESS;
      end else if (seg.err) begin
        if (route.is_meta && !meta_held_err) begin
          meta_held_err <= 1'b1;
          meta_held_status <= seg.status;
        end
        if (!route.is_meta && !data_held_err) begin
          data_held_err <= 1'b1;
          data_held_status <= seg.status;
        end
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

  assign summary_err = summary.err;
  assign summary_status = summary.status;

  // Tap the read segments for host-out. Each list reaches its ring as one answer, so only the
  // last part of a list, or a failed one, ends it.
  assign read_data_seg_valid = seg_take && !route.is_write && !route.is_meta && !read_drop;
  assign read_meta_seg_valid = seg_take && !route.is_write && route.is_meta && !read_drop;

  always_comb begin
    read_seg = seg;
    read_seg.last = seg.last && (!route.list_more || seg.err);
  end

  // Host-in: write piece data from the host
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
      .wr_valid(wr_valid[0]),
      .wr_ready(wr_ready[0]),
      .wr_line(wr_line[0]),
      .wr_data(wr_data[0]),
      .wr_meta(wr_meta[0]),
      .wr_side(wr_side[0]),
      .commit_valid(commit_valid),
      .commit_side(commit_side),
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
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant)
  );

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
      .wr_valid(wr_valid[1]),
      .wr_ready(wr_ready[1]),
      .wr_line(wr_line[1]),
      .wr_data(wr_data[1]),
      .wr_meta(wr_meta[1]),
      .wr_side(wr_side[1])
  );

  logic unused_counts;
  assign unused_counts = ^{route_count, summary_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) seg_req_valid && !seg_req_ready |=>
      seg_req_valid && $stable(
      seg_req
  ))
  else $error("fxn_dmov_land: segment request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !route_valid |-> !seg_ready)
  else $error("fxn_dmov_land: segment taken without a request");
  assert property (@(posedge clk) disable iff (!rst_n) seg_take && seg.err |-> seg.last)
  else $error("fxn_dmov_land: error segment not last");
`endif

endmodule
