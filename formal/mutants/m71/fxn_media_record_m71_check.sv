// Media record miter for m71

module fxn_media_record_m71_check
  import fxn_pkg::*;
  import fxn_media_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
) (
    input logic                         clk,
    input logic                         request_fire,
    input tag_t                         request_tag,
    input logic                         request_is_compare,
    input logic                         request_is_verify,
    input logic                         pi_out_valid,
    input logic         [  HDATA_W-1:0] pi_out_data,
    input logic         [   META_W-1:0] pi_out_meta,
    input logic                         pi_out_last,
    input media_pi_user_t               pi_out_user,
    input pi_err_t                      pi_out_err,
    input pi_err_t                      check_out_err,
    input logic                         rsp_valid,
    input logic                         rsp_eligible,
    input media_rsp_t                   rsp_head,
    input logic                         mbeat_ready,
    input logic                         evt_ready,
    input logic                         cmp_evt_ready
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);

  // Outputs of one design
  typedef struct packed {
    logic       pi_out_ready;
    logic       rsp_pop;
    logic       beat_handed;
    logic       mbeat_valid;
    med_beat_t  mbeat;
    logic       evt_valid;
    piece_evt_t evt;
    logic       cmp_evt_valid;
    piece_evt_t cmp_evt;
  } outs_t;

  outs_t orig_out;
  outs_t mut_out;
  logic rst_n;
  logic started;
  logic same;
  logic split;
  logic seen;
  logic record_tb;
  logic state_equal;
  logic [NUM_TAG-1:0] entry_equal;
  logic [NLB_W-1:0] stored_t;

  // The symbolic tag and block, any value held from the start
  tag_t t_tag;
  logic [NLB_W-1:0] t_blk;

  always_ff @(posedge clk) begin
    t_tag <= t_tag;
    t_blk <= t_blk;
  end

  fxn_media_record #(
      .CFG(CFG)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .request_fire(request_fire),
      .request_tag(request_tag),
      .request_is_compare(request_is_compare),
      .request_is_verify(request_is_verify),
      .pi_out_valid(pi_out_valid),
      .pi_out_ready(orig_out.pi_out_ready),
      .pi_out_data(pi_out_data),
      .pi_out_meta(pi_out_meta),
      .pi_out_last(pi_out_last),
      .pi_out_user(pi_out_user),
      .pi_out_err(pi_out_err),
      .check_out_err(check_out_err),
      .rsp_valid(rsp_valid),
      .rsp_eligible(rsp_eligible),
      .rsp_pop(orig_out.rsp_pop),
      .rsp_head(rsp_head),
      .beat_handed(orig_out.beat_handed),
      .mbeat_valid(orig_out.mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(orig_out.mbeat),
      .evt_valid(orig_out.evt_valid),
      .evt_ready(evt_ready),
      .evt(orig_out.evt),
      .cmp_evt_valid(orig_out.cmp_evt_valid),
      .cmp_evt_ready(cmp_evt_ready),
      .cmp_evt(orig_out.cmp_evt)
  );

  fxn_media_record_mutant #(
      .CFG(CFG)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .request_fire(request_fire),
      .request_tag(request_tag),
      .request_is_compare(request_is_compare),
      .request_is_verify(request_is_verify),
      .pi_out_valid(pi_out_valid),
      .pi_out_ready(mut_out.pi_out_ready),
      .pi_out_data(pi_out_data),
      .pi_out_meta(pi_out_meta),
      .pi_out_last(pi_out_last),
      .pi_out_user(pi_out_user),
      .pi_out_err(pi_out_err),
      .check_out_err(check_out_err),
      .rsp_valid(rsp_valid),
      .rsp_eligible(rsp_eligible),
      .rsp_pop(mut_out.rsp_pop),
      .rsp_head(rsp_head),
      .beat_handed(mut_out.beat_handed),
      .mbeat_valid(mut_out.mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mut_out.mbeat),
      .evt_valid(mut_out.evt_valid),
      .evt_ready(evt_ready),
      .evt(mut_out.evt),
      .cmp_evt_valid(mut_out.cmp_evt_valid),
      .cmp_evt_ready(cmp_evt_ready),
      .cmp_evt(mut_out.cmp_evt)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Tags are in range, as every 9-bit tag is in the full configuration
  assume property (@(posedge clk) !pi_out_valid || (32'(pi_out_user.tag) < NUM_TAG));
  assume property (@(posedge clk) 32'(t_tag) < NUM_TAG);

  // The contract: the symbolic block is recorded once until its tag is requested again
  assign record_tb = u_orig.record_leave && (u_orig.record_user.tag == t_tag) &&
      (u_orig.record_user.blk == t_blk);

  always_ff @(posedge clk) begin
    if (!rst_n || (request_fire && (request_tag == t_tag))) begin
      seen <= 1'b0;
    end else if (record_tb) begin
      seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) !rst_n || !(seen && record_tb));

  // The designs split only where their record_fail differs on a record
  assign split = u_orig.record_leave && (u_orig.record_fail != u_mut.record_fail);

  initial same = 1'b1;

  always_ff @(posedge clk) begin
    if (split) begin
      same <= 1'b0;
    end
  end

  // Every register of the two designs
  for (genvar e = 0; e < NUM_TAG; e++) begin : g_entry
    assign entry_equal[e] =
        (u_orig.u_fail.g_flops.storage[e] == u_mut.u_fail.g_flops.storage[e]) &&
        (u_orig.u_fail_rsp.g_flops.storage[e] == u_mut.u_fail_rsp.g_flops.storage[e]);
  end

  assign state_equal = (&entry_equal)
      && (u_orig.record_stored == u_mut.record_stored)
      && (u_orig.rsp_record == u_mut.rsp_record)
      && (u_orig.record_valid == u_mut.record_valid)
      && (u_orig.record_data == u_mut.record_data)
      && (u_orig.record_meta == u_mut.record_meta)
      && (u_orig.record_user == u_mut.record_user)
      && (u_orig.record_last == u_mut.record_last)
      && (u_orig.record_pi_fail == u_mut.record_pi_fail)
      && (u_orig.record_pi_kind == u_mut.record_pi_kind)
      && (u_orig.forward_valid == u_mut.forward_valid)
      && (u_orig.forward_tag == u_mut.forward_tag)
      && (u_orig.forward_fail == u_mut.forward_fail)
      && (u_orig.failed == u_mut.failed)
      && (u_orig.rsp_stage_valid == u_mut.rsp_stage_valid)
      && (u_orig.rsp_stage_tag == u_mut.rsp_stage_tag)
      && (u_orig.rsp_stage_status == u_mut.rsp_stage_status)
      && (u_orig.compare_tags == u_mut.compare_tags)
      && (u_orig.verify_tags == u_mut.verify_tags)
      && (u_orig.u_mbeat_skid.accepting == u_mut.u_mbeat_skid.accepting)
      && (u_orig.u_mbeat_skid.count == u_mut.u_mbeat_skid.count)
      && (u_orig.u_mbeat_skid.g_flops.write_ptr == u_mut.u_mbeat_skid.g_flops.write_ptr)
      && (u_orig.u_mbeat_skid.g_flops.read_ptr == u_mut.u_mbeat_skid.g_flops.read_ptr)
      && (u_orig.u_mbeat_skid.g_flops.storage[0] == u_mut.u_mbeat_skid.g_flops.storage[0])
      && (u_orig.u_mbeat_skid.g_flops.storage[1] == u_mut.u_mbeat_skid.g_flops.storage[1])
      && (u_orig.u_evt_skid.accepting == u_mut.u_evt_skid.accepting)
      && (u_orig.u_evt_skid.count == u_mut.u_evt_skid.count)
      && (u_orig.u_evt_skid.g_flops.write_ptr == u_mut.u_evt_skid.g_flops.write_ptr)
      && (u_orig.u_evt_skid.g_flops.read_ptr == u_mut.u_evt_skid.g_flops.read_ptr)
      && (u_orig.u_evt_skid.g_flops.storage[0] == u_mut.u_evt_skid.g_flops.storage[0])
      && (u_orig.u_evt_skid.g_flops.storage[1] == u_mut.u_evt_skid.g_flops.storage[1])
      && (u_orig.u_cmp_evt_skid.accepting == u_mut.u_cmp_evt_skid.accepting)
      && (u_orig.u_cmp_evt_skid.count == u_mut.u_cmp_evt_skid.count)
      && (u_orig.u_cmp_evt_skid.g_flops.write_ptr == u_mut.u_cmp_evt_skid.g_flops.write_ptr)
      && (u_orig.u_cmp_evt_skid.g_flops.read_ptr == u_mut.u_cmp_evt_skid.g_flops.read_ptr)
      && (u_orig.u_cmp_evt_skid.g_flops.storage[0] == u_mut.u_cmp_evt_skid.g_flops.storage[0])
      && (u_orig.u_cmp_evt_skid.g_flops.storage[1] == u_mut.u_cmp_evt_skid.g_flops.storage[1]);

  // Both designs power up in the same state
  assume property (@(posedge clk) started || state_equal);

  // Lowest failing block the original holds for the symbolic tag
  assign stored_t = u_orig.u_fail.g_flops.storage[TAG_IDX_W'(t_tag)];

  // A record in the stage has its tag in range
  assert property (@(posedge clk) !rst_n || !u_orig.record_valid ||
      (32'(u_orig.record_user.tag) < NUM_TAG));

  // A record of the symbolic tag compares against what is stored for it
  assert property (@(posedge clk) !rst_n || !u_orig.record_valid ||
      (u_orig.record_user.tag != t_tag) || (u_orig.record_lowest == stored_t));

  // A recorded failure of the symbolic block was recorded since its tag's last request
  assert property (@(posedge clk) !rst_n || !u_orig.failed[TAG_IDX_W'(t_tag)] ||
      (stored_t != t_blk) || seen);

  // Until a split the two designs hold the same state and give the same outputs
  assert property (@(posedge clk) !same || state_equal);
  assert property (@(posedge clk) !same || (orig_out == mut_out));

  // No split happens at a record of the symbolic block
  assert property (@(posedge clk) !rst_n || !same || !record_tb ||
      (u_orig.record_fail == u_mut.record_fail));

endmodule
