// Host read landing for write pieces

module fxn_dmov_hin
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SIDE_W = $clog2(DMOV_LAND_SLOTS),
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tenant_cfg_t                          tenant_cfg        [CFG.num_tenant],
    // Write pieces and their segments
    input  logic                                 piece_valid,
    output logic                                 piece_ready,
    input  dmov_piece_t                          piece,
    input  logic                                 seg_valid,
    output logic                                 seg_ready,
    input  dmov_seg_t                            seg,
    // Host reads
    output logic                                 hrd_valid,
    input  logic                                 hrd_ready,
    output hrd_req_t                             hrd,
    input  logic                                 hrd_beat_valid,
    output logic                                 hrd_beat_ready,
    input  hrd_beat_t                            hrd_beat,
    // Chunk map
    input  logic                                 map_write_en,
    input  logic             [     VCHUNK_W-1:0] map_write_addr,
    input  logic             [     PCHUNK_W-1:0] map_write_data,
    input  logic             [     VCHUNK_W-1:0] map_tail,
    input  logic             [       VCHUNK_W:0] map_filled,
    // Buffer write port
    output logic                                 wr_valid,
    input  logic                                 wr_ready,
    output logic             [      LINE_AW-1:0] wr_line,
    output logic             [      HDATA_W-1:0] wr_data,
    output logic             [       META_W-1:0] wr_meta,
    output logic             [       SIDE_W-1:0] wr_side,
    input  logic                                 commit_valid,
    input  logic             [       SIDE_W-1:0] commit_side,
    // Landed pieces
    output logic                                 landed_write_en,
    output logic             [       TAG_AW-1:0] landed_write_tag,
    output dmov_landed_t                         landed_write_data,
    output logic                                 cmp_write_en,
    output logic             [       TAG_AW-1:0] cmp_write_tag,
    output dmov_cmp_landed_t                     cmp_write_data,
    output logic                                 cmp_landed_en,
    output logic             [       TAG_AW-1:0] cmp_landed_tag,
    output status_t                              cmp_landed_status,
    output logic                                 list_record_en,
    output logic             [       TAG_AW-1:0] list_record_tag,
    output dmov_list_rec_t                       list_record,
    input  logic                                 list_landed_room,
    output logic                                 list_landed_en,
    output logic             [       TAG_AW-1:0] list_landed_tag,
    output status_t                              list_landed_status,
    output logic                                 evt_valid,
    input  logic                                 evt_ready,
    output piece_evt_t                           evt,
    output logic                                 side_write_en,
    output logic             [       TAG_AW-1:0] side_write_tag,
    output logic             [       META_W-1:0] side_write_data,
    output logic                                 free_valid,
    input  logic                                 free_ready,
    output logic             [     VCHUNK_W-1:0] free_start,
    output logic             [DMOV_NCHUNK_W-1:0] free_count,
    output logic             [     TENANT_W-1:0] free_tenant
);

  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned RING_W = DMOV_SLOT_W;
  localparam int unsigned RING_N = 2 ** RING_W;
  localparam int unsigned BEATS_W = 7;
  localparam int unsigned PACK_ENTRIES = 16;

  // Segment taken into the slot at the ring head
  logic ring_full;
  logic take_seg;
  logic [RING_W-1:0] take_slot;
  tenant_t take_tenant;
  tag_t take_tag;
  logic [VLINE_W-1:0] take_vline;
  logic [BEATS_W-1:0] take_beats;
  logic [BEATS_W-1:0] take_lines;
  logic [5:0] take_shift;
  logic [5:0] take_hi;
  logic [5:0] take_offset;
  logic take_first;
  logic take_last;
  logic [1:0] take_credit;
  logic take_read_open;
  status_t take_status;
  logic [VCHUNK_W-1:0] take_vbase;
  logic [DMOV_NCHUNK_W-1:0] take_chunks;
  logic take_seg_err;
  logic take_final_seg;
  logic take_compare;
  logic take_list;

  // Close of a stream that an error cut short
  logic close_valid;
  logic close_ready;
  logic [VLINE_W-1:0] close_vline;
  logic [5:0] close_hi;

  // Last beat of a read taken
  logic done_valid;
  logic done_side;
  tenant_t done_tenant;
  logic [AXI_LEN_W:0] done_beats;
  logic [1:0] done_credit;

  // Landing state of every slot
  logic [RING_N-1:0] slot_landed;
  logic [RING_N-1:0] slot_resp_err;

  // Take segments into slots and issue their reads
  fxn_dmov_hin_read #(
      .CFG(CFG),
      .PACK_ENTRIES(PACK_ENTRIES)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .done_valid(done_valid),
      .done_side(done_side),
      .done_tenant(done_tenant),
      .done_beats(done_beats),
      .done_credit(done_credit),
      .ring_full(ring_full),
      .take_seg(take_seg),
      .take_slot(take_slot),
      .take_tenant(take_tenant),
      .take_tag(take_tag),
      .take_vline(take_vline),
      .take_beats(take_beats),
      .take_lines(take_lines),
      .take_shift(take_shift),
      .take_hi(take_hi),
      .take_offset(take_offset),
      .take_first(take_first),
      .take_last(take_last),
      .take_credit(take_credit),
      .take_read_open(take_read_open),
      .take_status(take_status),
      .take_vbase(take_vbase),
      .take_chunks(take_chunks),
      .take_seg_err(take_seg_err),
      .take_final_seg(take_final_seg),
      .take_compare(take_compare),
      .take_list(take_list),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .close_vline(close_vline),
      .close_hi(close_hi),
      .landed_write_en(landed_write_en),
      .landed_write_tag(landed_write_tag),
      .landed_write_data(landed_write_data),
      .cmp_write_en(cmp_write_en),
      .cmp_write_tag(cmp_write_tag),
      .cmp_write_data(cmp_write_data),
      .list_record_en(list_record_en),
      .list_record_tag(list_record_tag),
      .list_record(list_record)
  );

  // Land the returned beats and hand out metadata words
  fxn_dmov_hin_beat #(
      .CFG(CFG),
      .SIDE_W(SIDE_W),
      .PACK_ENTRIES(PACK_ENTRIES)
  ) u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .take_seg(take_seg),
      .take_slot(take_slot),
      .take_tenant(take_tenant),
      .take_tag(take_tag[TAG_AW-1:0]),
      .take_vline(take_vline),
      .take_beats(take_beats),
      .take_lines(take_lines),
      .take_shift(take_shift),
      .take_hi(take_hi),
      .take_offset(take_offset),
      .take_first(take_first),
      .take_last(take_last),
      .take_credit(take_credit),
      .take_read_open(take_read_open),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .done_valid(done_valid),
      .done_side(done_side),
      .done_tenant(done_tenant),
      .done_beats(done_beats),
      .done_credit(done_credit),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .close_vline(close_vline),
      .close_hi(close_hi),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_line(wr_line),
      .wr_data(wr_data),
      .wr_meta(wr_meta),
      .wr_side(wr_side),
      .commit_valid(commit_valid),
      .commit_side(commit_side),
      .side_write_en(side_write_en),
      .side_write_tag(side_write_tag),
      .side_write_data(side_write_data),
      .slot_landed(slot_landed),
      .slot_resp_err(slot_resp_err)
  );

  // Retire slots by tenant and report landed pieces
  fxn_dmov_hin_retire #(
      .CFG(CFG)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .take_seg(take_seg),
      .take_slot(take_slot),
      .take_slot_busy(ring_full),
      .take_tenant(take_tenant),
      .take_tag(take_tag),
      .take_status(take_status),
      .take_vbase(take_vbase),
      .take_chunks(take_chunks),
      .take_seg_err(take_seg_err),
      .take_final_seg(take_final_seg),
      .take_compare(take_compare),
      .take_list(take_list),
      .slot_landed(slot_landed),
      .slot_resp_err(slot_resp_err),
      .cmp_landed_en(cmp_landed_en),
      .cmp_landed_tag(cmp_landed_tag),
      .cmp_landed_status(cmp_landed_status),
      .list_landed_room(list_landed_room),
      .list_landed_en(list_landed_en),
      .list_landed_tag(list_landed_tag),
      .list_landed_status(list_landed_status),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant)
  );

endmodule
