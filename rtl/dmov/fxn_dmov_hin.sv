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
  localparam int unsigned RING_W = $clog2(DMOV_LAND_SLOTS);
  localparam int unsigned RING_N = 2 ** RING_W;
  localparam int unsigned BEATS_W = 7;
  localparam int unsigned REL_W = 12;
  localparam int unsigned MERGE_MAX = 8;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned MERGE_WAIT = 12;
  localparam int unsigned BLOCK_BYTES = 512;
  localparam int unsigned POS_W = REL_W + 6;
  localparam int unsigned PACK_ENTRIES = 16;
  localparam int unsigned PACK_CREDITS = PACK_ENTRIES - 1;
  localparam int unsigned CREDIT_W = $clog2(PACK_CREDITS + 1);
  localparam int unsigned NT = CFG.num_tenant;
  localparam int unsigned TIDX_W = (NT > 1) ? $clog2(NT) : 1;

  typedef struct packed {
    tag_t tag;
    piece_event_e kind;
    status_t status;
  } evt_entry_t;

  typedef struct packed {
    logic [VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } free_entry_t;

  // Read tag: first slot, slot count and how the beats map to slots
  typedef struct packed {
    logic [CTAG_W-RING_W-COUNT_W-3-1:0] spare;
    logic [COUNT_W-1:0] count_less;
    logic side;
    logic stride_two;
    logic merged;
    logic [RING_W-1:0] first;
  } read_tag_t;

  // Open merge of consecutive block reads, 0 for data and 1 for metadata
  typedef struct packed {
    logic [RING_W-1:0] first;
    logic [RING_W-1:0] last;
    logic [COUNT_W-1:0] count_less;
    logic stride_two;
    addr_t addr;
    addr_t next_addr;
    tenant_t tenant;
  } merge_t;

  // Read slots in take order
  logic [RING_W:0] ring_head;
  logic [RING_N-1:0] slot_busy;
  logic [RING_N-1:0] slot_done;
  logic [BEATS_W-1:0] slot_left[RING_N];
  logic [RING_N-1:0] slot_resp_err;
  logic [RING_N-1:0] slot_read_open;

  // Fields of a slot read as its beats arrive
  typedef struct packed {
    logic [VLINE_W-1:0] vline;
    logic [BEATS_W-1:0] beats;
    logic [5:0] shift;
    logic [5:0] hi;
    logic [5:0] offset;
    logic first;
    logic last;
    logic [1:0] credit;
    tenant_t tenant;
  } beat_rec_t;

  // Fields of a slot read as its metadata beat is handed out
  typedef struct packed {
    logic [TAG_AW-1:0] tag;
    logic [5:0] offset;
  } side_rec_t;

  // Fields of a slot read only as it retires
  typedef struct packed {
    status_t status;
    logic [VCHUNK_W-1:0] vbase;
    logic [DMOV_NCHUNK_W-1:0] chunks;
    tag_t tag;
    tenant_t tenant;
    logic seg_err;
    logic final_seg;
    logic compare;
    logic list;
  } retire_rec_t;

  beat_rec_t beat_write;
  beat_rec_t beat_rec;
  side_rec_t side_write;
  side_rec_t side_rec;
  retire_rec_t retire_write;
  retire_rec_t retire_rec;

  logic ring_full;
  logic [RING_W-1:0] head_index;
  logic [TIDX_W-1:0] take_tenant;
  logic [BEATS_W-1:0] seg_beats;
  logic [POS_W-1:0] data_pos;
  logic [POS_W-1:0] meta_pos;
  logic [POS_W-1:0] seg_pos;
  logic [POS_W-1:0] seg_end;
  logic [REL_W-1:0] seg_rel;
  logic [REL_W-1:0] stream_base;
  logic [BEATS_W-1:0] seg_lines;
  logic [5:0] seg_shift;
  logic seg_first;
  logic seg_pack;
  logic [BEATS_W-1:0] seg_touch;
  logic [1:0] seg_credit;
  logic pack_full;
  logic take_allowed;
  logic close_valid;
  logic close_needed;
  logic close_sent;
  logic close_ready;
  logic [VLINE_W-1:0] close_vline;
  logic pack_valid;
  logic pack_ready;
  logic [VLINE_W-1:0] pack_vline;
  logic [HDATA_W-1:0] pack_data;
  logic [RING_W-1:0] pack_slot;
  logic beat_first;
  logic beat_last;
  logic [CREDIT_W-1:0] pack_used;
  logic [REL_W-1:0] meta_base;
  logic [REL_W-1:0] region_base;
  logic [REL_W-1:0] region_lines;
  logic is_compare;
  logic is_list;
  logic to_media;
  logic [5:0] data_offset;
  logic [5:0] meta_offset;
  logic first_data;
  logic first_meta;
  logic take_seg;
  logic hrd_free;

  merge_t merge[2];
  logic [1:0] merge_open;
  logic [AGE_W-1:0] merge_age[2];
  logic kind;
  logic seg_here;
  logic block_read;
  logic side_read;
  logic can_merge;
  logic extend;
  logic [RING_W-1:0] stride;
  logic [1:0] merge_due;
  logic conflict;
  logic flush;
  logic flush_kind;
  logic push;
  hrd_req_t push_req;
  read_tag_t push_tag;
  logic [1:0] extend_kind;
  logic [1:0] open_kind;

  // Retire lists by tenant
  logic [NT-1:0] retire_valid;
  logic [RING_W-1:0] retire_head[NT];
  logic [RING_W-1:0] retire_tail[NT];
  logic link_write_en;
  logic [RING_W-1:0] link_write_slot;
  logic [RING_W-1:0] link_read;
  logic late_link_valid;
  logic [RING_W-1:0] late_link;
  logic [RING_W-1:0] retire_next;
  logic [NT-1:0] head_done_q;
  logic [NT-1:0] retired_q;
  logic [NT-1:0] retire_request;
  logic [TIDX_W-1:0] pick_tenant;
  logic pick_any;
  logic pick;
  logic stage_valid;
  logic [TIDX_W-1:0] stage_tenant;
  logic [RING_W-1:0] stage_slot;
  logic [NT-1:0] retire_grant;
  logic [TIDX_W-1:0] retire_tenant;
  logic retire_room;
  logic [RING_W-1:0] retire_slot;
  logic retire_last;
  status_t piece_status[NT];

  logic retire;
  logic retire_final;
  status_t final_status;
  logic evt_in_ready;
  logic free_in_ready;
  evt_entry_t evt_in;
  evt_entry_t evt_out;
  free_entry_t free_in;
  free_entry_t free_out;
  logic [1:0] evt_count;
  logic [1:0] free_fifo_count;

  read_tag_t in_tag;
  logic [RING_W-1:0] in_slot;
  logic in_take;
  hrd_beat_t arrived;
  logic arrived_valid;
  read_tag_t beat_tag;
  logic beat_take;
  logic beat_side;
  logic [RING_N-1:0] beat_member;
  logic [RING_W-1:0] beat_slot;
  logic [AXI_LEN_W-1:0] beat_line;
  logic [VLINE_W-1:0] beat_vline;
  logic [RING_W-1:0] commit_slot;
  logic [HDATA_W-1:0] land_data;
  logic xlate_ready;

  logic unpack_busy;
  logic [HDATA_W-1:0] unpack_data;
  logic [RING_W-1:0] unpack_slot;
  logic [RING_W-1:0] unpack_next;
  logic [COUNT_W-1:0] unpack_left;
  logic unpack_stride_two;
  logic [AXI_LEN_W:0] done_beats;

  assign head_index = ring_head[RING_W-1:0];
  assign ring_full = slot_busy[head_index];
  assign take_tenant = piece.tenant[TIDX_W-1:0];

  // Size the read and place it in its host region
  assign seg_beats = BEATS_W'((13'(seg.seg.addr[5:0]) + 13'(seg.seg.length) + 13'd63) >> 6);
  assign is_compare = (piece.op == POP_COMPARE) || (piece.op == POP_CAW);
  assign is_list = (piece.op == POP_LIST);
  assign to_media = (piece.op == POP_WRITE) || ((piece.op == POP_CAW) && seg.second);
  assign region_base = seg.second ? REL_W'(dmov_region_first(
      piece.op, piece.layout, REGION_WRITE
  )) << 3 : '0;
  assign region_lines = REL_W'(piece.layout.host_chunks) << 3;
  assign meta_base = piece.meta_packed ? (piece.lba_4k ? REL_W'(65) : REL_W'(9)) :
                                         REL_W'(piece.data_chunks) << 3;

  // Place the segment's bytes right after the bytes before it in the region
  assign seg_first = seg.is_meta ? first_meta : first_data;
  assign seg_pos = seg_first ? POS_W'(seg.seg.addr[5:0]) : (seg.is_meta ? meta_pos : data_pos);
  assign seg_end = seg_pos + POS_W'(seg.seg.length);
  assign seg_shift = seg_pos[5:0] - seg.seg.addr[5:0];
  assign stream_base = region_base + (seg.is_meta ? meta_base : REL_W'(0));
  // The first beat's line is kept one up here, because a beat may start a line before the
  // segment's first byte
  assign seg_rel = stream_base + REL_W'((seg_pos + POS_W'(64) - POS_W'(seg.seg.addr[5:0])) >> 6);

  // Count the lines whose first byte the segment holds
  always_comb begin
    if (seg_first) begin
      seg_lines = BEATS_W'(((seg_end - 1'b1) >> 6) - (seg_pos >> 6) + 1'b1);
    end else begin
      seg_lines = BEATS_W'(((seg_end + POS_W'(63)) >> 6) - ((seg_pos + POS_W'(63)) >> 6));
    end
  end

  // A read that shares a line with another read keeps up to three lines open in the packing
  // stage, its first, the one it is filling and its last. Reads take that many of the stage's
  // entries as credit, and one entry is left for the line that waits for the next segment.
  assign seg_pack = !seg.seg.err && !side_read && ((seg_shift != '0) ||
      (!seg_first && seg.seg.addr[5:0] != '0) || (!seg.seg.last && seg_end[5:0] != '0));
  assign seg_touch = BEATS_W'(((seg_end - 1'b1) >> 6) - (seg_pos >> 6) + 1'b1);
  assign seg_credit = (seg_touch > BEATS_W'(3)) ? 2'd3 : seg_touch[1:0];
  assign pack_full = (CREDIT_W + 1)'(pack_used) + (CREDIT_W + 1)'(seg_credit) >
      (CREDIT_W + 1)'(PACK_CREDITS);
  assign hrd_free = 1'b1;

  // Spot block reads that can share one host read with their neighbours
  assign seg_here = piece_valid && seg_valid;
  assign kind = seg.is_meta;
  assign block_read = !seg.is_meta && !seg.seg.err && (seg.seg.length == SEG_LEN_W'(BLOCK_BYTES)) &&
      (seg.seg.addr[5:0] == '0) && (seg_pos[5:0] == '0);
  assign side_read = seg.is_meta && !seg.seg.err && piece.meta_side;
  assign can_merge = block_read || side_read;
  assign stride = head_index - merge[kind].last;

  always_comb begin
    extend = merge_open[kind] && can_merge && (merge[kind].tenant == piece.tenant) &&
        (merge[kind].count_less != COUNT_W'(MERGE_MAX - 1));
    if (merge[kind].count_less == '0) begin
      extend = extend && (stride == RING_W'(1) || stride == RING_W'(2));
    end else begin
      extend = extend && (stride == (merge[kind].stride_two ? RING_W'(2) : RING_W'(1)));
    end
    if (kind) begin
      extend = extend && (seg.seg.addr[ADDR_W-1:6] == merge[kind].addr[ADDR_W-1:6]);
    end else begin
      extend = extend && (seg.seg.addr == merge[kind].next_addr) && (seg.seg.addr[11:0] != '0);
    end
  end

  // Issue a merge when it is full or its next piece is late, or when a segment can't extend it
  for (genvar index = 0; index < 2; index++) begin : g_due
    assign merge_due[index] = merge_open[index] &&
        ((merge[index].count_less == COUNT_W'(MERGE_MAX - 1)) ||
         (merge_age[index] >= AGE_W'(MERGE_WAIT)));
  end

  assign conflict = seg_here && !seg.seg.err && merge_open[kind] && !extend;
  assign flush = conflict || (merge_due != '0);
  assign flush_kind = conflict ? kind : merge_due[1];
  assign take_allowed = seg_here && !ring_full && !flush && (seg.seg.err || can_merge || hrd_free) &&
      !(seg_pack && pack_full);
  assign take_seg = take_allowed && (!close_needed || close_sent);
  assign push = (flush && hrd_free) || (take_seg && !seg.seg.err && !can_merge);
  assign seg_ready = take_seg;
  assign piece_ready = take_seg && seg.final_seg;
  assign extend_kind = {take_seg && extend && kind, take_seg && extend && !kind};
  assign open_kind = {
    take_seg && can_merge && !extend && kind, take_seg && can_merge && !extend && !kind
  };

  // Build the read from the merge or the segment
  always_comb begin
    push_tag = '0;
    push_req = '0;
    push_req.tenant = piece.tenant;
    push_req.addr = seg.seg.addr;
    push_req.len = AXI_LEN_W'(seg_beats - 1'b1);
    push_tag.first = head_index;
    if (flush) begin
      push_req.tenant = merge[flush_kind].tenant;
      push_req.addr = merge[flush_kind].addr;
      push_req.len = flush_kind ? '0 : AXI_LEN_W'({merge[flush_kind].count_less, 3'b111});
      push_tag.first = merge[flush_kind].first;
      push_tag.count_less = merge[flush_kind].count_less;
      push_tag.stride_two = merge[flush_kind].stride_two;
      push_tag.merged = !flush_kind;
      push_tag.side = flush_kind;
    end
    push_req.ctag = push_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pos   <= '0;
      meta_pos   <= '0;
      first_data <= 1'b1;
      first_meta <= 1'b1;
      ring_head  <= '0;
    end else begin
      // Step over a slot that is still busy, one a cycle, so a tenant whose reads wait for its
      // cap holds only its own slots. A merge can't span the gap, because its stride breaks.
      if (take_seg || ring_full) begin
        ring_head <= ring_head + 1'b1;
      end
      if (take_seg) begin
        if (seg.region_end) begin
          data_pos   <= '0;
          meta_pos   <= '0;
          first_data <= 1'b1;
          first_meta <= 1'b1;
        end else if (seg.is_meta) begin
          meta_pos   <= seg_end;
          first_meta <= 1'b0;
        end else begin
          data_pos   <= seg_end;
          first_data <= 1'b0;
        end
      end
    end
  end

  // Queue the read by tenant
  fxn_dmov_hrdq #(
      .CFG  (CFG),
      .REQ_T(hrd_req_t),
      .KEY_W(RING_W)
  ) u_hrdq (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .push_valid(push),
      .push_key(push_tag.first),
      .push_req(push_req),
      .out_valid(hrd_valid),
      .out_ready(hrd_ready),
      .out_req(hrd),
      .done_valid(beat_take && arrived.last),
      .done_tenant(beat_rec.tenant),
      .done_beats(done_beats)
  );

  always_ff @(posedge clk) begin
    if (take_seg) begin
      if (!seg.is_meta && first_data) begin
        data_offset <= seg.seg.addr[5:0];
      end
      if (seg.is_meta && first_meta) begin
        meta_offset <= seg.seg.addr[5:0];
      end
    end
  end

  // Track the open merges
  for (genvar index = 0; index < 2; index++) begin : g_merge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_open[index] <= 1'b0;
        merge_age[index]  <= '0;
      end else if (flush && hrd_free && flush_kind == 1'(index)) begin
        merge_open[index] <= 1'b0;
      end else if (open_kind[index]) begin
        merge_open[index] <= 1'b1;
        merge_age[index]  <= '0;
      end else if (extend_kind[index]) begin
        merge_age[index] <= '0;
      end else if (merge_open[index] && merge_age[index] != '1) begin
        merge_age[index] <= merge_age[index] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (open_kind[index]) begin
        merge[index].first <= head_index;
        merge[index].last <= head_index;
        merge[index].count_less <= '0;
        merge[index].stride_two <= 1'b0;
        merge[index].addr <= seg.seg.addr;
        merge[index].next_addr <= seg.seg.addr + ADDR_W'(BLOCK_BYTES);
        merge[index].tenant <= piece.tenant;
      end else if (extend_kind[index]) begin
        merge[index].last <= head_index;
        merge[index].count_less <= merge[index].count_less + 1'b1;
        merge[index].stride_two <= (stride == RING_W'(2));
        merge[index].next_addr <= merge[index].next_addr + ADDR_W'(BLOCK_BYTES);
      end
    end
  end

  // Record the landing layout of the region the media write sends
  assign landed_write_en  = take_seg && seg.region_end && to_media;
  assign landed_write_tag = piece.tag[TAG_AW-1:0];

  always_comb begin
    landed_write_data = '0;
    landed_write_data.vbase = piece.vbase + DMOV_VCHUNK_W'(REL_W'(region_base) >> 3);
    landed_write_data.chunks = piece.layout.host_chunks;
    landed_write_data.data_chunks = piece.data_chunks;
    landed_write_data.data_offset = (!seg.is_meta && first_data) ? seg.seg.addr[5:0] : data_offset;
    landed_write_data.meta_offset = (seg.is_meta && first_meta) ? seg.seg.addr[5:0] : meta_offset;
    landed_write_data.blocks = piece.blocks;
    landed_write_data.lba_4k = piece.lba_4k;
    landed_write_data.md8 = piece.md8;
    landed_write_data.extended = piece.extended;
    landed_write_data.has_meta = piece.has_meta;
    landed_write_data.meta_packed = piece.meta_packed;
    landed_write_data.side_meta = side_read;
    landed_write_data.tenant = piece.tenant;
  end

  // Record the compare region for the Compare engine
  assign cmp_write_en  = take_seg && seg.region_end && is_compare && !seg.second;
  assign cmp_write_tag = piece.tag[TAG_AW-1:0];

  always_comb begin
    cmp_write_data = '0;
    cmp_write_data.compare = landed_write_data;
    cmp_write_data.media_vbase = piece.vbase +
        DMOV_VCHUNK_W'(dmov_region_first(piece.op, piece.layout, REGION_MEDIA));
    cmp_write_data.media_chunks = piece.layout.media_chunks;
    cmp_write_data.caw = (piece.op == POP_CAW);
  end

  // Record where a host list landed for the engine that reads it
  assign list_record_en = take_seg && seg.region_end && is_list;
  assign list_record_tag = piece.tag[TAG_AW-1:0];
  assign list_record.vbase = piece.vbase;
  assign list_record.chunks = piece.chunks;
  assign list_record.offset = landed_write_data.data_offset;
  assign list_record.tenant = piece.tenant;
  assign list_record.slot = piece.slot;

  // Fill the slot's records
  assign beat_write.vline = {piece.vbase[VCHUNK_W-1:0], 3'b0} + VLINE_W'(seg_rel) - 1'b1;
  assign beat_write.beats = seg.seg.err ? '0 : (side_read ? BEATS_W'(1) : seg_beats);
  assign beat_write.shift = seg_shift;
  assign beat_write.hi = 6'(seg.seg.addr[5:0] + seg.seg.length[5:0] - 1'b1);
  assign beat_write.offset = seg.seg.addr[5:0];
  assign beat_write.first = seg_first;
  assign beat_write.last = seg.seg.last;
  assign beat_write.credit = seg_pack ? seg_credit : 2'd0;
  assign beat_write.tenant = piece.tenant;

  assign side_write.tag = piece.tag[TAG_AW-1:0];
  assign side_write.offset = seg.seg.addr[5:0];

  assign retire_write.status = seg.seg.status;
  assign retire_write.vbase = piece.vbase[VCHUNK_W-1:0];
  assign retire_write.chunks = piece.chunks;
  assign retire_write.tag = piece.tag;
  assign retire_write.tenant = piece.tenant;
  assign retire_write.seg_err = seg.seg.err;
  assign retire_write.final_seg = seg.final_seg;
  assign retire_write.compare = is_compare;
  assign retire_write.list = is_list;

  // Read the beat record as a beat enters the arrival register
  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH($bits(beat_rec_t))
  ) u_beat_rec (
      .clk(clk),
      .write_en(take_seg),
      .write_addr(head_index),
      .write_data(beat_write),
      .read_en(in_take),
      .read_addr(in_slot),
      .read_data(beat_rec)
  );

  // Read the side record one slot ahead of the unpacking
  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH($bits(side_rec_t))
  ) u_side_rec (
      .clk(clk),
      .write_en(take_seg),
      .write_addr(head_index),
      .write_data(side_write),
      .read_en((beat_take && beat_side) || (unpack_busy && unpack_left != '0)),
      .read_addr(unpack_busy ? unpack_next : beat_tag.first),
      .read_data(side_rec)
  );

  // Read the retire record as the slot enters the retire stage
  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH($bits(retire_rec_t))
  ) u_retire_rec (
      .clk(clk),
      .write_en(take_seg),
      .write_addr(head_index),
      .write_data(retire_write),
      .read_en(pick),
      .read_addr(retire_head[pick_tenant]),
      .read_data(retire_rec)
  );

  // Find the slot of each returned beat
  assign commit_slot = commit_side[RING_W-1:0];
  assign in_tag = read_tag_t'(hrd_beat.ctag);
  assign in_slot = in_tag.merged ?
      in_tag.first + (RING_W'(hrd_beat.beat[5:3]) << in_tag.stride_two) : in_tag.first;
  assign in_take = hrd_beat_valid && hrd_beat_ready;

  // Hold each beat for a cycle while its slot's record is read
  assign hrd_beat_ready = !arrived_valid || beat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_valid <= 1'b0;
    end else if (hrd_beat_ready) begin
      arrived_valid <= hrd_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      arrived <= hrd_beat;
      beat_slot <= in_slot;
    end
  end

  assign beat_tag = read_tag_t'(arrived.ctag);
  assign beat_side = beat_tag.side;
  assign beat_line = beat_tag.merged ? AXI_LEN_W'(arrived.beat[2:0]) : arrived.beat;
  assign beat_take = arrived_valid && (beat_side ? !unpack_busy : xlate_ready);

  // Size the read that a last beat ends
  always_comb begin
    if (beat_tag.merged) begin
      done_beats = (AXI_LEN_W + 1)'({beat_tag.count_less, 3'b111}) + 1'b1;
    end else if (beat_side) begin
      done_beats = (AXI_LEN_W + 1)'(1);
    end else begin
      done_beats = (AXI_LEN_W + 1)'(beat_rec.beats);
    end
  end

  always_comb begin
    for (int slot = 0; slot < RING_N; slot++) begin
      logic [RING_W-1:0] distance;
      distance = RING_W'(slot) - beat_tag.first;
      if (beat_tag.stride_two) begin
        beat_member[slot] = !distance[0] && ((distance >> 1) <= RING_W'(beat_tag.count_less));
      end else begin
        beat_member[slot] = distance <= RING_W'(beat_tag.count_less);
      end
    end
  end

  // Count down the lines each slot still waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_resp_err <= '0;
      slot_read_open <= '0;
      for (int slot = 0; slot < RING_N; slot++) begin
        slot_left[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < RING_N; slot++) begin
        if (take_seg && head_index == RING_W'(slot)) begin
          slot_left[slot] <= seg.seg.err ? '0 : (side_read ? BEATS_W'(1) : seg_lines);
          slot_resp_err[slot] <= 1'b0;
          slot_read_open[slot] <= !seg.seg.err && block_read;
        end else begin
          if ((commit_valid && commit_slot == RING_W'(slot)) ||
              (unpack_busy && unpack_slot == RING_W'(slot))) begin
            slot_left[slot] <= slot_left[slot] - 1'b1;
          end
          // Fail every piece a read serves on any error beat
          if (beat_take && beat_member[slot] && arrived.resp != AXI_RESP_OKAY) begin
            slot_resp_err[slot] <= 1'b1;
          end

          // Hold a merged block until the last beat of the whole read is in
          if (beat_take && !beat_side && arrived.last && beat_member[slot]) begin
            slot_read_open[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Pack each data beat into lines, closing the last line of a stream that an error cut short
  assign beat_vline = beat_rec.vline + VLINE_W'(beat_line);
  assign beat_first = (beat_line == '0);
  assign beat_last = (beat_line == AXI_LEN_W'(beat_rec.beats - 1'b1));
  assign close_needed = seg.seg.err && !seg_first && (seg_pos[5:0] != '0);
  assign close_valid = take_allowed && close_needed && !close_sent;
  assign close_vline = {piece.vbase[VCHUNK_W-1:0], 3'b0} +
      VLINE_W'(stream_base + REL_W'(seg_pos >> 6));

  fxn_dmov_hpack #(
      .VLINE_W(VLINE_W),
      .SIDE_W(RING_W),
      .NUM_ENTRY(PACK_ENTRIES)
  ) u_hpack (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arrived_valid && !beat_side),
      .in_ready(xlate_ready),
      .in_vline(beat_vline),
      .in_data(arrived.data),
      .in_shift(beat_rec.shift),
      .in_lo(beat_first ? beat_rec.offset : '0),
      .in_hi(beat_last ? beat_rec.hi : '1),
      .in_first(beat_first && beat_rec.first),
      .in_last(beat_last && beat_rec.last),
      .in_slot(beat_slot),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .close_vline(close_vline),
      .close_hi(seg_pos[5:0] - 1'b1),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_vline(pack_vline),
      .out_data(pack_data),
      .out_slot(pack_slot)
  );

  // Hold an error segment until its close is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_sent <= 1'b0;
    end else if (take_seg) begin
      close_sent <= 1'b0;
    end else if (close_valid && close_ready) begin
      close_sent <= 1'b1;
    end
  end

  // Count the packing credit in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_used <= '0;
    end else begin
      pack_used <= pack_used + ((take_seg && seg_pack) ? CREDIT_W'(seg_credit) : '0) -
          ((beat_take && !beat_side && arrived.last) ? CREDIT_W'(beat_rec.credit) : '0);
    end
  end

  fxn_dmov_xlate #(
      .T(logic [HDATA_W+RING_W-1:0]),
      .PCHUNK_W(PCHUNK_W)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .in_valid(pack_valid),
      .in_ready(pack_ready),
      .in_vline(pack_vline),
      .in_data({pack_data, pack_slot}),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_line(wr_line),
      .out_data({land_data, wr_side[RING_W-1:0]})
  );

  assign wr_data = land_data;
  assign wr_meta = '0;
  if (SIDE_W > RING_W) begin : g_side_pad
    assign wr_side[SIDE_W-1:RING_W] = '0;
  end

  // Hand out a metadata beat to its pieces one a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_busy <= 1'b0;
    end else if (beat_take && beat_side) begin
      unpack_busy <= 1'b1;
    end else if (unpack_busy && unpack_left == '0) begin
      unpack_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && beat_side) begin
      unpack_data <= arrived.data;
      unpack_slot <= beat_tag.first;
      unpack_left <= beat_tag.count_less;
      unpack_stride_two <= beat_tag.stride_two;
    end else if (unpack_busy) begin
      unpack_slot <= unpack_next;
      unpack_left <= unpack_left - 1'b1;
    end
  end

  assign side_write_en   = unpack_busy;
  assign unpack_next = unpack_slot + (unpack_stride_two ? RING_W'(2) : RING_W'(1));
  assign side_write_tag = side_rec.tag;
  assign side_write_data = META_W'(unpack_data >> {side_rec.offset, 3'b000});

  // Retire slots by tenant and report landed pieces
  // A merged block must not retire on its own beats alone, because an error response on a later
  // beat of the shared read still has to fail its piece.
  for (genvar slot = 0; slot < RING_N; slot++) begin : g_done
    assign slot_done[slot] = slot_busy[slot] && (slot_left[slot] == '0) &&
        !slot_read_open[slot];
  end

  // Register each tenant's head state
  // A tenant sits out while its head waits in the retire stage and in the cycle after it
  // retires, because its done bit still describes the slot it just retired.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q <= '0;
      retired_q   <= '0;
    end else begin
      for (int t = 0; t < NT; t++) begin
        head_done_q[t] <= retire_valid[t] && slot_done[retire_head[t]];
        retired_q[t]   <= retire && retire_tenant == TIDX_W'(t);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      retire_request[t] = head_done_q[t] && !retired_q[t] && retire_valid[t] &&
          !(stage_valid && stage_tenant == TIDX_W'(t));
    end
  end

  fxn_lib_rr_arb #(
      .N(NT)
  ) u_retire_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(retire_request),
      .advance(pick),
      .grant(retire_grant),
      .grant_index(pick_tenant),
      .grant_valid(pick_any)
  );

  // Hold the picked head for a cycle, so the landing outputs start at a register
  assign pick = pick_any && (!stage_valid || retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_tenant <= '0;
      stage_slot   <= '0;
    end else if (pick) begin
      stage_valid  <= 1'b1;
      stage_tenant <= pick_tenant;
      stage_slot   <= retire_head[pick_tenant];
    end else if (retire) begin
      stage_valid <= 1'b0;
    end
  end

  // Retire the staged slot once a final slot has room for its event and free range
  assign retire_tenant = stage_tenant;
  assign retire_slot = stage_slot;
  assign retire_room = !retire_rec.final_seg ||
      (evt_in_ready && free_in_ready && (!retire_rec.list || list_landed_room));
  assign retire = stage_valid && retire_room;
  assign retire_last = retire_slot == retire_tail[retire_tenant];
  assign retire_final = retire && retire_rec.final_seg;

  always_comb begin
    final_status = piece_status[retire_tenant];
    if (piece_status[retire_tenant] == STATUS_SUCCESS) begin
      if (retire_rec.seg_err) begin
        final_status = retire_rec.status;
      end else if (slot_resp_err[retire_slot]) begin
        final_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
      end
    end
  end

  // Link each taken slot behind its tenant's last and unlink retired heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= '0;
      slot_busy <= '0;
      for (int t = 0; t < NT; t++) begin
        retire_head[t]  <= '0;
        retire_tail[t]  <= '0;
        piece_status[t] <= STATUS_SUCCESS;
      end
    end else begin
      if (retire) begin
        slot_busy[retire_slot] <= 1'b0;
        piece_status[retire_tenant] <= retire_final ? STATUS_SUCCESS : final_status;
      end
      if (take_seg) begin
        slot_busy[head_index] <= 1'b1;
      end
      for (int t = 0; t < NT; t++) begin
        logic popped;
        logic pushed;
        popped = retire && retire_tenant == TIDX_W'(t);
        pushed = take_seg && take_tenant == TIDX_W'(t);
        if (popped && retire_last) begin
          retire_valid[t] <= pushed;
        end else if (pushed) begin
          retire_valid[t] <= 1'b1;
        end
        if (pushed && !(retire_valid[t] && !(popped && retire_last))) begin
          retire_head[t] <= head_index;
        end else if (popped && !retire_last) begin
          retire_head[t] <= retire_next;
        end
        if (pushed) begin
          retire_tail[t] <= head_index;
        end
      end
    end
  end

  // Keep the links in RAM, read with the retire record
  assign link_write_en = take_seg && retire_valid[take_tenant] &&
      !(retire && retire_last && retire_tenant == take_tenant);
  assign link_write_slot = retire_tail[take_tenant];

  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH(RING_W)
  ) u_retire_link (
      .clk(clk),
      .write_en(link_write_en),
      .write_addr(link_write_slot),
      .write_data(head_index),
      .read_en(pick),
      .read_addr(retire_head[pick_tenant]),
      .read_data(link_read)
  );

  // Catch a link written to the staged slot at or after its read, since the slot was its
  // tenant's last when picked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_link_valid <= 1'b0;
      late_link <= '0;
    end else if (pick) begin
      late_link_valid <= link_write_en && (link_write_slot == retire_head[pick_tenant]);
      late_link <= head_index;
    end else if (stage_valid && link_write_en && (link_write_slot == stage_slot)) begin
      late_link_valid <= 1'b1;
      late_link <= head_index;
    end
  end

  assign retire_next = late_link_valid ? late_link : link_read;

  assign evt_in.tag = retire_rec.tag;
  assign evt_in.kind = PEV_WR_LANDED;
  assign evt_in.status = final_status;

  fxn_lib_fifo #(
      .T(evt_entry_t),
      .DEPTH(2)
  ) u_evt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retire_final),
      .in_ready(evt_in_ready),
      .in_data(evt_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt_out),
      .count(evt_count)
  );

  assign evt.tag = evt_out.tag;
  assign evt.kind = evt_out.kind;
  assign evt.status = evt_out.status;
  assign evt.blk = '0;

  // Tell the Compare engine that the host regions are in
  assign cmp_landed_en = retire_final && retire_rec.compare;
  assign cmp_landed_tag = retire_rec.tag[TAG_AW-1:0];
  assign cmp_landed_status = final_status;

  // Tell the list's engine that its lines are in, or that the list failed
  assign list_landed_en = retire_final && retire_rec.list;
  assign list_landed_tag = retire_rec.tag[TAG_AW-1:0];
  assign list_landed_status = final_status;

  // Hand back the chunks of a failed piece at once, except a compare piece whose media blocks may
  // still be landing, and a list, which its engine ends
  assign free_in.start = retire_rec.vbase;
  assign free_in.count = retire_rec.chunks;
  assign free_in.tenant = retire_rec.tenant;

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(2)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retire_final && (final_status != STATUS_SUCCESS) && !retire_rec.compare &&
                !retire_rec.list),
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
  assign unused_status = ^{seg_rel, seg.meta_follows, piece.slot, piece.second_slot, commit_side, evt_count,
                          free_fifo_count,
                          beat_tag.spare, in_tag.spare, in_tag.count_less, in_tag.side,
                          retire_grant};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      take_seg && !seg.seg.err |-> (13'(seg.seg.addr[11:0]) + 13'(seg.seg.length)) <= 13'(HOST_PAGE_BYTES))
  else $error("fxn_dmov_hin: segment crosses a host page");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && !seg.seg.err |-> seg.seg.length != '0)
  else $error("fxn_dmov_hin: empty segment");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && !seg.seg.err && !side_read |->
      stream_base - region_base + REL_W'((seg_end + POS_W'(63)) >> 6) <= region_lines)
  else $error("fxn_dmov_hin: segment lands past its host region");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && side_read |->
      (seg.seg.length == SEG_LEN_W'(8)) && (seg.seg.addr[5:0] <= 6'd56))
  else $error("fxn_dmov_hin: metadata sized for the side table does not fit one line");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && seg.final_seg |-> seg.region_end)
  else $error("fxn_dmov_hin: piece ends inside a region");
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid && !hrd_ready |=> hrd_valid && $stable(
      hrd
  ))
  else $error("fxn_dmov_hin: host read changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> slot_left[commit_slot] != '0)
  else $error("fxn_dmov_hin: more beats landed than requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take && !beat_side |-> beat_line < AXI_LEN_W'(beat_rec.beats))
  else $error("fxn_dmov_hin: beat outside its read");
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && beat_side |-> arrived.last)
  else $error("fxn_dmov_hin: metadata read longer than one beat");
  assert property (@(posedge clk) disable iff (!rst_n) unpack_busy |-> slot_left[unpack_slot] == BEATS_W'(1))
  else $error("fxn_dmov_hin: metadata landed twice");
  // Count the cycles in which a tenant's retirable head waits
  int unsigned retire_wait[NT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        retire_wait[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        if (!retire_request[t] || (pick && pick_tenant == TIDX_W'(t))) begin
          retire_wait[t] <= 0;
        end else if (evt_in_ready && free_in_ready && list_landed_room) begin
          retire_wait[t] <= retire_wait[t] + 1;
        end
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_retire_progress
    assert property (@(posedge clk) disable iff (!rst_n) retire_wait[t] < 2 * NT)
    else $error("fxn_dmov_hin: tenant %0d ready to retire and passed over %0d times", t, 2 * NT);
  end

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |->
                   retire_valid[stage_tenant] && retire_head[stage_tenant] == stage_slot)
  else $error("fxn_dmov_hin: staged slot is not its tenant's head");
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> slot_done[retire_slot])
  else $error("fxn_dmov_hin: slot retired before its lines landed");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg |-> !slot_busy[head_index])
  else $error("fxn_dmov_hin: segment taken into a busy slot");
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick |-> !(take_seg && (head_index == retire_head[pick_tenant])))
  else $error("fxn_dmov_hin: retire record read in the cycle its slot is written");
  assert property (@(posedge clk) disable iff (!rst_n) retire |->
                   retire_rec.tenant[TIDX_W-1:0] == retire_tenant)
  else $error("fxn_dmov_hin: slot retired from another tenant's list");
`endif

endmodule
