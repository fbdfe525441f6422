// Media read records and responses

module fxn_media_record
  import fxn_pkg::*;
  import fxn_media_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type PEVT_T = piece_evt_t,
    parameter type MBEAT_T = med_beat_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Requests as they are sent
    input  logic                              request_fire,
    input  tag_t                              request_tag,
    input  logic                              request_is_compare,
    input  logic                              request_is_verify,
    // Checked beats from the landing checks
    input  logic                              pi_out_valid,
    output logic                              pi_out_ready,
    input  logic            [    HDATA_W-1:0] pi_out_data,
    input  logic            [     META_W-1:0] pi_out_meta,
    input  logic                              pi_out_last,
    input  media_pi_user_t                    pi_out_user,
    input  pi_err_t                           pi_out_err,
    input  pi_err_t                           check_out_err,
    // Responses from the port, each once the beats stamped before it have been handed on
    input  logic                              rsp_valid,
    input  logic                              rsp_eligible,
    output logic                              rsp_pop,
    input  media_rsp_t                        rsp_head,
    output logic                              beat_handed,
    // Read blocks toward the data mover
    output logic                              mbeat_valid,
    input  logic                              mbeat_ready,
    output MBEAT_T                            mbeat,
    // Piece events toward the tracker and the Compare engine
    output logic                              evt_valid,
    input  logic                              evt_ready,
    output PEVT_T                             evt,
    output logic                              cmp_evt_valid,
    input  logic                              cmp_evt_ready,
    output PEVT_T                             cmp_evt
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);

  // Verify blocks are checked and recorded like any read, then dropped at the output
  typedef struct packed {
    logic drop;
    med_beat_t beat;
  } out_beat_t;

  logic mbeat_room;
  logic evt_room;
  logic tracker_room;
  logic compare_room;
  logic [NUM_TAG-1:0] compare_tags;
  logic [NUM_TAG-1:0] verify_tags;
  out_beat_t record_out;
  out_beat_t skid_out;
  logic skid_valid;
  logic skid_ready;
  piece_evt_t cmp_evt_out;
  logic pi_out_take;
  logic record_free;
  logic record_leave;
  logic record_valid;
  logic [HDATA_W-1:0] record_data;
  logic [META_W-1:0] record_meta;
  media_pi_user_t record_user;
  logic record_last;
  logic record_pi_fail;
  media_fail_kind_e record_pi_kind;
  media_fail_kind_e record_kind;
  media_fail_t record_entry;
  logic [NLB_W-1:0] record_stored;
  logic [NLB_W-1:0] record_lowest;
  logic record_failed;
  logic record_error;
  logic record_fail;
  med_beat_t record_beat;
  logic [NUM_TAG-1:0] failed;
  logic forward_valid;
  tag_t forward_tag;
  logic [NLB_W-1:0] forward_fail;
  logic rsp_stage_free;
  logic rsp_stage_valid;
  tag_t rsp_stage_tag;
  media_status_e rsp_stage_status;
  media_fail_t rsp_record;
  logic rsp_failed;
  status_t rsp_status;
  piece_evt_t rsp_evt;
  med_beat_t mbeat_out;
  piece_evt_t evt_out;

  assign mbeat = mbeat_out;
  assign evt = evt_out;
  assign beat_handed = skid_valid && skid_ready;

  // The stamp is used at the port, where the response is held back
  logic unused_stamp;
  assign unused_stamp = ^rsp_head.seq;

  // Take checked beats into the record stage
  assign record_free  = !record_valid || mbeat_room;
  assign pi_out_ready = record_free;
  assign pi_out_take  = pi_out_valid && pi_out_ready;
  assign record_leave = record_valid && mbeat_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else if (record_free) begin
      record_valid <= pi_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pi_out_take) begin
      record_data <= pi_out_data;
      record_meta <= pi_out_meta;
      record_user <= pi_out_user;
      record_last <= pi_out_last;
      record_pi_fail <= pi_out_last && ((pi_out_err != '0) || (check_out_err != '0));
      if (pi_out_err.guard) begin
        record_pi_kind <= FAIL_GUARD;
      end else if (pi_out_err.app) begin
        record_pi_kind <= FAIL_APP;
      end else if (pi_out_err.ref_tag) begin
        record_pi_kind <= FAIL_REF;
      end else if (check_out_err.guard) begin
        record_pi_kind <= FAIL_GUARD;
      end else if (check_out_err.app) begin
        record_pi_kind <= FAIL_APP;
      end else begin
        record_pi_kind <= FAIL_REF;
      end
    end
  end

  // Track the lowest failing block of each tag
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH(NLB_W)
  ) u_fail (
      .clk(clk),
      .write_en(record_leave && record_fail),
      .write_addr(TAG_IDX_W'(record_user.tag)),
      .write_data(record_user.blk),
      .read_en(pi_out_take),
      .read_addr(TAG_IDX_W'(pi_out_user.tag)),
      .read_data(record_stored)
  );

  // Copy of the failure kind for the response path
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(media_fail_t))
  ) u_fail_rsp (
      .clk(clk),
      .write_en(record_leave && record_fail),
      .write_addr(TAG_IDX_W'(record_user.tag)),
      .write_data(record_entry),
      .read_en(rsp_pop),
      .read_addr(TAG_IDX_W'(rsp_head.tag)),
      .read_data(rsp_record)
  );

  // Forward a failure written in the cycle its read was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else if (pi_out_take) begin
      forward_valid <= record_leave && record_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (pi_out_take) begin
      forward_tag  <= record_user.tag;
      forward_fail <= record_user.blk;
    end
  end

  assign record_lowest = (forward_valid && (forward_tag == record_user.tag)) ? forward_fail :
      record_stored;
  assign record_failed = failed[TAG_IDX_W'(record_user.tag)];

  // Media flags of a block come before its protection checks
  always_comb begin
    if (record_user.error) begin
      record_kind = record_user.uncorr ? FAIL_UNCORR : FAIL_DEALLOC;
    end else begin
      record_kind = record_pi_kind;
    end
  end

  assign record_error = record_user.error || record_pi_fail;
  assign record_entry.blk = record_user.blk;
  assign record_entry.kind = record_kind;
  assign record_fail = record_error && (!record_failed || (record_user.blk < record_lowest));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      if (record_leave && record_fail) begin
        failed[TAG_IDX_W'(record_user.tag)] <= 1'b1;
      end
      if (request_fire) begin
        failed[TAG_IDX_W'(request_tag)] <= 1'b0;
      end
    end
  end

  assign record_beat.data = record_data;
  assign record_beat.meta = record_meta;
  assign record_beat.tag = record_user.tag;
  assign record_beat.blk_idx = record_user.blk;
  assign record_beat.err = record_error;
  assign record_beat.last = record_last;

  // Take a response and read its failure record
  assign rsp_stage_free = !rsp_stage_valid || evt_room;
  assign rsp_pop = rsp_valid && rsp_eligible && rsp_stage_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stage_valid <= 1'b0;
    end else if (rsp_stage_free) begin
      rsp_stage_valid <= rsp_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_pop) begin
      rsp_stage_tag <= rsp_head.tag;
      rsp_stage_status <= rsp_head.status;
    end
  end

  // Map the response to a completion status
  assign rsp_failed = failed[TAG_IDX_W'(rsp_stage_tag)];

  always_comb begin
    if (rsp_failed) begin
      case (rsp_record.kind)
        FAIL_UNCORR: rsp_status = make_status(SCT_MEDIA, SC_UNRECOVERED_READ, 1'b0);
        FAIL_GUARD: rsp_status = make_status(SCT_MEDIA, SC_GUARD_CHECK, 1'b0);
        FAIL_APP: rsp_status = make_status(SCT_MEDIA, SC_APPTAG_CHECK, 1'b0);
        FAIL_REF: rsp_status = make_status(SCT_MEDIA, SC_REFTAG_CHECK, 1'b0);
        default: rsp_status = make_status(SCT_MEDIA, SC_DEALLOCATED, 1'b0);
      endcase
    end else begin
      case (rsp_stage_status)
        MST_OK: rsp_status = STATUS_SUCCESS;
        MST_WRITE_FAULT: rsp_status = make_status(SCT_MEDIA, SC_WRITE_FAULT, 1'b0);
        MST_UNRECOVERED_READ: rsp_status = make_status(SCT_MEDIA, SC_UNRECOVERED_READ, 1'b0);
        default: rsp_status = make_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
      endcase
    end
  end

  assign rsp_evt.tag = rsp_stage_tag;
  assign rsp_evt.kind = PEV_MEDIA_DONE;
  assign rsp_evt.status = rsp_status;
  assign rsp_evt.blk = rsp_failed ? rsp_record.blk : '0;

  // Remember which tags read for the Compare engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_tags <= '0;
    end else if (request_fire) begin
      compare_tags[TAG_IDX_W'(request_tag)] <= request_is_compare;
    end
  end

  // Remember which tags verify
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_tags <= '0;
    end else if (request_fire) begin
      verify_tags[TAG_IDX_W'(request_tag)] <= request_is_verify;
    end
  end

  assign record_out.drop = verify_tags[TAG_IDX_W'(record_user.tag)];
  assign record_out.beat = record_beat;

  logic [1:0] unused_mbeat_count;
  logic [1:0] unused_evt_count;
  logic [1:0] unused_cmp_evt_count;

  // Hand beats and events on through two-entry FIFOs, which act as skids at their ports.
  // A FIFO's ready steers only its pointers and count, while a skid's ready steered the
  // load of every data bit, and the hold buffers on the short paths from mbeat_ready
  // pushed those loads past the clock.
  fxn_lib_fifo #(
      .T(out_beat_t),
      .DEPTH(2)
  ) u_mbeat_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_valid),
      .in_ready(mbeat_room),
      .in_data(record_out),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data(skid_out),
      .count(unused_mbeat_count)
  );

  assign mbeat_valid = skid_valid && !skid_out.drop;
  assign skid_ready = mbeat_ready || skid_out.drop;
  assign mbeat_out = skid_out.beat;

  fxn_lib_fifo #(
      .T(piece_evt_t),
      .DEPTH(2)
  ) u_evt_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_stage_valid && evt_room),
      .in_ready(tracker_room),
      .in_data(rsp_evt),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt_out),
      .count(unused_evt_count)
  );

  fxn_lib_fifo #(
      .T(piece_evt_t),
      .DEPTH(2)
  ) u_cmp_evt_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_stage_valid && evt_room && compare_tags[TAG_IDX_W'(rsp_stage_tag)]),
      .in_ready(compare_room),
      .in_data(rsp_evt),
      .out_valid(cmp_evt_valid),
      .out_ready(cmp_evt_ready),
      .out_data(cmp_evt_out),
      .count(unused_cmp_evt_count)
  );

  assign evt_room = tracker_room && compare_room;
  assign cmp_evt  = cmp_evt_out;

endmodule
