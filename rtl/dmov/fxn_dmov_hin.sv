// Host read landing for write pieces

module fxn_dmov_hin
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SIDE_W = 8,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Write pieces and their segments
    input  logic                             piece_valid,
    output logic                             piece_ready,
    input  dmov_piece_t                      piece,
    input  logic                             seg_valid,
    output logic                             seg_ready,
    input  dmov_seg_t                        seg,
    // Host reads
    output logic                             hrd_valid,
    input  logic                             hrd_ready,
    output hrd_req_t                         hrd,
    input  logic                             hrd_beat_valid,
    output logic                             hrd_beat_ready,
    input  hrd_beat_t                        hrd_beat,
    // Chunk map
    input  logic                             map_write_en,
    input  logic         [     VCHUNK_W-1:0] map_write_addr,
    input  logic         [     PCHUNK_W-1:0] map_write_data,
    input  logic         [     VCHUNK_W-1:0] map_tail,
    input  logic         [       VCHUNK_W:0] map_filled,
    // Buffer write port
    output logic                             wr_valid,
    input  logic                             wr_ready,
    output logic         [      LINE_AW-1:0] wr_line,
    output logic         [      HDATA_W-1:0] wr_data,
    output logic         [       META_W-1:0] wr_meta,
    output logic         [       SIDE_W-1:0] wr_side,
    input  logic                             commit_valid,
    input  logic         [       SIDE_W-1:0] commit_side,
    // Landed pieces
    output logic                             landed_write_en,
    output logic         [       TAG_AW-1:0] landed_write_tag,
    output dmov_landed_t                     landed_write_data,
    output logic                             evt_valid,
    input  logic                             evt_ready,
    output piece_evt_t                       evt,
    output logic                             free_valid,
    input  logic                             free_ready,
    output logic         [     VCHUNK_W-1:0] free_start,
    output logic         [DMOV_NCHUNK_W-1:0] free_count,
    output logic         [     TENANT_W-1:0] free_tenant
);

  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned RING_W = 6;
  localparam int unsigned RING_N = 2 ** RING_W;
  localparam int unsigned BEATS_W = 7;
  localparam int unsigned REL_W = 12;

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

  // Read slots in issue order
  logic [RING_W:0] ring_head;
  logic [RING_W:0] ring_tail;
  logic [VLINE_W-1:0] slot_vline[RING_N];
  logic [BEATS_W-1:0] slot_beats[RING_N];
  logic [BEATS_W-1:0] slot_landed[RING_N];
  logic [RING_N-1:0] slot_seg_err;
  logic [RING_N-1:0] slot_resp_err;
  logic [RING_N-1:0] slot_final;
  status_t slot_status[RING_N];
  tag_t slot_tag[RING_N];
  logic [VCHUNK_W-1:0] slot_vbase[RING_N];
  logic [DMOV_NCHUNK_W-1:0] slot_chunks[RING_N];
  tenant_t slot_tenant[RING_N];

  logic ring_full;
  logic [RING_W-1:0] head_index;
  logic [RING_W-1:0] tail_index;
  logic [BEATS_W-1:0] seg_beats;
  logic [REL_W-1:0] data_line;
  logic [REL_W-1:0] meta_line;
  logic [REL_W-1:0] seg_rel;
  logic [5:0] data_offset;
  logic [5:0] meta_offset;
  logic first_data;
  logic first_meta;
  logic take_seg;
  logic hrd_free;

  logic retire;
  logic retire_final;
  status_t piece_status;
  status_t final_status;
  logic evt_in_ready;
  logic free_in_ready;
  evt_entry_t evt_in;
  evt_entry_t evt_out;
  free_entry_t free_in;
  free_entry_t free_out;
  logic [1:0] evt_count;
  logic [1:0] free_fifo_count;

  logic [RING_W-1:0] beat_slot;
  logic [VLINE_W-1:0] beat_vline;
  logic [RING_W-1:0] commit_slot;
  logic [HDATA_W-1:0] land_data;

  assign head_index = ring_head[RING_W-1:0];
  assign tail_index = ring_tail[RING_W-1:0];
  assign ring_full = (ring_head - ring_tail) == (RING_W + 1)'(RING_N);

  // Size the read and place it in the landing area
  assign seg_beats = BEATS_W'((13'(seg.seg.addr[5:0]) + 13'(seg.seg.length) + 13'd63) >> 6);
  assign seg_rel = seg.is_meta ? (REL_W'(piece.data_chunks) << 3) + meta_line : data_line;
  assign hrd_free = !hrd_valid || hrd_ready;
  assign take_seg = piece_valid && seg_valid && !ring_full && (seg.seg.err || hrd_free);
  assign seg_ready = take_seg;
  assign piece_ready = take_seg && seg.final_seg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_valid  <= 1'b0;
      data_line  <= '0;
      meta_line  <= '0;
      first_data <= 1'b1;
      first_meta <= 1'b1;
      ring_head  <= '0;
    end else begin
      if (hrd_ready) begin
        hrd_valid <= 1'b0;
      end
      if (take_seg) begin
        ring_head <= ring_head + 1'b1;
        if (!seg.seg.err) begin
          hrd_valid <= 1'b1;
        end
        if (seg.final_seg) begin
          data_line  <= '0;
          meta_line  <= '0;
          first_data <= 1'b1;
          first_meta <= 1'b1;
        end else if (seg.is_meta) begin
          meta_line  <= meta_line + REL_W'(seg_beats);
          first_meta <= 1'b0;
        end else begin
          data_line  <= data_line + REL_W'(seg_beats);
          first_data <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && !seg.seg.err) begin
      hrd.addr <= seg.seg.addr;
      hrd.len <= AXI_LEN_W'(seg_beats - 1'b1);
      hrd.tenant <= piece.tenant;
      hrd.ctag <= CTAG_W'(head_index);
    end
    if (take_seg) begin
      if (!seg.is_meta && first_data) begin
        data_offset <= seg.seg.addr[5:0];
      end
      if (seg.is_meta && first_meta) begin
        meta_offset <= seg.seg.addr[5:0];
      end
    end
  end

  // Record the landing layout for the media write
  assign landed_write_en  = take_seg && seg.final_seg;
  assign landed_write_tag = piece.tag[TAG_AW-1:0];

  always_comb begin
    landed_write_data = '0;
    landed_write_data.vbase = piece.vbase;
    landed_write_data.chunks = piece.chunks;
    landed_write_data.data_chunks = piece.data_chunks;
    landed_write_data.data_offset = (!seg.is_meta && first_data) ? seg.seg.addr[5:0] : data_offset;
    landed_write_data.meta_offset = (seg.is_meta && first_meta) ? seg.seg.addr[5:0] : meta_offset;
    landed_write_data.blocks = piece.blocks;
    landed_write_data.lba_4k = piece.lba_4k;
    landed_write_data.md8 = piece.md8;
    landed_write_data.extended = piece.extended;
    landed_write_data.has_meta = piece.has_meta;
    landed_write_data.tenant = piece.tenant;
  end

  // Fill the slot
  always_ff @(posedge clk) begin
    if (take_seg) begin
      slot_vline[head_index] <= {piece.vbase[VCHUNK_W-1:0], 3'b0} + VLINE_W'(seg_rel);
      slot_beats[head_index] <= seg.seg.err ? '0 : seg_beats;
      slot_status[head_index] <= seg.seg.status;
      slot_tag[head_index] <= piece.tag;
      slot_vbase[head_index] <= piece.vbase[VCHUNK_W-1:0];
      slot_chunks[head_index] <= piece.chunks;
      slot_tenant[head_index] <= piece.tenant;
    end
  end

  assign commit_slot = commit_side[RING_W-1:0];
  assign beat_slot   = hrd_beat.ctag[RING_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_seg_err <= '0;
      slot_resp_err <= '0;
      slot_final <= '0;
      for (int slot = 0; slot < RING_N; slot++) begin
        slot_landed[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < RING_N; slot++) begin
        if (take_seg && head_index == RING_W'(slot)) begin
          slot_landed[slot] <= '0;
          slot_seg_err[slot] <= seg.seg.err;
          slot_resp_err[slot] <= 1'b0;
          slot_final[slot] <= seg.final_seg;
        end else begin
          if (commit_valid && commit_slot == RING_W'(slot)) begin
            slot_landed[slot] <= slot_landed[slot] + 1'b1;
          end
          if (hrd_beat_valid && hrd_beat_ready && beat_slot == RING_W'(slot) &&
              hrd_beat.resp != AXI_RESP_OKAY) begin
            slot_resp_err[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Land each beat at its line
  assign beat_vline = slot_vline[beat_slot] + VLINE_W'(hrd_beat.beat);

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
      .in_valid(hrd_beat_valid),
      .in_ready(hrd_beat_ready),
      .in_vline(beat_vline),
      .in_data({hrd_beat.data, beat_slot}),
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

  // Retire slots in order and report landed pieces
  assign retire = (ring_tail != ring_head) &&
      (slot_landed[tail_index] == slot_beats[tail_index]) &&
      (!slot_final[tail_index] || (evt_in_ready && free_in_ready));
  assign retire_final = retire && slot_final[tail_index];

  always_comb begin
    final_status = piece_status;
    if (piece_status == STATUS_SUCCESS) begin
      if (slot_seg_err[tail_index]) begin
        final_status = slot_status[tail_index];
      end else if (slot_resp_err[tail_index]) begin
        final_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail <= '0;
      piece_status <= STATUS_SUCCESS;
    end else if (retire) begin
      ring_tail <= ring_tail + 1'b1;
      piece_status <= retire_final ? STATUS_SUCCESS : final_status;
    end
  end

  assign evt_in.tag = slot_tag[tail_index];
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

  // Hand back the chunks of a failed piece at once
  assign free_in.start = slot_vbase[tail_index];
  assign free_in.count = slot_chunks[tail_index];
  assign free_in.tenant = slot_tenant[tail_index];

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(2)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retire_final && (final_status != STATUS_SUCCESS)),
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
  assign unused_status = ^{seg_rel, piece.slot, hrd_beat.last, commit_side, evt_count, free_fifo_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      take_seg && !seg.seg.err |-> (13'(seg.seg.addr[11:0]) + 13'(seg.seg.length)) <= 13'(HOST_PAGE_BYTES))
  else $error("fxn_dmov_hin: segment crosses a host page");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg && !seg.seg.err |-> seg.seg.length != '0)
  else $error("fxn_dmov_hin: empty segment");
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid && !hrd_ready |=> hrd_valid && $stable(
      hrd
  ))
  else $error("fxn_dmov_hin: host read changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> slot_landed[commit_slot] < slot_beats[commit_slot])
  else $error("fxn_dmov_hin: more beats landed than requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrd_beat_valid && hrd_beat_ready |-> hrd_beat.beat < AXI_LEN_W'(slot_beats[beat_slot]))
  else $error("fxn_dmov_hin: beat outside its read");
`endif

endmodule
