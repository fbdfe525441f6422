// Host read packing into buffer lines

module fxn_dmov_hpack
  import fxn_pkg::*;
#(
    parameter int unsigned VLINE_W = 13,
    parameter int unsigned SIDE_W = 8,
    parameter int unsigned NUM_ENTRY = 16,
    localparam int unsigned BYTES = HDATA_W / 8,
    localparam int unsigned POS_W = $clog2(BYTES)
) (
    input  logic               clk,
    input  logic               rst_n,
    // Host beats with their place in the packed stream
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [VLINE_W-1:0] in_vline,
    input  logic [HDATA_W-1:0] in_data,
    input  logic [  POS_W-1:0] in_shift,
    input  logic [  POS_W-1:0] in_lo,
    input  logic [  POS_W-1:0] in_hi,
    input  logic               in_first,
    input  logic               in_last,
    input  logic [ SIDE_W-1:0] in_slot,
    // End of a stream cut short by an error
    input  logic               close_valid,
    output logic               close_ready,
    input  logic [VLINE_W-1:0] close_vline,
    input  logic [  POS_W-1:0] close_hi,
    // Packed lines
    output logic               out_valid,
    input  logic               out_ready,
    output logic [VLINE_W-1:0] out_vline,
    output logic [HDATA_W-1:0] out_data,
    output logic [ SIDE_W-1:0] out_slot
);

  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRY);

  typedef logic [BYTES-1:0] mask_t;

  // One line's share of a beat
  typedef struct packed {
    logic               valid;
    logic [VLINE_W-1:0] vline;
    mask_t              mask;
    mask_t              needed;
    logic               owns;
  } part_t;

  // Byte masks from and up to a position
  function automatic mask_t mask_from(logic [POS_W-1:0] position);
    return mask_t'({BYTES{1'b1}}) << position;
  endfunction

  function automatic mask_t mask_upto(logic [POS_W-1:0] position);
    return mask_t'({BYTES{1'b1}}) >> (POS_W'(BYTES - 1) - position);
  endfunction

  // Rotate bytes up by the shift
  function automatic logic [HDATA_W-1:0] rotate_data(logic [HDATA_W-1:0] data,
                                                     logic [POS_W-1:0] shift);
    logic [HDATA_W-1:0] result;
    result = data;
    for (int bit_index = 0; bit_index < POS_W; bit_index++) begin
      if (shift[bit_index]) begin
        result = HDATA_W'({result, result} >> (HDATA_W - (8 << bit_index)));
      end
    end
    return result;
  endfunction

  function automatic mask_t rotate_mask(mask_t mask, logic [POS_W-1:0] shift);
    return mask_t'({mask, mask} >> ((POS_W + 1)'(BYTES) - {1'b0, shift}));
  endfunction

  // Beat as it enters
  typedef struct packed {
    logic [VLINE_W-1:0] vline;
    logic [HDATA_W-1:0] data;
    logic [POS_W-1:0]   shift;
    logic [POS_W-1:0]   lo;
    logic [POS_W-1:0]   hi;
    logic               first;
    logic               last;
    logic [SIDE_W-1:0]  slot;
  } beat_t;

  beat_t beat;
  logic beat_valid;
  logic beat_ready;

  assign beat = '{
          vline: in_vline,
          data: in_data,
          shift: in_shift,
          lo: in_lo,
          hi: in_hi,
          first: in_first,
          last: in_last,
          slot: in_slot
      };
  assign beat_valid = in_valid;
  assign in_ready = beat_ready;

  // Stage 1: rotate the beat and cut it into two lines
  logic s1_valid;
  logic s1_done;
  logic [HDATA_W-1:0] s1_data;
  logic [SIDE_W-1:0] s1_slot;
  part_t s1_part[2];

  logic [POS_W:0] first_place;
  logic [POS_W:0] last_place;
  mask_t in_mask;
  mask_t rot_mask;
  mask_t low_mask;
  mask_t needed_low;
  mask_t needed_high;

  always_comb begin
    in_mask = mask_from(beat.lo) & mask_upto(beat.hi);
    rot_mask = rotate_mask(in_mask, beat.shift);
    low_mask = mask_from(beat.shift);
    first_place = {1'b0, beat.lo} + {1'b0, beat.shift};
    last_place = {1'b0, beat.hi} + {1'b0, beat.shift};

    // Bound the needed bytes where the stream starts or ends
    needed_low = '1;
    needed_high = '1;
    if (beat.first && !first_place[POS_W]) begin
      needed_low &= mask_from(first_place[POS_W-1:0]);
    end
    if (beat.first && first_place[POS_W]) begin
      needed_high &= mask_from(first_place[POS_W-1:0]);
    end
    if (beat.last && !last_place[POS_W]) begin
      needed_low &= mask_upto(last_place[POS_W-1:0]);
    end
    if (beat.last && last_place[POS_W]) begin
      needed_high &= mask_upto(last_place[POS_W-1:0]);
    end
  end

  assign beat_ready = !s1_valid || s1_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (beat_ready) begin
      s1_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      s1_data <= rotate_data(beat.data, beat.shift);
      s1_slot <= beat.slot;
      s1_part[0].valid <= (rot_mask & low_mask) != '0;
      s1_part[0].vline <= beat.vline;
      s1_part[0].mask <= rot_mask & low_mask;
      s1_part[0].needed <= needed_low;
      s1_part[0].owns <= (rot_mask[0] && (beat.shift == '0)) || (beat.first && !first_place[POS_W]);
      s1_part[1].valid <= (rot_mask & ~low_mask) != '0;
      s1_part[1].vline <= beat.vline + 1'b1;
      s1_part[1].mask <= rot_mask & ~low_mask;
      s1_part[1].needed <= needed_high;
      s1_part[1].owns <= (rot_mask[0] && (beat.shift != '0)) || (beat.first && first_place[POS_W]);
    end
  end

  // Stage 2: merge one part a cycle into the open lines, a close first
  logic entry_valid[NUM_ENTRY];
  logic [VLINE_W-1:0] entry_vline[NUM_ENTRY];
  logic [HDATA_W-1:0] entry_data[NUM_ENTRY];
  mask_t entry_mask[NUM_ENTRY];
  mask_t entry_needed[NUM_ENTRY];
  logic entry_owned[NUM_ENTRY];
  logic [SIDE_W-1:0] entry_slot[NUM_ENTRY];

  logic part_index;
  logic high_done;
  logic take_close;
  logic work_valid;
  part_t work;
  logic [NUM_ENTRY-1:0] hit;
  logic [NUM_ENTRY-1:0] free;
  logic [ENTRY_W-1:0] hit_index;
  logic [ENTRY_W-1:0] free_index;
  logic [ENTRY_W-1:0] entry_index;
  logic any_hit;
  logic any_free;
  logic [HDATA_W-1:0] merged_data;
  mask_t merged_mask;
  mask_t merged_needed;
  logic merged_owned;
  logic [SIDE_W-1:0] merged_slot;
  logic complete;
  logic out_free;
  logic work_done;

  logic unused_work_valid;
  assign unused_work_valid = work.valid;

  // Hold a close in a register of its own and serve it ahead of the next part
  logic close_held;
  logic [VLINE_W-1:0] close_held_vline;
  logic [POS_W-1:0] close_held_hi;

  assign close_ready = !close_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_held <= 1'b0;
    end else if (close_valid && close_ready) begin
      close_held <= 1'b1;
    end else if (take_close && work_done) begin
      close_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid && close_ready) begin
      close_held_vline <= close_vline;
      close_held_hi <= close_hi;
    end
  end

  assign part_index = high_done || !s1_part[0].valid;
  assign take_close = close_held;
  assign out_free = !out_valid || out_ready;

  always_comb begin
    work = s1_part[part_index];
    work_valid = s1_valid && (s1_part[0].valid || s1_part[1].valid);
    if (take_close) begin
      work = '0;
      work.valid = 1'b1;
      work.vline = close_held_vline;
      work.needed = mask_upto(close_held_hi);
      work_valid = 1'b1;
    end
  end

  // Find the open line and a free entry
  always_comb begin
    hit_index = '0;
    free_index = '0;
    for (int index = NUM_ENTRY - 1; index >= 0; index--) begin
      hit[index] = entry_valid[index] && (entry_vline[index] == work.vline);
      free[index] = !entry_valid[index];
      if (hit[index]) begin
        hit_index = ENTRY_W'(index);
      end
      if (free[index]) begin
        free_index = ENTRY_W'(index);
      end
    end
    any_hit = hit != '0;
    any_free = free != '0;
  end

  // Merge the part's bytes over the open line
  always_comb begin
    merged_data = s1_data;
    merged_mask = work.mask;
    merged_needed = work.needed;
    merged_owned = work.owns;
    merged_slot = s1_slot;
    if (any_hit) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        if (!work.mask[byte_index]) begin
          merged_data[byte_index*8+:8] = entry_data[hit_index][byte_index*8+:8];
        end
      end
      merged_mask |= entry_mask[hit_index];
      merged_needed &= entry_needed[hit_index];
      if (entry_owned[hit_index]) begin
        merged_owned = 1'b1;
        merged_slot = entry_slot[hit_index];
      end
    end
    complete = (merged_needed & ~merged_mask) == '0;
  end

  // A part moves on whenever the output is free, so that the ready sent upstream does not wait
  // for the line search. The credit kept by host landing makes sure that a free entry exists.
  assign work_done = work_valid && out_free;
  assign s1_done = !take_close && (work_done || !work_valid) &&
      (part_index || !s1_part[1].valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_done <= 1'b0;
    end else if (s1_valid && !take_close && work_done) begin
      high_done <= !part_index && s1_part[1].valid;
    end
  end

  // Keep an unfinished line, free a finished one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_ENTRY; index++) begin
        entry_valid[index] <= 1'b0;
      end
    end else if (work_done) begin
      if (complete && any_hit) begin
        entry_valid[hit_index] <= 1'b0;
      end else if (!complete && !any_hit) begin
        entry_valid[free_index] <= 1'b1;
      end
    end
  end

  assign entry_index = any_hit ? hit_index : free_index;

  always_ff @(posedge clk) begin
    if (work_done && !complete) begin
      entry_vline[entry_index] <= work.vline;
      entry_mask[entry_index] <= merged_mask;
      entry_needed[entry_index] <= merged_needed;
      entry_owned[entry_index] <= merged_owned;
      entry_slot[entry_index] <= merged_slot;
    end
  end

  // Write the line data entry by entry so that synthesis keeps it in registers.
  // The merge reads a line in the cycle its entry is found, which no RAM macro gives.
  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_ENTRY; index++) begin
      if (work_done && !complete && (entry_index == ENTRY_W'(index))) begin
        entry_data[index] <= merged_data;
      end
    end
  end

  // Send out each finished line with the slot that owns its first byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= work_done && complete;
    end
  end

  always_ff @(posedge clk) begin
    if (work_done && complete) begin
      out_vline <= work.vline;
      out_data <= merged_data;
      out_slot <= merged_slot;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      {out_vline, out_data, out_slot}
  ))
  else $error("fxn_dmov_hpack: line changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit))
  else $error("fxn_dmov_hpack: one line open in two entries");
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && !complete && !any_hit |-> any_free)
  else $error("fxn_dmov_hpack: no entry left for an open line");
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && any_hit && !take_close |->
      (work.mask & entry_mask[hit_index]) == '0)
  else $error("fxn_dmov_hpack: byte landed twice");
  assert property (@(posedge clk) disable iff (!rst_n) work_done && complete |-> merged_owned)
  else $error("fxn_dmov_hpack: finished line without its owner");
`endif

endmodule
