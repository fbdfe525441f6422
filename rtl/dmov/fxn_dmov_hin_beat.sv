// Host-in beat arrival and unpacking

module fxn_dmov_hin_beat
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SIDE_W = $clog2(DMOV_LAND_SLOTS),
    parameter int unsigned PACK_ENTRIES = 16,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned VLINE_W = VCHUNK_W + 3,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag),
    localparam int unsigned RING_W = DMOV_SLOT_W,
    localparam int unsigned RING_N = 2 ** RING_W,
    localparam int unsigned BEATS_W = 7
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Segment taken into a slot
    input  logic                     take_seg,
    input  logic      [  RING_W-1:0] take_slot,
    input  tenant_t                  take_tenant,
    input  logic      [  TAG_AW-1:0] take_tag,
    input  logic      [ VLINE_W-1:0] take_vline,
    input  logic      [ BEATS_W-1:0] take_beats,
    input  logic      [ BEATS_W-1:0] take_lines,
    input  logic      [         5:0] take_shift,
    input  logic      [         5:0] take_hi,
    input  logic      [         5:0] take_offset,
    input  logic                     take_first,
    input  logic                     take_last,
    input  logic      [         1:0] take_credit,
    input  logic                     take_read_open,
    // Host read beats
    input  logic                     hrd_beat_valid,
    output logic                     hrd_beat_ready,
    input  hrd_beat_t                hrd_beat,
    // Last beat of a read taken
    output logic                     done_valid,
    output logic                     done_side,
    output tenant_t                  done_tenant,
    output logic      [ AXI_LEN_W:0] done_beats,
    output logic      [         1:0] done_credit,
    // Last line of a stream that an error cut short
    input  logic                     close_valid,
    output logic                     close_ready,
    input  logic      [ VLINE_W-1:0] close_vline,
    input  logic      [         5:0] close_hi,
    // Chunk map
    input  logic                     map_write_en,
    input  logic      [VCHUNK_W-1:0] map_write_addr,
    input  logic      [PCHUNK_W-1:0] map_write_data,
    input  logic      [VCHUNK_W-1:0] map_tail,
    input  logic      [  VCHUNK_W:0] map_filled,
    // Buffer write port
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic      [ LINE_AW-1:0] wr_line,
    output logic      [ HDATA_W-1:0] wr_data,
    output logic      [  META_W-1:0] wr_meta,
    output logic      [  SIDE_W-1:0] wr_side,
    input  logic                     commit_valid,
    input  logic      [  SIDE_W-1:0] commit_side,
    // Side metadata words
    output logic                     side_write_en,
    output logic      [  TAG_AW-1:0] side_write_tag,
    output logic      [  META_W-1:0] side_write_data,
    // Slots whose lines have all landed, and slots that saw an error beat
    output logic      [  RING_N-1:0] slot_landed,
    output logic      [  RING_N-1:0] slot_resp_err
);

  localparam int unsigned COUNT_W = DMOV_MERGE_W;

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

  beat_rec_t beat_write;
  beat_rec_t beat_rec;
  side_rec_t side_write;
  side_rec_t side_rec;

  logic [BEATS_W-1:0] slot_left[RING_N];
  logic [RING_N-1:0] slot_read_open;

  logic pack_valid;
  logic pack_ready;
  logic [VLINE_W-1:0] pack_vline;
  logic [HDATA_W-1:0] pack_data;
  logic [RING_W-1:0] pack_slot;
  logic beat_first;
  logic beat_last;

  dmov_read_tag_t in_tag;
  logic [RING_W-1:0] in_slot;
  logic in_take;
  hrd_beat_t arrived;
  logic arrived_valid;
  dmov_read_tag_t beat_tag;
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

  // Fill the slot's records
  assign beat_write.vline = take_vline;
  assign beat_write.beats = take_beats;
  assign beat_write.shift = take_shift;
  assign beat_write.hi = take_hi;
  assign beat_write.offset = take_offset;
  assign beat_write.first = take_first;
  assign beat_write.last = take_last;
  assign beat_write.credit = take_credit;
  assign beat_write.tenant = take_tenant;

  assign side_write.tag = take_tag;
  assign side_write.offset = take_offset;

  // Read the beat record as a beat enters the arrival register
  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH($bits(beat_rec_t))
  ) u_beat_rec (
      .clk(clk),
      .write_en(take_seg),
      .write_addr(take_slot),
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
      .write_addr(take_slot),
      .write_data(side_write),
      .read_en((beat_take && beat_side) || (unpack_busy && unpack_left != '0)),
      .read_addr(unpack_busy ? unpack_next : beat_tag.first),
      .read_data(side_rec)
  );

  // Find the slot of each returned beat
  assign commit_slot = commit_side[RING_W-1:0];
  assign in_tag = dmov_read_tag_t'(hrd_beat.ctag);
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
      arrived   <= hrd_beat;
      beat_slot <= in_slot;
    end
  end

  assign beat_tag  = dmov_read_tag_t'(arrived.ctag);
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

  assign done_valid  = beat_take && arrived.last;
  assign done_side   = beat_side;
  assign done_tenant = beat_rec.tenant;
  assign done_credit = beat_rec.credit;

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
      slot_resp_err  <= '0;
      slot_read_open <= '0;
      for (int slot = 0; slot < RING_N; slot++) begin
        slot_left[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < RING_N; slot++) begin
        if (take_seg && take_slot == RING_W'(slot)) begin
          slot_left[slot] <= take_lines;
          slot_resp_err[slot] <= 1'b0;
          slot_read_open[slot] <= take_read_open;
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

  // A merged block must not retire on its own beats alone, because an error response on a later
  // beat of the shared read still has to fail its piece.
  for (genvar slot = 0; slot < RING_N; slot++) begin : g_landed
    assign slot_landed[slot] = (slot_left[slot] == '0) && !slot_read_open[slot];
  end

  // Pack each data beat into lines, closing the last line of a stream that an error cut short
  assign beat_vline = beat_rec.vline + VLINE_W'(beat_line);
  assign beat_first = (beat_line == '0);
  assign beat_last  = (beat_line == AXI_LEN_W'(beat_rec.beats - 1'b1));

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
      .close_hi(close_hi),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_vline(pack_vline),
      .out_data(pack_data),
      .out_slot(pack_slot)
  );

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

  assign side_write_en = unpack_busy;
  assign unpack_next = unpack_slot + (unpack_stride_two ? RING_W'(2) : RING_W'(1));
  assign side_write_tag = side_rec.tag;
  assign side_write_data = META_W'(unpack_data >> {side_rec.offset, 3'b000});

  logic unused_status;
  assign unused_status = ^{commit_side, beat_tag.spare, in_tag.spare, in_tag.count_less, in_tag.side};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> slot_left[commit_slot] != '0)
  else $error("fxn_dmov_hin_beat: more beats landed than requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take && !beat_side |-> beat_line < AXI_LEN_W'(beat_rec.beats))
  else $error("fxn_dmov_hin_beat: beat outside its read");
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && beat_side |-> arrived.last)
  else $error("fxn_dmov_hin_beat: metadata read longer than one beat");
  assert property (@(posedge clk) disable iff (!rst_n) unpack_busy |-> slot_left[unpack_slot] == BEATS_W'(1))
  else $error("fxn_dmov_hin_beat: metadata landed twice");
`endif

endmodule
