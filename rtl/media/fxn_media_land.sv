// Media read landing checks

module fxn_media_land
  import fxn_pkg::*;
  import fxn_media_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ns_cfg_t                           ns_cfg           [CFG.num_ns],
    // Requests as they are sent
    input  logic                              info_write_en,
    input  tag_t                              info_write_tag,
    input  media_tag_info_t                   info_write_data,
    // Protection settings of read pieces, by tag
    input  logic                              pi_set_valid,
    input  tag_t                              pi_set_tag,
    input  pi_ctl_t                           pi_set_ctl,
    input  pi_ctl_t                           pi_set_check_ctl,
    // Read beats from the port
    input  logic                              beat_valid,
    output logic                              beat_pop,
    input  media_rd_beat_t                    beat_head,
    // Checked beats, with the write-side check result beside them
    output logic                              pi_out_valid,
    input  logic                              pi_out_ready,
    output logic            [    HDATA_W-1:0] pi_out_data,
    output logic            [     META_W-1:0] pi_out_meta,
    output logic                              pi_out_last,
    output media_pi_user_t                    pi_out_user,
    output pi_err_t                           pi_out_err,
    output pi_err_t                           check_out_err
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned REF_LOW_W = PI_REF_W / 2;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    logic first;
    logic last;
    pi_ctl_t ctl;
    logic carry;
    pi_ctl_t check_ctl;
    logic check_carry;
    media_pi_user_t user;
  } land_beat_t;

  logic take_beat;
  logic first_free;
  logic first_valid;
  logic packet_start;
  logic first_start;
  media_rd_beat_t first_item;
  media_tag_info_t first_info;
  pi_ctl_t first_ctl;
  pi_ctl_t block_ctl;
  logic [NS_IDX_W-1:0] first_ns;
  logic first_dulbe;
  logic [31:0] first_pattern;
  logic first_fill;
  logic first_error;
  logic [REF_LOW_W:0] ref_low_sum;
  land_beat_t land_in;
  land_beat_t land_beat;
  logic land_ready;
  logic land_valid;
  pi_ctl_t land_ctl;
  logic pi_in_ready;
  logic pi_out_first;
  pi_ctl_t first_check_ctl;
  pi_ctl_t block_check_ctl;
  logic [REF_LOW_W:0] check_low_sum;
  pi_ctl_t land_check_ctl;
  logic check_in_ready;
  logic check_out_valid;
  logic [HDATA_W-1:0] unused_check_data;
  logic [META_W-1:0] unused_check_meta;
  logic unused_check_first;
  logic unused_check_last;
  media_pi_user_t unused_check_user;

  // Move beats through the read pipeline
  assign first_free = !first_valid || land_ready;
  assign take_beat = first_free && beat_valid;
  assign beat_pop = take_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      packet_start <= 1'b1;
    end else begin
      if (first_free) begin
        first_valid <= take_beat;
      end
      if (take_beat) begin
        packet_start <= beat_head.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      first_item  <= beat_head;
      first_start <= packet_start;
    end
  end

  // Record each outstanding tag
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(media_tag_info_t))
  ) u_info (
      .clk(clk),
      .write_en(info_write_en),
      .write_addr(TAG_IDX_W'(info_write_tag)),
      .write_data(info_write_data),
      .read_en(take_beat),
      .read_addr(TAG_IDX_W'(beat_head.tag)),
      .read_data(first_info)
  );

  // Protection settings of each read tag
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(pi_ctl_t))
  ) u_pi_set (
      .clk(clk),
      .write_en(pi_set_valid),
      .write_addr(TAG_IDX_W'(pi_set_tag)),
      .write_data(pi_set_ctl),
      .read_en(take_beat),
      .read_addr(TAG_IDX_W'(beat_head.tag)),
      .read_data(first_ctl)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(pi_ctl_t))
  ) u_pi_check_set (
      .clk(clk),
      .write_en(pi_set_valid),
      .write_addr(TAG_IDX_W'(pi_set_tag)),
      .write_data(pi_set_check_ctl),
      .read_en(take_beat),
      .read_addr(TAG_IDX_W'(beat_head.tag)),
      .read_data(first_check_ctl)
  );

  // Apply the namespace rules for deallocated and uncorrectable blocks
  assign first_ns = NS_IDX_W'(first_info.ns);
  assign first_dulbe = ns_cfg[first_ns].dulbe;
  assign first_pattern = ns_cfg[first_ns].read_pattern;
  assign first_fill = first_item.dealloc && !first_dulbe && !first_item.uncorr;
  assign first_error = first_item.uncorr || (first_item.dealloc && first_dulbe);

  // Check only blocks that hold what was written. A filled block never had its PI written, and a
  // failed block already carries its media status.
  assign ref_low_sum = {1'b0, first_ctl.ref_tag[REF_LOW_W-1:0]} + (REF_LOW_W + 1)'(first_item.blk);

  always_comb begin
    block_ctl = first_ctl;
    block_ctl.lba_4k = ns_cfg[first_ns].lba_4k;
    block_ctl.ref_tag[REF_LOW_W-1:0] = ref_low_sum[REF_LOW_W-1:0];
    if (first_fill || first_error || first_ctl.mode != PI_CHECK) begin
      block_ctl.mode = PI_PASS;
    end
  end

  assign land_in.data = first_fill ? {(HDATA_W / 32) {first_pattern}} : first_item.data;
  assign land_in.meta = first_fill ? '0 : first_item.meta;
  assign land_in.first = first_start;
  assign land_in.last = first_item.last;
  assign land_in.ctl = block_ctl;
  assign land_in.carry = ref_low_sum[REF_LOW_W];
  assign land_in.check_ctl = block_check_ctl;
  assign land_in.check_carry = check_low_sum[REF_LOW_W];

  // Set up the write-side checks of a Copy's source block the same way
  assign check_low_sum = {1'b0, first_check_ctl.ref_tag[REF_LOW_W-1:0]} +
      (REF_LOW_W + 1)'(first_item.blk);

  always_comb begin
    block_check_ctl = first_check_ctl;
    block_check_ctl.lba_4k = ns_cfg[first_ns].lba_4k;
    block_check_ctl.ref_tag[REF_LOW_W-1:0] = check_low_sum[REF_LOW_W-1:0];
    if (first_fill || first_error || first_check_ctl.mode != PI_CHECK) begin
      block_check_ctl.mode = PI_PASS;
    end
  end
  assign land_in.user.tag = first_item.tag;
  assign land_in.user.blk = first_item.blk;
  assign land_in.user.error = first_error;
  assign land_in.user.uncorr = first_item.uncorr;

  // Register the beat ahead of the engine and finish the reference tag there. The skid also cuts
  // the engine's stall chain off the port side.
  fxn_lib_skid #(
      .T(land_beat_t)
  ) u_land_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_valid),
      .in_ready(land_ready),
      .in_data(land_in),
      .out_valid(land_valid),
      .out_ready(pi_in_ready),
      .out_data(land_beat)
  );

  always_comb begin
    land_ctl = land_beat.ctl;
    land_ctl.ref_tag[PI_REF_W-1:REF_LOW_W] = land_beat.ctl.ref_tag[PI_REF_W-1:REF_LOW_W] +
        (PI_REF_W - REF_LOW_W)'(land_beat.carry);
    land_check_ctl = land_beat.check_ctl;
    land_check_ctl.ref_tag[PI_REF_W-1:REF_LOW_W] =
        land_beat.check_ctl.ref_tag[PI_REF_W-1:REF_LOW_W] +
        (PI_REF_W - REF_LOW_W)'(land_beat.check_carry);
  end

  // Check protection information as blocks land
  fxn_pi #(
      .CTL_T (pi_ctl_t),
      .USER_T(media_pi_user_t)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(land_valid),
      .in_ready(pi_in_ready),
      .in_data(land_beat.data),
      .in_meta(land_beat.meta),
      .in_first(land_beat.first),
      .in_last(land_beat.last),
      .in_ctl(land_ctl),
      .in_user(land_beat.user),
      .out_valid(pi_out_valid),
      .out_ready(pi_out_ready),
      .out_data(pi_out_data),
      .out_meta(pi_out_meta),
      .out_first(pi_out_first),
      .out_last(pi_out_last),
      .out_user(pi_out_user),
      .out_err(pi_out_err)
  );

  // Check a Copy's source blocks against its destination write beside the read checks. Neither
  // engine inserts here, so both take and give every beat in the same cycles.
  fxn_pi #(
      .CTL_T (pi_ctl_t),
      .USER_T(media_pi_user_t)
  ) u_pi_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(land_valid),
      .in_ready(check_in_ready),
      .in_data(land_beat.data),
      .in_meta(land_beat.meta),
      .in_first(land_beat.first),
      .in_last(land_beat.last),
      .in_ctl(land_check_ctl),
      .in_user(land_beat.user),
      .out_valid(check_out_valid),
      .out_ready(pi_out_ready),
      .out_data(unused_check_data),
      .out_meta(unused_check_meta),
      .out_first(unused_check_first),
      .out_last(unused_check_last),
      .out_user(unused_check_user),
      .out_err(check_out_err)
  );

  logic unused_pi_first;
  assign unused_pi_first = ^{pi_out_first, unused_check_data, unused_check_meta, unused_check_first,
                             unused_check_last, unused_check_user};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid |-> first_info.is_read
      && (first_item.blk <= first_info.nlb))
  else $error("fxn_media_land: read packet index past the request's block count");
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_in_ready == pi_in_ready) && (check_out_valid == pi_out_valid))
  else $error("fxn_media_land: write-side checks out of step with the read checks");
`endif

endmodule
