// Host-in read issue and merging

module fxn_dmov_hin_read
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned PACK_ENTRIES = 16,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned VLINE_W = VCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag),
    localparam int unsigned RING_W = DMOV_SLOT_W,
    localparam int unsigned BEATS_W = 7
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tenant_cfg_t                          tenant_cfg       [CFG.num_tenant],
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
    // Last beat of a read taken
    input  logic                                 done_valid,
    input  logic                                 done_side,
    input  tenant_t                              done_tenant,
    input  logic             [      AXI_LEN_W:0] done_beats,
    input  logic             [              1:0] done_credit,
    // Segment taken into the slot at the ring head
    input  logic                                 ring_full,
    output logic                                 take_seg,
    output logic             [       RING_W-1:0] take_slot,
    output tenant_t                              take_tenant,
    output tag_t                                 take_tag,
    // Fields the beats of the slot's read are landed by
    output logic             [      VLINE_W-1:0] take_vline,
    output logic             [      BEATS_W-1:0] take_beats,
    output logic             [      BEATS_W-1:0] take_lines,
    output logic             [              5:0] take_shift,
    output logic             [              5:0] take_hi,
    output logic             [              5:0] take_offset,
    output logic                                 take_first,
    output logic                                 take_last,
    output logic             [              1:0] take_credit,
    output logic                                 take_read_open,
    // Fields the slot retires with
    output status_t                              take_status,
    output logic             [     VCHUNK_W-1:0] take_vbase,
    output logic             [DMOV_NCHUNK_W-1:0] take_chunks,
    output logic                                 take_seg_err,
    output logic                                 take_final_seg,
    output logic                                 take_compare,
    output logic                                 take_list,
    // Last line of a stream that an error cut short
    output logic                                 close_valid,
    input  logic                                 close_ready,
    output logic             [      VLINE_W-1:0] close_vline,
    output logic             [              5:0] close_hi,
    // Landing records
    output logic                                 landed_write_en,
    output logic             [       TAG_AW-1:0] landed_write_tag,
    output dmov_landed_t                         landed_write_data,
    output logic                                 cmp_write_en,
    output logic             [       TAG_AW-1:0] cmp_write_tag,
    output dmov_cmp_landed_t                     cmp_write_data,
    output logic                                 list_record_en,
    output logic             [       TAG_AW-1:0] list_record_tag,
    output dmov_list_rec_t                       list_record
);

  localparam int unsigned REL_W = 12;
  localparam int unsigned MERGE_MAX = 8;
  localparam int unsigned COUNT_W = DMOV_MERGE_W;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned MERGE_WAIT = 12;
  localparam int unsigned BLOCK_BYTES = 512;
  localparam int unsigned POS_W = REL_W + 6;
  localparam int unsigned PACK_CREDITS = PACK_ENTRIES - 1;
  localparam int unsigned CREDIT_W = $clog2(PACK_CREDITS + 1);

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
  logic [RING_W-1:0] head_index;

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
  logic close_needed;
  logic close_sent;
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
  dmov_read_tag_t push_tag;
  logic [1:0] extend_kind;
  logic [1:0] open_kind;

  assign head_index = ring_head[RING_W-1:0];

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
      .done_valid(done_valid),
      .done_tenant(done_tenant),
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

  // Hand the slot's fields to the landing and retire stages
  assign take_slot = head_index;
  assign take_tenant = piece.tenant;
  assign take_tag = piece.tag;

  assign take_vline = {piece.vbase[VCHUNK_W-1:0], 3'b0} + VLINE_W'(seg_rel) - 1'b1;
  assign take_beats = seg.seg.err ? '0 : (side_read ? BEATS_W'(1) : seg_beats);
  assign take_lines = seg.seg.err ? '0 : (side_read ? BEATS_W'(1) : seg_lines);
  assign take_shift = seg_shift;
  assign take_hi = 6'(seg.seg.addr[5:0] + seg.seg.length[5:0] - 1'b1);
  assign take_offset = seg.seg.addr[5:0];
  assign take_first = seg_first;
  assign take_last = seg.seg.last;
  assign take_credit = seg_pack ? seg_credit : 2'd0;
  assign take_read_open = !seg.seg.err && block_read;

  assign take_status = seg.seg.status;
  assign take_vbase = piece.vbase[VCHUNK_W-1:0];
  assign take_chunks = piece.chunks;
  assign take_seg_err = seg.seg.err;
  assign take_final_seg = seg.final_seg;
  assign take_compare = is_compare;
  assign take_list = is_list;

  // Close the last line of a stream that an error cut short
  assign close_needed = seg.seg.err && !seg_first && (seg_pos[5:0] != '0);
  assign close_valid = take_allowed && close_needed && !close_sent;
  assign close_vline = {piece.vbase[VCHUNK_W-1:0], 3'b0} +
      VLINE_W'(stream_base + REL_W'(seg_pos >> 6));
  assign close_hi = seg_pos[5:0] - 1'b1;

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
          ((done_valid && !done_side) ? CREDIT_W'(done_credit) : '0);
    end
  end

  logic unused_status;
  assign unused_status = ^{seg_rel, seg.meta_follows, piece.slot, piece.second_slot};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      take_seg && !seg.seg.err |-> (13'(seg.seg.addr[11:0]) + 13'(seg.seg.length)) <= 13'(HOST_PAGE_BYTES))
  else $error("fxn_dmov_hin_read: segment crosses a host page");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && !seg.seg.err |-> seg.seg.length != '0)
  else $error("fxn_dmov_hin_read: empty segment");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && !seg.seg.err && !side_read |->
      stream_base - region_base + REL_W'((seg_end + POS_W'(63)) >> 6) <= region_lines)
  else $error("fxn_dmov_hin_read: segment lands past its host region");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && side_read |->
      (seg.seg.length == SEG_LEN_W'(8)) && (seg.seg.addr[5:0] <= 6'd56))
  else $error("fxn_dmov_hin_read: metadata sized for the side table does not fit one line");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && seg.final_seg |-> seg.region_end)
  else $error("fxn_dmov_hin_read: piece ends inside a region");
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid && !hrd_ready |=> hrd_valid && $stable(
      hrd
  ))
  else $error("fxn_dmov_hin_read: host read changed under backpressure");
`endif

endmodule
