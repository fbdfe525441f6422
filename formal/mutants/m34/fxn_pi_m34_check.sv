// Protection engine head lane capture check for m34

module fxn_pi_m34_check
  import fxn_pkg::*;
  import fxn_pi_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic    [HDATA_W-1:0] in_data,
    input logic    [ META_W-1:0] in_meta,
    input logic                  in_first,
    input logic                  in_last,
    input pi_ctl_t               in_ctl,
    input logic    [        7:0] in_user,
    input logic                  out_ready
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned BEATS_512 = 8;
  localparam int unsigned BEATS_4K = 64;
  localparam int unsigned PI_BYTES_16 = 8;
  localparam int unsigned PI_BYTES_32 = 16;
  localparam int unsigned MD_MAX = 64;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0]  meta;
    logic               first;
    logic               last;
    pi_ctl_t            ctl;
    logic [7:0]         user;
  } in_beat_t;

  typedef struct packed {
    logic               valid;
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0]  meta;
    logic               first;
    logic               last;
    logic [7:0]         user;
    pi_err_t            err;
  } out_beat_t;

  logic engine_in_ready;
  out_beat_t engine_out;
  in_beat_t in_beat;
  in_beat_t held_beat;
  logic held;
  logic started;
  logic [INDEX_W-1:0] next_index;
  pi_ctl_t block_ctl;
  logic [7:0] block_user;
  logic [INDEX_W-1:0] last_index;
  logic [COUNT_W-1:0] pi_bytes;
  logic take;
  logic [META_W-1:0] mutant_lane;
  logic lane_read;

  assign in_beat = '{
          data: in_data,
          meta: in_meta,
          first: in_first,
          last: in_last,
          ctl: in_ctl,
          user: in_user
      };

  fxn_pi #(
      .CTL_T (pi_ctl_t),
      .USER_T(logic [7:0])
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(engine_in_ready),
      .in_data(in_data),
      .in_meta(in_meta),
      .in_first(in_first),
      .in_last(in_last),
      .in_ctl(in_ctl),
      .in_user(in_user),
      .out_valid(engine_out.valid),
      .out_ready(out_ready),
      .out_data(engine_out.data),
      .out_meta(engine_out.meta),
      .out_first(engine_out.first),
      .out_last(engine_out.last),
      .out_user(engine_out.user),
      .out_err(engine_out.err)
  );

  // Follow the input framing as the engine's own assertions state it
  assign take = in_valid && engine_in_ready;
  assign last_index = in_ctl.lba_4k ? INDEX_W'(BEATS_4K - 1) : INDEX_W'(BEATS_512 - 1);
  assign pi_bytes = in_ctl.guard32 ? COUNT_W'(PI_BYTES_32) : COUNT_W'(PI_BYTES_16);

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held <= rst_n && in_valid && !engine_in_ready;
    held_beat <= in_beat;
    if (!rst_n) begin
      next_index <= '0;
    end else if (take) begin
      next_index <= in_last ? '0 : next_index + 1'b1;
      block_ctl  <= in_ctl;
      block_user <= in_user;
    end
  end

  // Reset in the first cycle only
  assume property (@(posedge clk) rst_n == started);

  // Hold a waiting beat
  assume property (@(posedge clk) !(rst_n && held) || (in_valid && (in_beat == held_beat)));

  // Mark first and last by the block length
  assume property (@(posedge clk) !take || ((in_first == (next_index == '0)) &&
      (in_last == (next_index == last_index))));

  // Keep the settings of a block
  assume property (@(posedge clk) !take || (next_index == '0) ||
      ((in_ctl == block_ctl) && (in_user == block_user)));

  // Give checked and inserted blocks room for their PI
  assume property (@(posedge clk) !take || (in_ctl.mode == PI_PASS) ||
      ((in_ctl.md_bytes[2:0] == '0) && (COUNT_W'(in_ctl.md_bytes) <= COUNT_W'(MD_MAX)) &&
       (COUNT_W'(in_ctl.md_bytes) >= pi_bytes)));

  // Capture the head lane as the mutated enable would
  always_ff @(posedge clk) begin
    if (u_pi.check_load || u_pi.final_pi_head) begin
      mutant_lane <= u_pi.final_beat.meta;
    end
  end

  // The head lane is read only by the check of a 32b Guard block's last beat
  assign lane_read = u_pi.check_load && u_pi.final_beat.last && u_pi.final_beat.ctl.guard32
      && (u_pi.final_beat.ctl.mode == PI_CHECK);

  assert property (@(posedge clk) !rst_n || !lane_read || (mutant_lane == u_pi.pi_head_lane));

endmodule
