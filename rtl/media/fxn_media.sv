// Media backend port

module fxn_media
  import fxn_pkg::*;
  import fxn_media_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type MED_CMD_T = med_cmd_t,
    parameter type PEVT_T = piece_evt_t,
    parameter type MBEAT_T = med_beat_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ns_cfg_t                     ns_cfg              [    CFG.num_ns],
    input  tenant_cfg_t                 tenant_cfg          [CFG.num_tenant],
    // Media commands from the tracker
    input  logic                        med_cmd_valid,
    output logic                        med_cmd_ready,
    input  MED_CMD_T                    med_cmd,
    output logic                        evt_valid,
    input  logic                        evt_ready,
    output PEVT_T                       evt,
    // Outcome of Compare reads, also sent to the data mover's Compare engine
    output logic                        cmp_evt_valid,
    input  logic                        cmp_evt_ready,
    output PEVT_T                       cmp_evt,
    // Protection settings of read pieces, by tag
    input  logic                        pi_set_valid,
    input  tag_t                        pi_set_tag,
    input  pi_ctl_t                     pi_set_ctl,
    // Checks of the write that will store a read's blocks, PI_PASS for every read but a Copy's
    input  pi_ctl_t                     pi_set_check_ctl,
    // Write stream order toward the data mover
    output logic                        wr_go_valid,
    input  logic                        wr_go_ready,
    output tag_t                        wr_go_tag,
    // Read blocks toward the data mover
    output logic                        mbeat_valid,
    input  logic                        mbeat_ready,
    output MBEAT_T                      mbeat,
    // Media request port
    output logic                        med_req_valid,
    input  logic                        med_req_ready,
    output tag_t                        med_req_tag,
    output media_op_e                   med_req_op,
    output ns_t                         med_req_ns,
    output lba_t                        med_req_slba,
    output logic          [  NLB_W-1:0] med_req_nlb,
    output logic                        med_req_fua,
    output logic                        med_req_lr,
    output logic                        med_req_deac,
    // Media response port
    input  logic                        med_rsp_valid,
    output logic                        med_rsp_ready,
    input  tag_t                        med_rsp_tag,
    input  media_status_e               med_rsp_status,
    // Media read stream
    input  logic                        med_rd_tvalid,
    output logic                        med_rd_tready,
    input  logic          [HDATA_W-1:0] med_rd_tdata,
    input  logic          [ META_W-1:0] med_rd_tmeta,
    input  tag_t                        med_rd_tid,
    input  logic                        med_rd_tlast,
    input  logic          [  NLB_W-1:0] med_rd_tuser_blk,
    input  logic                        med_rd_tuser_dealloc,
    input  logic                        med_rd_tuser_uncorr,
    // Backend drain after reset
    output logic                        med_drain_req,
    input  logic                        med_drain_ack,
    output logic                        drain_busy
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned GO_DEPTH = 4;
  localparam int unsigned GO_COUNT_W = $clog2(GO_DEPTH + 1);
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned SEQ_W = MEDIA_SEQ_W;
  // Beats that may sit between the port and the data mover, the protection engine included
  localparam int unsigned STAMP_RANGE = 64;

  typedef enum logic [1:0] {
    DRAIN_START,
    DRAIN_SETTLE,
    DRAIN_ASK,
    DRAIN_DONE
  } drain_state_e;

  drain_state_e drain_state;
  logic port_open;
  logic drain_discard;
  logic beat_in_ready;
  logic beat_take;
  logic rsp_in_ready;

  MED_CMD_T cmd_in;
  logic cmd_in_valid;
  logic cmd_take;
  logic rsp_take;
  logic request_free;
  logic request_fire;
  logic go_push;
  logic [GO_COUNT_W-1:0] go_count;
  logic unused_go_ready;
  tag_t request_tag;
  logic request_is_write;
  logic request_is_compare;
  logic request_is_verify;
  media_tag_info_t request_info;

  media_rd_beat_t beat_in;
  logic beat_valid;
  logic beat_pop;
  media_rd_beat_t beat_head;
  media_rsp_t rsp_in;
  logic rsp_valid;
  logic rsp_pop;
  media_rsp_t rsp_head;
  logic [RSP_COUNT_W-1:0] unused_rsp_count;
  logic [SEQ_W-1:0] in_seq;
  logic [SEQ_W-1:0] handed_seq;
  logic [SEQ_W-1:0] seq_gap;
  logic rsp_eligible;
  logic beat_handed;

  logic pi_out_valid;
  logic pi_out_ready;
  logic [HDATA_W-1:0] pi_out_data;
  logic [META_W-1:0] pi_out_meta;
  logic pi_out_last;
  media_pi_user_t pi_out_user;
  pi_err_t pi_out_err;
  pi_err_t check_out_err;


  // Drain the backend after reset
  // Ready stays high through the drain and what arrives is dropped, because a beat or response
  // offered before the reset can't be withdrawn and the acknowledge waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state <= DRAIN_START;
      drain_discard <= 1'b0;
      port_open <= 1'b0;
      med_drain_req <= 1'b0;
    end else begin
      case (drain_state)
        DRAIN_START: begin
          drain_discard <= 1'b1;
          drain_state   <= DRAIN_SETTLE;
        end
        DRAIN_SETTLE: begin
          if (!med_drain_ack) begin
            med_drain_req <= 1'b1;
            drain_state   <= DRAIN_ASK;
          end
        end
        DRAIN_ASK: begin
          if (med_drain_ack) begin
            med_drain_req <= 1'b0;
            drain_discard <= 1'b0;
            port_open <= 1'b1;
            drain_state <= DRAIN_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  assign drain_busy = !port_open;

  // Queue commands by tenant and pick them in round robin under MEDIA_CAP
  assign rsp_take   = med_rsp_valid && med_rsp_ready && port_open;

  fxn_media_queue #(
      .CFG(CFG),
      .MED_CMD_T(MED_CMD_T),
      .GO_DEPTH(GO_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .open(port_open),
      .cmd_valid(med_cmd_valid),
      .cmd_ready(med_cmd_ready),
      .cmd(med_cmd),
      .out_valid(cmd_in_valid),
      .out_ready(cmd_take),
      .out_cmd(cmd_in),
      .go_count(go_count),
      .write_fire(go_push),
      .rsp_take(rsp_take),
      .rsp_tag(med_rsp_tag)
  );

  logic unused_cmd_tenant;
  assign unused_cmd_tenant = ^cmd_in.tenant;

  // Load the request register. The pick has kept a wr_go entry for every write.
  assign request_free = !med_req_valid || med_req_ready;
  assign cmd_take = cmd_in_valid && request_free;
  assign request_fire = med_req_valid && med_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_req_valid <= 1'b0;
    end else if (request_free) begin
      med_req_valid <= cmd_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      request_tag <= cmd_in.tag;
      request_is_write <= (cmd_in.op == POP_WRITE);
      request_is_compare <= (cmd_in.op == POP_COMPARE) || (cmd_in.op == POP_CAW);
      request_is_verify <= (cmd_in.op == POP_VERIFY);
      med_req_ns <= cmd_in.ns;
      med_req_slba <= cmd_in.slba;
      med_req_nlb <= cmd_in.nlb;
      med_req_fua <= cmd_in.fua;
      med_req_lr <= cmd_in.lr;
      med_req_deac <= cmd_in.deac;
      case (cmd_in.op)
        POP_WRITE: med_req_op <= MOP_WRITE;
        POP_FLUSH: med_req_op <= MOP_FLUSH;
        POP_WRITE_ZEROES: med_req_op <= MOP_WRITE_ZEROES;
        POP_WRITE_UNCORR: med_req_op <= MOP_WRITE_UNCORR;
        POP_DEALLOCATE: med_req_op <= MOP_DEALLOCATE;
        default: med_req_op <= MOP_READ;
      endcase
    end
  end

  assign med_req_tag = request_tag;

  // Release writes to the data mover in request order
  assign go_push = request_fire && request_is_write;

  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(GO_DEPTH)
  ) u_go (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(go_push),
      .in_ready(unused_go_ready),
      .in_data(request_tag),
      .out_valid(wr_go_valid),
      .out_ready(wr_go_ready),
      .out_data(wr_go_tag),
      .count(go_count)
  );

  // Record each outstanding tag
  assign request_info.is_read = (med_req_op == MOP_READ);
  assign request_info.ns = med_req_ns;
  assign request_info.nlb = med_req_nlb;

  // Register read beats and responses at the port
  assign beat_in.data = med_rd_tdata;
  assign beat_in.meta = med_rd_tmeta;
  assign beat_in.tag = med_rd_tid;
  assign beat_in.last = med_rd_tlast;
  assign beat_in.blk = med_rd_tuser_blk;
  assign beat_in.dealloc = med_rd_tuser_dealloc;
  assign beat_in.uncorr = med_rd_tuser_uncorr;

  assign beat_take = med_rd_tvalid && port_open && beat_in_ready;
  assign med_rd_tready = drain_discard || (port_open && beat_in_ready);

  fxn_lib_skid #(
      .T(media_rd_beat_t)
  ) u_beat_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(med_rd_tvalid && port_open),
      .in_ready(beat_in_ready),
      .in_data(beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data(beat_head)
  );

  // Stamp each response with the beats taken so far, so it never passes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq <= '0;
      handed_seq <= '0;
    end else begin
      if (beat_take) begin
        in_seq <= in_seq + 1'b1;
      end
      if (beat_handed) begin
        handed_seq <= handed_seq + 1'b1;
      end
    end
  end

  assign rsp_in.tag = med_rsp_tag;
  assign rsp_in.status = med_rsp_status;
  assign rsp_in.seq = in_seq + SEQ_W'(med_rd_tvalid && med_rd_tready);
  assign med_rsp_ready = drain_discard || (port_open && rsp_in_ready);

  fxn_lib_fifo #(
      .T(media_rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(med_rsp_valid && port_open),
      .in_ready(rsp_in_ready),
      .in_data(rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data(rsp_head),
      .count(unused_rsp_count)
  );

  // Hold a response until the data mover has taken every beat stamped before it. Responses run
  // beside the beats rather than in their pipeline, so one-block reads keep the stream full.
  assign seq_gap = rsp_head.seq - handed_seq;
  assign rsp_eligible = (seq_gap == '0) || seq_gap[SEQ_W-1];

  // Check protection information as blocks land
  fxn_media_land #(
      .CFG(CFG)
  ) u_land (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .info_write_en(request_fire),
      .info_write_tag(request_tag),
      .info_write_data(request_info),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .pi_set_check_ctl(pi_set_check_ctl),
      .beat_valid(beat_valid),
      .beat_pop(beat_pop),
      .beat_head(beat_head),
      .pi_out_valid(pi_out_valid),
      .pi_out_ready(pi_out_ready),
      .pi_out_data(pi_out_data),
      .pi_out_meta(pi_out_meta),
      .pi_out_last(pi_out_last),
      .pi_out_user(pi_out_user),
      .pi_out_err(pi_out_err),
      .check_out_err(check_out_err)
  );

  // Record failures, map responses to statuses and hand both on
  fxn_media_record #(
      .CFG(CFG),
      .PEVT_T(PEVT_T),
      .MBEAT_T(MBEAT_T)
  ) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .request_fire(request_fire),
      .request_tag(request_tag),
      .request_is_compare(request_is_compare),
      .request_is_verify(request_is_verify),
      .pi_out_valid(pi_out_valid),
      .pi_out_ready(pi_out_ready),
      .pi_out_data(pi_out_data),
      .pi_out_meta(pi_out_meta),
      .pi_out_last(pi_out_last),
      .pi_out_user(pi_out_user),
      .pi_out_err(pi_out_err),
      .check_out_err(check_out_err),
      .rsp_valid(rsp_valid),
      .rsp_eligible(rsp_eligible),
      .rsp_pop(rsp_pop),
      .rsp_head(rsp_head),
      .beat_handed(beat_handed),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .cmp_evt_valid(cmp_evt_valid),
      .cmp_evt_ready(cmp_evt_ready),
      .cmp_evt(cmp_evt)
  );

`ifndef SYNTHESIS
  logic [NUM_TAG-1:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (med_rsp_valid && med_rsp_ready && port_open) begin
        outstanding[TAG_IDX_W'(med_rsp_tag)] <= 1'b0;
      end
      if (request_fire) begin
        outstanding[TAG_IDX_W'(request_tag)] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      request_fire |-> !outstanding[TAG_IDX_W'(request_tag)])
  else $error("fxn_media: request tag already outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_rsp_valid && port_open |-> outstanding[TAG_IDX_W'(med_rsp_tag)])
  else $error("fxn_media: response for a tag that is not outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_rd_tvalid && port_open |-> outstanding[TAG_IDX_W'(med_rd_tid)])
  else $error("fxn_media: read packet for a tag that is not outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_req_valid && !med_req_ready |=> med_req_valid && $stable(
      med_req_tag
  ) && $stable(
      med_req_slba
  ) && $stable(
      med_req_nlb
  ) && $stable(
      med_req_op
  ))
  else $error("fxn_media: request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_rd_tvalid && !med_rd_tready |=> med_rd_tvalid && $stable(
      med_rd_tid
  ))
  else $error("fxn_media: read stream beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n)
      request_fire && request_is_verify |-> med_req_op == MOP_READ)
  else $error("fxn_media: Verify sent as other than a media read");
  assert property (@(posedge clk) disable iff (!rst_n) !port_open |-> !med_req_valid && !wr_go_valid)
  else $error("fxn_media: request or write released before the drain ended");
  assert property (@(posedge clk) disable iff (!rst_n) !port_open |-> !beat_valid && !rsp_valid)
  else $error("fxn_media: beat or response kept during the drain");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_drain_req && !med_drain_ack |=> med_drain_req)
  else $error("fxn_media: drain request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(med_drain_ack) |-> med_drain_req)
  else $error("fxn_media: drain acknowledge without a request");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(med_drain_req) |-> !med_drain_ack)
  else $error("fxn_media: drain requested under an old acknowledge");
  assert property (@(posedge clk) disable iff (!rst_n) go_push |-> unused_go_ready)
  else $error("fxn_media: wr_go queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> (seq_gap[SEQ_W-1]
      || (seq_gap <= SEQ_W'(STAMP_RANGE))))
  else $error("fxn_media: response stamp out of range");
`endif

endmodule
