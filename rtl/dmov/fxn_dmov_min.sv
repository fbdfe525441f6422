// Media read landing

module fxn_dmov_min
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SIDE_W = 8,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Read pieces as they are granted
    input  logic                     table_write_en,
    input  logic      [  TAG_AW-1:0] table_write_tag,
    input  logic      [VCHUNK_W-1:0] table_write_vbase,
    input  logic                     table_write_lba_4k,
    // Media read beats
    input  logic                     mbeat_valid,
    output logic                     mbeat_ready,
    input  med_beat_t                mbeat,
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
    output logic      [  SIDE_W-1:0] wr_side
);

  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned TABLE_W = VCHUNK_W + 1;
  localparam int unsigned BEAT_W = 6;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0]  meta;
    logic               last;
    logic               err;
  } land_t;

  logic stage_valid;
  logic stage_advance;
  logic accept;
  logic [NLB_W-1:0] stage_block;
  logic [BEAT_W-1:0] stage_beat;
  land_t stage_land;
  logic [BEAT_W-1:0] beat_count;
  logic [TABLE_W-1:0] table_read;
  logic [VCHUNK_W-1:0] piece_vbase;
  logic piece_lba_4k;
  logic [VLINE_W-1:0] block_vline;
  logic [VLINE_W-1:0] vline;
  logic xlate_ready;
  land_t out_land;

  assign accept = mbeat_valid && mbeat_ready;
  assign mbeat_ready = !stage_valid || stage_advance;
  assign stage_advance = stage_valid && xlate_ready;

  // Take a beat and count it within its block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      beat_count  <= '0;
    end else begin
      if (mbeat_ready) begin
        stage_valid <= mbeat_valid;
      end
      if (accept) begin
        beat_count <= mbeat.last ? '0 : beat_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_block <= mbeat.blk_idx;
      stage_beat <= beat_count;
      stage_land.data <= mbeat.data;
      stage_land.meta <= mbeat.meta;
      stage_land.last <= mbeat.last;
      stage_land.err <= mbeat.err;
    end
  end

  // Look up the piece of the beat
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(TABLE_W)
  ) u_piece_table (
      .clk(clk),
      .write_en(table_write_en),
      .write_addr(table_write_tag),
      .write_data({table_write_vbase, table_write_lba_4k}),
      .read_en(accept),
      .read_addr(mbeat.tag[TAG_AW-1:0]),
      .read_data(table_read)
  );

  assign piece_vbase = table_read[TABLE_W-1:1];
  assign piece_lba_4k = table_read[0];

  // Place the beat at its block's line
  assign block_vline = piece_lba_4k ? VLINE_W'({stage_block, 6'b0}) : VLINE_W'({stage_block, 3'b0});
  assign vline = {piece_vbase, 3'b0} + block_vline + VLINE_W'(stage_beat);

  fxn_dmov_xlate #(
      .T(land_t),
      .PCHUNK_W(PCHUNK_W)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .in_valid(stage_valid),
      .in_ready(xlate_ready),
      .in_vline(vline),
      .in_data(stage_land),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_line(wr_line),
      .out_data(out_land)
  );

  assign wr_data = out_land.data;
  assign wr_meta = out_land.meta;
  assign wr_side = SIDE_W'({out_land.last, out_land.err});

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) mbeat_valid && !mbeat_ready |=> mbeat_valid)
  else $error("fxn_dmov_min: media beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) accept && (beat_count == '1) |-> mbeat.last)
  else $error("fxn_dmov_min: block longer than 64 beats");
`endif

endmodule
