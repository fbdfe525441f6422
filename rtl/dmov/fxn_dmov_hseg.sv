// Host segments of write pieces in piece order

module fxn_dmov_hseg
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic        clk,
    input  logic        rst_n,
    // Walker answers with the request they belong to
    input  logic        seg_valid,
    output logic        seg_ready,
    input  seg_t        seg,
    input  dmov_route_t route,
    // Segments of each piece, data then metadata of every region
    output logic        out_valid,
    input  logic        out_ready,
    output dmov_seg_t   out
);

  localparam int unsigned OFFSET_W = SEG_LEN_W;

  logic [DMOV_RUN_W-1:0] piece_index;
  logic [DMOV_UNIT_W-1:0] piece_used;
  logic [OFFSET_W-1:0] seg_used;
  logic run;
  logic [OFFSET_W-1:0] seg_left;
  logic [OFFSET_W-1:0] piece_left;
  logic [OFFSET_W-1:0] take;
  logic piece_end;
  logic consume;
  logic split_ready;
  logic fire;
  dmov_seg_t split;

  logic data_in_ready;
  logic meta_in_ready;
  logic data_valid;
  logic meta_valid;
  dmov_seg_t data_head;
  dmov_seg_t meta_head;
  logic [$clog2(DEPTH+1)-1:0] data_count;
  logic [$clog2(DEPTH+1)-1:0] meta_count;
  logic from_meta;

  // Cut a run's answer at piece boundaries
  assign run = (route.run_less != '0);
  assign seg_left = seg.length - seg_used;
  assign piece_left = OFFSET_W'(route.unit) - OFFSET_W'(piece_used);
  assign take = (seg_left < piece_left) ? seg_left : piece_left;

  always_comb begin
    split = '0;
    split.seg = seg;
    split.is_meta = route.is_meta;
    split.second = route.second;
    split.meta_follows = route.meta_follows;
    piece_end = seg.last;
    consume = 1'b1;
    if (run && seg.err) begin
      // Fail every piece of the run from the failing one on
      piece_end = 1'b1;
      consume   = (piece_index == route.run_less);
    end else if (run) begin
      split.seg.addr = seg.addr + ADDR_W'(seg_used);
      split.seg.length = take;
      split.seg.last = (take == piece_left);
      piece_end = (take == piece_left);
      consume = (take == seg_left);
    end
    split.region_end = route.region_end && piece_end;
    split.final_seg  = route.final_seg && piece_end;
  end

  assign split_ready = split.is_meta ? meta_in_ready : data_in_ready;
  assign fire = seg_valid && split_ready;
  assign seg_ready = fire && consume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_index <= '0;
      piece_used <= '0;
      seg_used <= '0;
    end else if (fire) begin
      if (consume && seg.last) begin
        piece_index <= '0;
        piece_used  <= '0;
      end else if (piece_end) begin
        piece_index <= piece_index + 1'b1;
        piece_used  <= '0;
      end else begin
        piece_used <= piece_used + DMOV_UNIT_W'(take);
      end
      seg_used <= consume ? '0 : seg_used + take;
    end
  end

  // Hold data and metadata apart, because a run asks for all its data before its metadata
  fxn_lib_fifo #(
      .T(dmov_seg_t),
      .DEPTH(DEPTH)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire && !split.is_meta),
      .in_ready(data_in_ready),
      .in_data(split),
      .out_valid(data_valid),
      .out_ready(out_ready && out_valid && !from_meta),
      .out_data(data_head),
      .count(data_count)
  );

  fxn_lib_fifo #(
      .T(dmov_seg_t),
      .DEPTH(DEPTH)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire && split.is_meta),
      .in_ready(meta_in_ready),
      .in_data(split),
      .out_valid(meta_valid),
      .out_ready(out_ready && out_valid && from_meta),
      .out_data(meta_head),
      .count(meta_count)
  );

  // Hand out each region's data, then its metadata
  assign out_valid = from_meta ? meta_valid : data_valid;
  assign out = from_meta ? meta_head : data_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_meta <= 1'b0;
    end else if (out_valid && out_ready && out.seg.last) begin
      from_meta <= !from_meta && out.meta_follows;
    end
  end

  logic unused_count;
  assign unused_count = ^{data_count, meta_count, route.is_write, route.list_more};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fire && consume && seg.last && run |->
      piece_end && (piece_index == route.run_less))
  else $error("fxn_dmov_hseg: walker answer ends inside the run");
  assert property (@(posedge clk) disable iff (!rst_n) fire && run && !seg.err |-> take != '0)
  else $error("fxn_dmov_hseg: empty cut");
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && run && !seg.err && piece_end && (piece_index == route.run_less) |-> consume && seg.last)
  else $error("fxn_dmov_hseg: run has more bytes than its pieces");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out
  ))
  else $error("fxn_dmov_hseg: segment changed under backpressure");
`endif

endmodule
