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
    output dmov_hline_t line,
    // Turn ends, with the rest of the loaded segment at a pause
    output logic        turn_end_valid,
    output logic        turn_end_pause,
    output logic        rest_valid,
    output seg_t        rest_seg
);

  localparam int unsigned COUNT_W = $clog2(BURST_MAX + 1);
  localparam int unsigned LANE_W = 7;

  logic chunk_valid;
  logic chunk_free;
  dmov_chunk_t chunk;
  logic seg_loaded;
  logic seen_last;
  logic failed;
  logic dropping;
  logic discard;
  logic bucket;
  logic skip;
  logic drop_start;
  logic flush_pending;
  slot_t flush_slot;
  addr_t line_addr;
  logic [SEG_LEN_W-1:0] seg_left;
  logic [HDATA_W-1:0] acc;
  logic [HSTRB_W-1:0] acc_strb;
  logic [5:0] pos;
  logic [5:0] chunk_used;
  logic [COUNT_W-1:0] open_count;
  addr_t open_addr;

  logic load_seg;
  logic seg_follows;
  logic step;
  logic take_end;
  logic [LANE_W-1:0] avail;
  logic [LANE_W-1:0] count;
  logic seg_done;
  logic chunk_done;
  logic [5:0] shift;
  logic [HDATA_W-1:0] rotated;
  logic [HSTRB_W-1:0] new_lanes;
  logic [HSTRB_W-1:0] high_lanes;
  logic [HSTRB_W-1:0] spill_lanes;
  logic [HDATA_W-1:0] new_bits;
  logic [HDATA_W-1:0] high_bits;
  logic [HDATA_W-1:0] spill_bits;
  logic [LANE_W-1:0] total;
  logic wraps;
  logic spill;
  logic emit;
  logic seg_end;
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
  function automatic logic [HSTRB_W-1:0] low_lanes(input logic [6:0] lane_count);
    logic [HSTRB_W-1:0] lanes_out;
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      lanes_out[lane] = (7'(lane) < lane_count);
    end
    return lanes_out;
  endfunction

  // Take what is left of the chunk, up to the end of the segment
  assign avail = chunk.length - LANE_W'(chunk_used);
  assign count = (SEG_LEN_W'(avail) < seg_left) ? avail : LANE_W'(seg_left);
  assign seg_done = (SEG_LEN_W'(count) == seg_left);
  assign chunk_done = (count == avail);

  // Rotate the chunk's unused bytes to their host byte lanes
  always_comb begin
    shift   = pos - chunk_used;
    rotated = HDATA_W'({chunk.data, chunk.data} >> {~shift + 1'b1, 3'b000});
    if (shift == '0) begin
      rotated = chunk.data;
    end
    new_lanes = HSTRB_W'({low_lanes(count), low_lanes(count)} >> (~pos + 1'b1));
    if (pos == '0) begin
      new_lanes = low_lanes(count);
    end
    total = LANE_W'(pos) + count;
    wraps = total[6];
    spill = wraps && (total[5:0] != '0);
    high_lanes = ~low_lanes(7'(pos));
    spill_lanes = low_lanes({1'b0, total[5:0]});
    new_bits = byte_bits(new_lanes);
    high_bits = byte_bits(high_lanes);
    spill_bits = byte_bits(spill_lanes);
  end

  // Load segments of the current piece, drop the rest of a stopped one. A piece's next segment
  // loads in the cycle whose step ends the one before, unless that step leaves a spill line to
  // write, and the first segment of the next piece loads in the cycle that ends a finished piece.
  // Each saves a cycle without a line. A pause loads nothing in its own cycle, because the ring
  // still holds the paused turn's segments.
  assign seg_follows = step && seg_done && !seen_last && !(spill && !skip);
  assign load_seg = seg_valid && !discard &&
      ((!seg_loaded && !seen_last && !(chunk_valid && chunk.is_end)) || seg_follows ||
       (take_end && seen_last && !chunk.pause));
  assign seg_ready = load_seg || (discard && seg_valid);

  // Ready must not look at in_valid, because the source's valid waits on it
  logic can_step;
  logic can_end;
  logic can_drop;

  assign can_step = !chunk.is_end && seg_loaded && !flush_pending && !discard && line_in_ready &&
      burst_in_ready && (dropping || !chunk.drop);
  assign can_end = chunk.is_end && !flush_pending && !discard && line_in_ready && burst_in_ready;
  assign step = chunk_valid && can_step;
  assign take_end = chunk_valid && can_end;

  // Drop the bytes past a failed segment. They belong to blocks gated before host-out knew of the
  // failure, which comes late for a piece whose answer was still being written.
  assign can_drop = !chunk.is_end && failed && !seg_loaded && !flush_pending && !discard;
  assign chunk_free = !chunk_valid || (can_step && chunk_done) || can_end || can_drop;

  // Write the line held for the bytes before a drained block, then take the block's segments as
  // bit bucket bytes
  assign drop_start = chunk_valid && chunk.drop && !chunk.is_end && !dropping && !failed &&
      !flush_pending && !discard && line_in_ready && burst_in_ready;
  assign skip = bucket || dropping;
  assign in_ready = chunk_free;

  // Hold the chunk while it is cut at segment ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (chunk_free) begin
      chunk_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_free && in_valid) begin
      chunk <= in_chunk;
    end
  end

  // Emit a full line, the last line of a segment, or a spill left at a segment end
  always_comb begin
    emit = 1'b0;
    seg_end = 1'b0;
    emit_line.data = acc;
    emit_line.strb = acc_strb;
    if (flush_pending) begin
      emit = line_in_ready && burst_in_ready;
      seg_end = emit;
    end else if (step && !skip && wraps) begin
      emit = 1'b1;
      seg_end = seg_done && !spill;
      emit_line.data = (acc & ~high_bits) | (rotated & high_bits);
      emit_line.strb = acc_strb | high_lanes;
    end else if (step && !skip && seg_done) begin
      emit = 1'b1;
      seg_end = 1'b1;
      emit_line.data = (acc & ~new_bits) | (rotated & new_bits);
      emit_line.strb = acc_strb | new_lanes;
    end else if (take_end && acc_strb != '0) begin
      emit = 1'b1;
    end else if (drop_start && acc_strb != '0) begin
      emit = 1'b1;
      seg_end = 1'b1;
    end
  end

  // Close bursts at segment ends, at the size limit, at a pause and at the piece end
  assign close = emit && (seg_end || open_count == COUNT_W'(BURST_MAX - 1));
  assign push_burst = close || (take_end && (!chunk.pause || emit || open_count != '0)) ||
      (drop_start && !emit && open_count != '0);

  always_comb begin
    burst_in.addr = (open_count == '0) ? line_addr : open_addr;
    burst_in.len = AXI_LEN_W'(open_count) - AXI_LEN_W'(!emit);
    burst_in.slot = flush_pending ? flush_slot : chunk.slot;
    burst_in.has_burst = emit || (open_count != '0);
    burst_in.piece_end = take_end && !chunk.pause;
  end

  // Hand the segment's rest to the ring at a pause, from the next byte on, or the failed segment
  // that ended the answer, which the next turn must meet again
  assign turn_end_valid = take_end;
  assign turn_end_pause = chunk.pause;
  assign rest_valid = seg_loaded || failed;

  always_comb begin
    rest_seg = '0;
    rest_seg.addr = {line_addr[ADDR_W-1:6], pos};
    rest_seg.length = seg_left;
    rest_seg.last = seen_last;
    rest_seg.err = failed;
    rest_seg.bucket = bucket;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_loaded <= 1'b0;
      seen_last <= 1'b0;
      failed <= 1'b0;
      dropping <= 1'b0;
      discard <= 1'b0;
      flush_pending <= 1'b0;
      acc_strb <= '0;
      pos <= '0;
      chunk_used <= '0;
      open_count <= '0;
    end else begin
      if (discard && seg_valid && (seg.last || seg.err)) begin
        discard <= 1'b0;
      end
      if (step) begin
        chunk_used <= chunk_done ? '0 : chunk_used + count[5:0];
        pos <= total[5:0];
        if (!skip) begin
          acc_strb <= wraps ? spill_lanes : (acc_strb | new_lanes);
        end
        if (seg_done && !(spill && !skip)) begin
          seg_loaded <= 1'b0;
          acc_strb   <= '0;
        end
        if (seg_done && spill && !skip) begin
          flush_pending <= 1'b1;
        end
      end
      if (flush_pending && emit) begin
        flush_pending <= 1'b0;
        seg_loaded <= 1'b0;
        acc_strb <= '0;
      end
      if (push_burst) begin
        open_count <= '0;
      end else if (emit) begin
        open_count <= open_count + 1'b1;
      end
      if (drop_start) begin
        dropping <= 1'b1;
        acc_strb <= '0;
      end
      if (take_end) begin
        acc_strb <= '0;
        seen_last <= 1'b0;
        failed <= 1'b0;
        dropping <= 1'b0;
        seg_loaded <= 1'b0;
        chunk_used <= '0;
        discard <= !seen_last && !chunk.pause;
      end

      // Keep the load last, because a segment loaded in a step's cycle replaces the one that the
      // step ends
      if (load_seg) begin
        seg_loaded <= !seg.err;
        seen_last <= seg.last || seg.err;
        failed <= seg.err;
        pos <= seg.addr[5:0];
        acc_strb <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      flush_slot <= chunk.slot;
    end
    if (step && !skip) begin
      acc <= wraps ? (rotated & spill_bits) : ((acc & ~new_bits) | (rotated & new_bits));
    end
    if (step) begin
      seg_left <= seg_left - SEG_LEN_W'(count);
    end
    if (emit) begin
      line_addr <= {line_addr[ADDR_W-1:6] + 1'b1, 6'b0};
      if (open_count == '0) begin
        open_addr <= line_addr;
      end
    end
    if (load_seg) begin
      line_addr <= seg.addr;
      seg_left <= seg.length;
      bucket <= seg.bucket;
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
  assign unused_status = ^{line_count, burst_count, seg.tag, seg.status, seg.sgl};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> emit_line.strb != '0)
  else $error("fxn_dmov_hwb: line without strobes");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_chunk.is_end |->
      in_chunk.length != '0 && in_chunk.length <= 7'd64)
  else $error("fxn_dmov_hwb: chunk length out of range");
  assert property (@(posedge clk) disable iff (!rst_n) step |-> count != '0)
  else $error("fxn_dmov_hwb: step without bytes");
  assert property (@(posedge clk) disable iff (!rst_n) load_seg && !seg.err |-> seg.length != '0)
  else $error("fxn_dmov_hwb: empty segment");
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> line_in_ready)
  else $error("fxn_dmov_hwb: line queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && !chunk.is_end && seen_last && !seg_loaded && !flush_pending |-> failed)
  else $error("fxn_dmov_hwb: bytes past the last segment");
`endif

endmodule
