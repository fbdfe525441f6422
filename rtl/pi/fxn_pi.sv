// Protection information engine

module fxn_pi
  import fxn_pkg::*;
  import fxn_pi_pkg::*;
#(
    parameter type CTL_T = pi_ctl_t,
    parameter type USER_T = logic [7:0]
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic    [HDATA_W-1:0] in_data,
    input  logic    [ META_W-1:0] in_meta,
    input  logic                  in_first,
    input  logic                  in_last,
    input  CTL_T                  in_ctl,
    input  USER_T                 in_user,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic    [HDATA_W-1:0] out_data,
    output logic    [ META_W-1:0] out_meta,
    output logic                  out_first,
    output logic                  out_last,
    output USER_T                 out_user,
    output pi_err_t               out_err
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned LANES_W = 4;
  localparam int unsigned TAIL_W = $clog2(ADVANCE_STEPS);
  localparam int unsigned BEATS_512 = 8;
  localparam int unsigned BEATS_4K = 64;
  localparam int unsigned PI_LANES_16 = 1;
  localparam int unsigned PI_LANES_32 = 2;
  localparam int unsigned PI_BYTES_16 = 8;
  localparam int unsigned PI_BYTES_32 = 16;
  localparam int unsigned MD_MAX = 64;
  localparam int unsigned APP_W = 16;
  localparam int unsigned REF16_W = 32;
  localparam int unsigned REF_HEAD_W = LANE_W - CRC32_W - APP_W;
  localparam int unsigned PI32_W = CRC32_W + APP_W + PI_REF_W;
  localparam logic [APP_W-1:0] APP_ESCAPE = 16'hFFFF;
  localparam logic [1:0] PI_TYPE_1 = 2'd1;
  localparam logic [1:0] PI_TYPE_2 = 2'd2;
  localparam logic [1:0] PI_TYPE_3 = 2'd3;

  // Constant XOR matrices
  localparam crc16_data_matrix_t CRC16_DATA = crc16_data_matrix();
  localparam crc32_data_matrix_t CRC32_DATA = crc32_data_matrix();
  localparam crc16_state_matrix_t CRC16_BEAT = crc16_advance(HDATA_W);
  localparam crc32_state_matrix_t CRC32_BEAT = crc32_advance(HDATA_W);
  localparam crc16_state_matrix_t CRC16_LANE = crc16_advance(LANE_W);
  localparam crc32_state_matrix_t CRC32_LANE = crc32_advance(LANE_W);
  localparam crc16_advance_table_t CRC16_TAIL = crc16_lane_advance_table();
  localparam crc32_advance_table_t CRC32_TAIL = crc32_lane_advance_table();
  localparam logic [CRC32_W-1:0] CRC32_FIRST = crc32_first_beat_base();

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    logic first;
    logic last;
    CTL_T ctl;
    USER_T user;
  } beat_t;

  // Role of the beat's metadata lane
  typedef struct packed {
    logic pre_pi;
    logic pi_head;
  } lane_kind_t;

  logic running;
  logic [INDEX_W-1:0] next_index;

  // Stage handshakes
  logic capture_valid;
  logic term_valid;
  logic sum_valid;
  logic final_valid;
  logic check_valid;
  logic out_valid_q;
  logic capture_free;
  logic term_free;
  logic sum_free;
  logic final_free;
  logic check_free;
  logic out_free;
  logic check_hold;
  logic capture_load;
  logic term_load;
  logic sum_load;
  logic final_load;
  logic check_load;
  logic out_load;

  // Capture stage
  beat_t capture_beat;
  logic [INDEX_W-1:0] capture_index;
  logic [COUNT_W-1:0] capture_beats;
  logic [COUNT_W-1:0] capture_meta_start;
  logic [COUNT_W-1:0] capture_pi_start;
  lane_kind_t capture_kind;

  // Per-beat CRC terms
  beat_t term_beat;
  lane_kind_t term_kind;
  logic [CRC16_W-1:0] term_data16;
  logic [CRC32_W-1:0] term_data32;
  logic [CRC16_W-1:0] term_lane16;
  logic [CRC32_W-1:0] term_lane32;
  logic [CRC16_W-1:0] data_base16;
  logic [CRC32_W-1:0] data_base32;
  logic [CRC16_W-1:0] meta_base16;
  logic [CRC32_W-1:0] meta_base32;

  // Running CRCs of the block in the sum stage
  beat_t sum_beat;
  logic sum_pi_head;
  logic [CRC16_W-1:0] data_crc16;
  logic [CRC32_W-1:0] data_crc32;
  logic [CRC16_W-1:0] meta_crc16;
  logic [CRC32_W-1:0] meta_crc32;
  logic [TAIL_W-1:0] sum_tail_lanes;
  logic [CRC16_W-1:0] tail16[ADVANCE_STEPS];
  logic [CRC32_W-1:0] tail32[ADVANCE_STEPS];
  logic [CRC16_W-1:0] sum_guard16;
  logic [CRC32_W-1:0] sum_guard32;

  // Guard of the block whose last beat is in the final stage or later
  beat_t final_beat;
  logic final_pi_head;
  logic [CRC32_W-1:0] block_guard;
  logic [LANE_W-1:0] pi_head_lane;
  logic [LANE_W-1:0] stored16;
  logic [PI32_W-1:0] stored32;
  logic [CRC32_W-1:0] stored_guard;
  logic [APP_W-1:0] stored_app;
  logic [PI_REF_W-1:0] stored_ref;
  logic [PI_REF_W-1:0] expect_ref;
  logic stored_ref_ones;
  logic type_1_or_2;
  logic escaped;
  pi_err_t final_err;

  // Check stage and PI insertion
  beat_t check_beat;
  logic check_pi_head;
  pi_err_t check_err;
  logic check_insert;
  logic [LANE_W-1:0] insert_lane;
  logic [LANE_W-1:0] check_meta;

  // Output register
  logic [HDATA_W-1:0] out_data_q;
  logic [META_W-1:0] out_meta_q;
  logic out_first_q;
  logic out_last_q;
  USER_T out_user_q;
  pi_err_t out_err_q;

  // Hold ready low through reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // A head lane of a 32b Guard insert waits for its block's last beat to reach the final stage
  assign check_insert = (check_beat.ctl.mode == PI_INSERT);
  assign check_hold = check_valid && check_insert && check_beat.ctl.guard32 &&
      check_pi_head && !(final_valid && final_beat.last);

  // Move each stage when the one ahead is free
  assign out_free = !out_valid_q || out_ready;
  assign check_free = !check_valid || (out_free && !check_hold);
  assign final_free = !final_valid || check_free;
  assign sum_free = !sum_valid || final_free;
  assign term_free = !term_valid || sum_free;
  assign capture_free = !capture_valid || term_free;
  assign in_ready = running && capture_free;

  assign capture_load = in_valid && in_ready;
  assign term_load = capture_valid && term_free;
  assign sum_load = term_valid && sum_free;
  assign final_load = sum_valid && final_free;
  assign check_load = final_valid && check_free;
  assign out_load = check_valid && out_free && !check_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      term_valid <= 1'b0;
      sum_valid <= 1'b0;
      final_valid <= 1'b0;
      check_valid <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (capture_free) capture_valid <= in_valid && running;
      if (term_free) term_valid <= capture_valid;
      if (sum_free) sum_valid <= term_valid;
      if (final_free) final_valid <= sum_valid;
      if (check_free) check_valid <= final_valid;
      if (out_free) out_valid_q <= check_valid && !check_hold;
    end
  end

  // Count beats of the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (capture_load) begin
      next_index <= in_last ? '0 : next_index + 1'b1;
    end
  end

  // Capture the input beat
  always_ff @(posedge clk) begin
    if (capture_load) begin
      capture_beat.data <= in_data;
      capture_beat.meta <= in_meta;
      capture_beat.first <= in_first;
      capture_beat.last <= in_last;
      capture_beat.ctl <= in_ctl;
      capture_beat.user <= in_user;
      capture_index <= next_index;
    end
  end

  // Place the lane in the metadata, which rides the last beats of the block
  assign capture_beats = capture_beat.ctl.lba_4k ? COUNT_W'(BEATS_4K) : COUNT_W'(BEATS_512);
  assign capture_meta_start = capture_beats - COUNT_W'(capture_beat.ctl.md_bytes[6:3]);
  assign capture_pi_start = capture_beats -
      (capture_beat.ctl.guard32 ? COUNT_W'(PI_LANES_32) : COUNT_W'(PI_LANES_16));
  assign capture_kind.pre_pi = (COUNT_W'(capture_index) >= capture_meta_start) &&
      (COUNT_W'(capture_index) < capture_pi_start);
  assign capture_kind.pi_head = (COUNT_W'(capture_index) == capture_pi_start);

  // Reduce the beat and its lane to CRC terms from the zero state
  always_ff @(posedge clk) begin
    if (term_load) begin
      term_beat   <= capture_beat;
      term_kind   <= capture_kind;
      term_data16 <= crc16_mul_data(CRC16_DATA, capture_beat.data);
      term_data32 <= crc32_mul_data(CRC32_DATA, capture_beat.data);
      term_lane16 <= crc16_mul_lane(CRC16_DATA, capture_beat.meta);
      term_lane32 <= crc32_mul_lane(CRC32_DATA, capture_beat.meta);
    end
  end

  // Restart both sums on the first beat of a block
  assign data_base16 = term_beat.first ? '0 : crc16_mul_state(CRC16_BEAT, data_crc16);
  assign data_base32 = term_beat.first ? CRC32_FIRST : crc32_mul_state(CRC32_BEAT, data_crc32);
  assign meta_base16 = term_beat.first ? '0 : meta_crc16;
  assign meta_base32 = term_beat.first ? '0 : meta_crc32;

  // Sum the data and, apart, the metadata ahead of the PI
  always_ff @(posedge clk) begin
    if (sum_load) begin
      sum_beat <= term_beat;
      sum_pi_head <= term_kind.pi_head;
      data_crc16 <= data_base16 ^ term_data16;
      data_crc32 <= data_base32 ^ term_data32;
      if (term_kind.pre_pi) begin
        meta_crc16 <= crc16_mul_state(CRC16_LANE, meta_base16) ^ term_lane16;
        meta_crc32 <= crc32_mul_state(CRC32_LANE, meta_base32) ^ term_lane32;
      end else begin
        meta_crc16 <= meta_base16;
        meta_crc32 <= meta_base32;
      end
    end
  end

  // Move the data sum past the metadata lanes, then add the metadata sum
  assign sum_tail_lanes = TAIL_W'(sum_beat.ctl.md_bytes[6:3] -
      (sum_beat.ctl.guard32 ? LANES_W'(PI_LANES_32) : LANES_W'(PI_LANES_16)));

  always_comb begin
    for (int lanes = 0; lanes < ADVANCE_STEPS; lanes++) begin
      tail16[lanes] = crc16_mul_state(CRC16_TAIL[lanes], data_crc16);
      tail32[lanes] = crc32_mul_state(CRC32_TAIL[lanes], data_crc32);
    end
  end

  assign sum_guard16 = tail16[sum_tail_lanes] ^ meta_crc16;
  assign sum_guard32 = crc32_finish(tail32[sum_tail_lanes] ^ meta_crc32);

  always_ff @(posedge clk) begin
    if (final_load) begin
      final_beat <= sum_beat;
      final_pi_head <= sum_pi_head;
    end
    if (final_load && sum_beat.last) begin
      block_guard <= sum_beat.ctl.guard32 ? sum_guard32 : CRC32_W'(sum_guard16);
    end
  end

  // Keep the first PI lane of a 32b Guard block for the check on its last beat
  always_ff @(posedge clk) begin
    if (check_load && final_pi_head) begin
      pi_head_lane <= final_beat.meta;
    end
  end

  // Split the stored PI into its fields
  assign stored16 = lane_swap(final_beat.meta);
  assign stored32 = {lane_swap(pi_head_lane), lane_swap(final_beat.meta)};

  always_comb begin
    if (final_beat.ctl.guard32) begin
      stored_guard = stored32[PI32_W-1-:CRC32_W];
      stored_app = stored32[PI_REF_W+:APP_W];
      stored_ref = stored32[PI_REF_W-1:0];
      expect_ref = final_beat.ctl.ref_tag;
      stored_ref_ones = &stored32[PI_REF_W-1:0];
    end else begin
      stored_guard = CRC32_W'(stored16[LANE_W-1-:CRC16_W]);
      stored_app = stored16[REF16_W+:APP_W];
      stored_ref = PI_REF_W'(stored16[REF16_W-1:0]);
      expect_ref = PI_REF_W'(final_beat.ctl.ref_tag[REF16_W-1:0]);
      stored_ref_ones = &stored16[REF16_W-1:0];
    end
  end

  // Compare the stored PI on the last beat
  assign type_1_or_2 = (final_beat.ctl.pi_type == PI_TYPE_1) ||
      (final_beat.ctl.pi_type == PI_TYPE_2);
  assign escaped = (stored_app == APP_ESCAPE) &&
      (type_1_or_2 || ((final_beat.ctl.pi_type == PI_TYPE_3) && stored_ref_ones));

  always_comb begin
    final_err = '0;
    if ((final_beat.ctl.mode == PI_CHECK) && final_beat.last && !escaped) begin
      final_err.guard = final_beat.ctl.chk_guard && (stored_guard != block_guard);
      final_err.app = final_beat.ctl.chk_app &&
          (((stored_app ^ final_beat.ctl.app_tag) & final_beat.ctl.app_mask) != '0);
      final_err.ref_tag = final_beat.ctl.chk_ref && type_1_or_2 && (stored_ref != expect_ref);
    end
  end

  always_ff @(posedge clk) begin
    if (check_load) begin
      check_beat <= final_beat;
      check_pi_head <= final_pi_head;
      check_err <= final_err;
    end
  end

  // Build the inserted PI lane
  always_comb begin
    if (check_beat.ctl.guard32) begin
      if (check_pi_head) begin
        insert_lane = lane_swap({block_guard, check_beat.ctl.app_tag,
                                 check_beat.ctl.ref_tag[PI_REF_W-1-:REF_HEAD_W]});
      end else begin
        insert_lane = lane_swap(check_beat.ctl.ref_tag[LANE_W-1:0]);
      end
    end else begin
      insert_lane = lane_swap({block_guard[CRC16_W-1:0], check_beat.ctl.app_tag,
                               check_beat.ctl.ref_tag[REF16_W-1:0]});
    end
  end

  assign check_meta = (check_insert && (check_pi_head || check_beat.last)) ?
      insert_lane : check_beat.meta;

  // Register the output
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q  <= check_beat.data;
      out_meta_q  <= check_meta;
      out_first_q <= check_beat.first;
      out_last_q  <= check_beat.last;
      out_user_q  <= check_beat.user;
      out_err_q   <= check_err;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_meta  = out_meta_q;
  assign out_first = out_first_q;
  assign out_last  = out_last_q;
  assign out_user  = out_user_q;
  assign out_err   = out_err_q;

`ifndef SYNTHESIS
  logic [INDEX_W-1:0] out_index;
  logic [INDEX_W-1:0] in_last_index;
  logic [COUNT_W-1:0] in_pi_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index <= '0;
    end else if (out_valid && out_ready) begin
      out_index <= out_last ? '0 : out_index + 1'b1;
    end
  end

  assign in_last_index = in_ctl.lba_4k ? INDEX_W'(BEATS_4K - 1) : INDEX_W'(BEATS_512 - 1);
  assign in_pi_bytes   = in_ctl.guard32 ? COUNT_W'(PI_BYTES_32) : COUNT_W'(PI_BYTES_16);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      {in_data, in_meta, in_first, in_last, in_ctl, in_user}
  ))
  else $error("fxn_pi: input beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      {out_data, out_meta, out_first, out_last, out_user, out_err}
  ))
  else $error("fxn_pi: output beat changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> (in_first == (next_index == '0)) &&
      (in_last == (next_index == in_last_index)))
  else $error("fxn_pi: input first or last out of step with the block length");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && (next_index != '0) |-> (in_ctl == capture_beat.ctl) &&
      (in_user == capture_beat.user))
  else $error("fxn_pi: control changed inside a block");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && (in_ctl.mode != PI_PASS) |-> (in_ctl.md_bytes[2:0] == '0) &&
      (COUNT_W'(in_ctl.md_bytes) <= COUNT_W'(MD_MAX)) &&
      (COUNT_W'(in_ctl.md_bytes) >= in_pi_bytes))
  else $error("fxn_pi: metadata size can't hold the PI");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_first == (out_index == '0)))
  else $error("fxn_pi: output first out of step with the block");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_last |-> out_err == '0)
  else $error("fxn_pi: error flags before the last beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      final_load && sum_beat.last |-> !(check_valid && check_beat.last && !out_load))
  else $error("fxn_pi: block guard replaced while its last beat waits");
`endif

endmodule
