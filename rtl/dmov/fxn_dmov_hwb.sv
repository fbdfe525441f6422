// Host write builder

module fxn_dmov_hwb
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter int unsigned BURST_MAX  = 8,
    parameter int unsigned LINE_DEPTH = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    // Stream bytes in host order
    input  logic        in_valid,
    output logic        in_ready,
    input  dmov_chunk_t in_chunk,
    // Host segments of this stream
    input  logic        seg_valid,
    output logic        seg_ready,
    input  seg_t        seg,
    // Bursts and their lines
    output logic        burst_valid,
    input  logic        burst_ready,
    output dmov_burst_t burst,
    output logic        line_valid,
    input  logic        line_ready,
    output dmov_hline_t line
);

  localparam int unsigned COUNT_W = $clog2(BURST_MAX + 1);
  localparam int unsigned LEFT_W = 7;

  logic seg_loaded;
  logic seen_last;
  logic first_of_piece;
  logic discard;
  addr_t line_addr;
  logic [LEFT_W-1:0] lines_left;
  logic [HDATA_W-1:0] acc;
  logic [HSTRB_W-1:0] acc_strb;
  logic [5:0] pos;
  logic [COUNT_W-1:0] open_count;
  addr_t open_addr;

  logic load_seg;
  logic take;
  logic take_chunk;
  logic take_end;
  logic [HDATA_W-1:0] rotated;
  logic [HSTRB_W-1:0] new_lanes;
  logic [HSTRB_W-1:0] high_lanes;
  logic [HSTRB_W-1:0] spill_lanes;
  logic [HDATA_W-1:0] new_bits;
  logic [HDATA_W-1:0] high_bits;
  logic [HDATA_W-1:0] spill_bits;
  logic [6:0] total;
  logic wraps;
  logic emit;
  dmov_hline_t emit_line;
  logic close;
  logic push_burst;
  dmov_burst_t burst_in;
  logic line_in_ready;
  logic burst_in_ready;
  logic [$clog2(LINE_DEPTH+1)-1:0] line_count;
  logic [2:0] burst_count;

  // Expand a byte mask to bits
  function automatic logic [HDATA_W-1:0] byte_bits(input logic [HSTRB_W-1:0] lanes_in);
    logic [HDATA_W-1:0] bits;
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      bits[lane*8+:8] = {8{lanes_in[lane]}};
    end
    return bits;
  endfunction

  // Lanes from low up to but not including count
  function automatic logic [HSTRB_W-1:0] low_lanes(input logic [6:0] count);
    logic [HSTRB_W-1:0] lanes_out;
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      lanes_out[lane] = (7'(lane) < count);
    end
    return lanes_out;
  endfunction

  // Rotate the chunk to its host byte lanes
  always_comb begin
    rotated = HDATA_W'({in_chunk.data, in_chunk.data} >> {~pos + 1'b1, 3'b000});
    if (pos == '0) begin
      rotated = in_chunk.data;
    end
    new_lanes = HSTRB_W'({low_lanes(in_chunk.length), low_lanes(in_chunk.length)} >> (~pos + 1'b1));
    if (pos == '0) begin
      new_lanes = low_lanes(in_chunk.length);
    end
    total = 7'(pos) + in_chunk.length;
    wraps = total[6];
    high_lanes = ~low_lanes(7'(pos));
    spill_lanes = low_lanes({1'b0, total[5:0]});
    new_bits = byte_bits(new_lanes);
    high_bits = byte_bits(high_lanes);
    spill_bits = byte_bits(spill_lanes);
  end

  // Load segments of the current piece, drop the rest of a stopped one. The first segment of the
  // next piece loads in the cycle that ends a finished piece, which saves a bubble per piece.
  assign load_seg = seg_valid && !discard &&
      ((!seg_loaded && !seen_last && !(in_valid && in_chunk.is_end)) || (take_end && seen_last));
  assign seg_ready = load_seg || (discard && seg_valid);

  assign take = in_valid && in_ready;
  assign take_chunk = take && !in_chunk.is_end;
  assign take_end = take && in_chunk.is_end;
  assign in_ready = !discard && line_in_ready && burst_in_ready &&
      (seg_loaded || (in_chunk.is_end && acc_strb == '0));

  // Emit a full line, or the partial line at the end
  always_comb begin
    emit = 1'b0;
    emit_line.data = acc;
    emit_line.strb = acc_strb;
    if (take_chunk && wraps) begin
      emit = 1'b1;
      emit_line.data = (acc & ~high_bits) | (rotated & high_bits);
      emit_line.strb = acc_strb | high_lanes;
    end else if (take_end && acc_strb != '0) begin
      emit = 1'b1;
    end
  end

  // Close bursts at segment ends, at the size limit and at the piece end
  assign close = emit && (lines_left == LEFT_W'(1) || open_count == COUNT_W'(BURST_MAX - 1));
  assign push_burst = close || take_end;

  always_comb begin
    burst_in.addr = (open_count == '0) ? line_addr : open_addr;
    burst_in.len = AXI_LEN_W'(open_count) - AXI_LEN_W'(!emit);
    burst_in.slot = in_chunk.slot;
    burst_in.has_burst = emit || (open_count != '0);
    burst_in.piece_end = take_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_loaded <= 1'b0;
      seen_last <= 1'b0;
      first_of_piece <= 1'b1;
      discard <= 1'b0;
      acc_strb <= '0;
      pos <= '0;
      open_count <= '0;
    end else begin
      if (discard && seg_valid && (seg.last || seg.err)) begin
        discard <= 1'b0;
      end
      if (take_chunk) begin
        pos <= total[5:0];
        acc_strb <= wraps ? spill_lanes : (acc_strb | new_lanes);
      end
      if (emit) begin
        seg_loaded <= (lines_left != LEFT_W'(1));
      end
      if (push_burst) begin
        open_count <= '0;
      end else if (emit) begin
        open_count <= open_count + 1'b1;
      end
      if (take_end) begin
        acc_strb <= '0;
        seen_last <= 1'b0;
        first_of_piece <= 1'b1;
        seg_loaded <= 1'b0;
        discard <= !seen_last;
      end
      if (load_seg) begin
        seg_loaded <= !seg.err;
        seen_last <= seg.last || seg.err;
        first_of_piece <= 1'b0;
        if (first_of_piece || take_end) begin
          pos <= seg.addr[5:0];
          acc_strb <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_chunk) begin
      acc <= wraps ? (rotated & spill_bits) : ((acc & ~new_bits) | (rotated & new_bits));
    end
    if (emit) begin
      line_addr  <= {line_addr[ADDR_W-1:6] + 1'b1, 6'b0};
      lines_left <= lines_left - 1'b1;
      if (open_count == '0) begin
        open_addr <= line_addr;
      end
    end
    if (load_seg) begin
      line_addr  <= seg.addr;
      lines_left <= LEFT_W'((13'(seg.addr[5:0]) + 13'(seg.length) + 13'd63) >> 6);
    end
  end

  fxn_lib_fifo #(
      .T(dmov_hline_t),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit),
      .in_ready(line_in_ready),
      .in_data(emit_line),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data(line),
      .count(line_count)
  );

  fxn_lib_fifo #(
      .T(dmov_burst_t),
      .DEPTH(4)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_burst),
      .in_ready(burst_in_ready),
      .in_data(burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data(burst),
      .count(burst_count)
  );

  logic unused_status;
  assign unused_status = ^{line_count, burst_count, seg.tag, seg.status};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> emit_line.strb != '0)
  else $error("fxn_dmov_hwb: line without strobes");
  assert property (@(posedge clk) disable iff (!rst_n) take_chunk |-> in_chunk.length != '0 &&
      in_chunk.length <= 7'd64)
  else $error("fxn_dmov_hwb: chunk length out of range");
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> seg_loaded)
  else $error("fxn_dmov_hwb: line beyond the host segments");
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> line_in_ready)
  else $error("fxn_dmov_hwb: line queue overflow");
`endif

endmodule
