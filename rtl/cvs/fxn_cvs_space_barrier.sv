// Barrier command contexts

module fxn_cvs_space_barrier
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t,
    parameter type PEVT_T = piece_evt_t,
    parameter type MED_CMD_T = med_cmd_t,
    parameter int unsigned POS_W = 13
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  ns_cfg_t              ns_cfg              [CFG.num_ns],
    input  logic     [CFG.num_qp-1:0] sq_deleting,
    // Context broadcast
    input  logic                 ctx_valid,
    input  CTX_T                 ctx,
    // Barrier pieces, one per namespace at a time
    input  logic                 piece_valid,
    output logic                 piece_ready,
    input  PIECE_T               piece,
    // Landed range lists of Dataset Management
    input  logic                 landed_valid,
    output logic                 landed_ready,
    input  list_landed_t         landed,
    // Range checks of kept lists, ahead of the piece
    output logic                 go_valid,
    output ns_t                  go_ns,
    output slot_t                go_slot,
    output logic                 go_ok,
    // Range reads and list ends
    output logic                 fetch_valid,
    input  logic                 fetch_ready,
    output ns_t                  fetch_ns,
    output slot_t                fetch_slot,
    output logic     [POS_W-1:0] fetch_pos,
    output logic                 end_valid,
    input  logic                 end_ready,
    output list_req_t            end_req,
    input  logic                 range_valid,
    input  ns_t                  range_ns,
    input  lba_t                 range_slba,
    input  logic     [     31:0] range_length,
    // Namespace barrier, raised by the tracker as it hands over the piece
    input  logic                 barrier_clear_valid,
    input  ns_t                  barrier_clear_ns,
    output logic                 barrier_lower_valid,
    output ns_t                  barrier_lower_ns,
    // Media requests
    output logic                 cmd_valid,
    input  logic                 cmd_ready,
    output MED_CMD_T             cmd,
    // Spare tags for deallocate requests past the first
    output logic                 spare_need,
    input  logic                 spare_valid,
    output logic                 spare_take,
    input  tag_t                 spare_tag,
    output logic                 back_valid,
    output tag_t                 back_tag,
    // Responses to the tags of barrier pieces and spares
    input  logic                 rsp_valid,
    input  tag_t                 rsp_tag,
    input  status_t              rsp_status,
    // Finished pieces
    output logic                 done_valid,
    input  logic                 done_ready,
    output PEVT_T                done,
    output logic                 release_valid,
    output ns_t                  release_ns
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned DEAC_BIT = 25;
  localparam int unsigned AD_BIT = 2;
  localparam int unsigned LEFT_W = 33;
  localparam int unsigned END_W = LBA_W + 1;
  localparam int unsigned RANGE_SHIFT = 4;
  localparam int unsigned INFLIGHT_W = 6;
  // A media request covers at most 65,536 blocks
  localparam logic [LEFT_W-1:0] REQUEST_BLOCKS = LEFT_W'(33'h1_0000);
  localparam status_t STATUS_LBA_RANGE = make_status(SCT_GENERIC, SC_LBA_RANGE, 1'b1);
  localparam status_t STATUS_SQ_DELETED = make_status(SCT_GENERIC, SC_ABORT_SQ_DELETION, 1'b0);
  localparam int unsigned QP_SPAN = 2 ** QID_W;

  typedef logic [NS_IDX_W-1:0] ns_index_t;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_CHECK,
    STEP_CHECK_WAIT,
    STEP_CHECKED,
    STEP_WAIT_CLEAR,
    STEP_FETCH,
    STEP_FETCH_WAIT,
    STEP_SEND,
    STEP_DRAIN,
    STEP_END_LIST,
    STEP_FINISH
  } step_e;

  // Fields of each command kept from the context broadcast
  typedef struct packed {
    logic fua;
    logic lr;
    logic deac;
    logic ad;
    logic [7:0] ranges_less;
    qid_t sqid;
  } slot_fields_t;

  // Owner of each tag sent to the media
  typedef struct packed {
    ns_t  ns;
    logic spare;
  } tag_note_t;

  // One command per namespace
  step_e step[NUM_NS];
  tag_t ctx_tag[NUM_NS];
  piece_op_e ctx_op[NUM_NS];
  lba_t ctx_slba[NUM_NS];
  logic [LEFT_W-1:0] ctx_left[NUM_NS];
  logic [LEFT_W-1:0] ctx_blocks[NUM_NS];
  slot_fields_t ctx_fields[NUM_NS];
  status_t ctx_status[NUM_NS];
  logic [NUM_NS-1:0] ctx_raised;
  logic [NUM_NS-1:0] ctx_cleared;
  logic [7:0] ctx_range[NUM_NS];
  logic [NUM_NS-1:0] ctx_own_busy;
  logic [NUM_NS-1:0] ctx_stop;
  logic [QP_SPAN-1:0] deleting_span;
  logic [NUM_NS-1:0] cut_now;
  logic [INFLIGHT_W-1:0] ctx_inflight[NUM_NS];

  // Range list of each namespace's command, kept before its piece is requested
  logic [NUM_NS-1:0] list_kept;
  logic [NUM_NS-1:0] keep_due;
  slot_t list_slot[NUM_NS];
  logic [5:0] list_offset[NUM_NS];
  logic [NUM_NS-1:0] give_back;
  logic [NUM_NS-1:0] given_back;
  logic start_valid;
  ns_t start_ns;
  logic [7:0] start_ranges_less;
  ns_index_t start_index;

  slot_fields_t slot_in;
  slot_fields_t slot_out;
  logic load_valid;
  PIECE_T load_piece;
  ns_index_t load_index;
  logic load_list;
  logic load_checked;

  logic [NUM_NS-1:0] want_fetch;
  logic [NUM_NS-1:0] want_send;
  logic [NUM_NS-1:0] want_finish;
  logic [NUM_NS-1:0] want_spare;
  logic [NUM_NS-1:0] fetch_grant;
  logic [NUM_NS-1:0] send_grant;
  logic [NUM_NS-1:0] finish_grant;
  ns_index_t fetch_pick;
  ns_index_t send_pick;
  ns_index_t finish_pick;
  logic fetch_any;
  logic send_any;
  logic finish_any;
  logic fetch_load;
  logic send_load;
  logic finish_take;
  ns_index_t clear_index;
  logic [LEFT_W-1:0] send_blocks;
  logic send_spare;
  tag_t send_tag;
  tag_note_t send_note;

  ns_index_t range_index;
  logic [END_W-1:0] range_end;
  logic range_past;
  logic range_last;

  logic rsp_stage_valid;
  status_t rsp_stage_status;
  tag_t rsp_stage_tag;
  tag_note_t rsp_note;
  ns_index_t rsp_index;
  logic rsp_fail;
  logic done_in_ready;
  PEVT_T done_in;
  logic [2:0] unused_done_count;

  // Keep the fields of every command by slot
  assign slot_in.fua = ctx.fua;
  assign slot_in.lr = ctx.lr;
  assign slot_in.deac = ctx.cdw12[DEAC_BIT];
  assign slot_in.ad = ctx.cdw11[AD_BIT];
  assign slot_in.ranges_less = ctx.cdw10[7:0];
  assign slot_in.sqid = ctx.sqid;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(slot_fields_t))
  ) u_slot_fields (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(ctx.slot[SLOT_AW-1:0]),
      .write_data(slot_in),
      .read_en(piece_valid),
      .read_addr(piece.slot[SLOT_AW-1:0]),
      .read_data(slot_out)
  );

  // Accept every piece, because the splitter sends one per namespace at a time
  assign piece_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= piece_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_valid) begin
      load_piece <= piece;
    end
  end

  // Keep, free and give back the range lists
  fxn_cvs_space_list #(
      .CFG(CFG),
      .CTX_T(CTX_T)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .landed_valid(landed_valid),
      .landed_ready(landed_ready),
      .landed(landed),
      .start_valid(start_valid),
      .start_ns(start_ns),
      .start_ranges_less(start_ranges_less),
      .give_back(give_back),
      .given_back(given_back),
      .list_kept(list_kept),
      .keep_due(keep_due),
      .list_slot(list_slot),
      .list_offset(list_offset),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_req(end_req)
  );

  assign load_index = ns_index_t'(load_piece.ns);
  assign load_list = (load_piece.op == POP_DEALLOCATE) && slot_out.ad;
  assign load_checked = load_list && (ctx_status[load_index] == STATUS_SUCCESS);
  assign start_index = ns_index_t'(start_ns);

  // Ask for each step in round robin over the namespaces
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      ctx_blocks[n] = (ctx_left[n] > REQUEST_BLOCKS) ? REQUEST_BLOCKS : ctx_left[n];
      want_fetch[n] = ((step[n] == STEP_CHECK) || ((step[n] == STEP_FETCH) && !ctx_stop[n]))
          && !keep_due[n];
      want_send[n] = (step[n] == STEP_SEND) && !ctx_stop[n] && (!ctx_own_busy[n] || spare_valid);
      give_back[n] = (step[n] == STEP_END_LIST);
      // A raised barrier is lowered only after its clear
      want_finish[n] = (step[n] == STEP_FINISH) && (!ctx_raised[n] || ctx_cleared[n]);
      want_spare[n] = (ctx_op[n] == POP_DEALLOCATE) && !ctx_stop[n] &&
          ((step[n] == STEP_FETCH) || (step[n] == STEP_FETCH_WAIT) || (step[n] == STEP_SEND));
    end
  end

  assign spare_need = (want_spare != '0);

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_fetch_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(want_fetch),
      .advance(fetch_load),
      .grant(fetch_grant),
      .grant_index(fetch_pick),
      .grant_valid(fetch_any)
  );

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(want_send),
      .advance(send_load),
      .grant(send_grant),
      .grant_index(send_pick),
      .grant_valid(send_any)
  );

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_finish_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(want_finish),
      .advance(finish_take),
      .grant(finish_grant),
      .grant_index(finish_pick),
      .grant_valid(finish_any)
  );

  assign fetch_load  = fetch_any && (!fetch_valid || fetch_ready);
  assign send_load   = send_any && (!cmd_valid || cmd_ready);
  assign finish_take = finish_any && done_in_ready;
  assign clear_index = ns_index_t'(barrier_clear_ns);

  // Read the next range of a kept list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else if (!fetch_valid || fetch_ready) begin
      fetch_valid <= fetch_any;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_load) begin
      fetch_ns   <= ns_t'(fetch_pick);
      fetch_slot <= list_slot[fetch_pick];
      fetch_pos  <= POS_W'(list_offset[fetch_pick]) + (POS_W'(ctx_range[fetch_pick]) << RANGE_SHIFT);
    end
  end

  // Send the media request, at most 65,536 blocks of the range left, on a spare tag while the
  // command's own tag is out. Each namespace sizes its own next request, so the choice only
  // enables its update.
  assign send_blocks = ctx_blocks[send_pick];
  assign send_spare = ctx_own_busy[send_pick];
  assign send_tag = send_spare ? spare_tag : ctx_tag[send_pick];
  assign spare_take = send_load && send_spare;
  assign send_note.ns = ns_t'(send_pick);
  assign send_note.spare = send_spare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (!cmd_valid || cmd_ready) begin
      cmd_valid <= send_any;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      cmd.tag    <= send_tag;
      cmd.tenant <= ns_cfg[send_pick].tenant;
      cmd.op     <= ctx_op[send_pick];
      cmd.ns     <= ns_t'(send_pick);
      cmd.slba   <= ctx_slba[send_pick];
      cmd.nlb    <= NLB_W'(send_blocks - 1'b1);
      cmd.fua    <= (ctx_op[send_pick] == POP_WRITE_ZEROES) && ctx_fields[send_pick].fua;
      cmd.lr     <= (ctx_op[send_pick] == POP_WRITE_ZEROES) && ctx_fields[send_pick].lr;
      cmd.deac   <= (ctx_op[send_pick] == POP_WRITE_ZEROES) && ctx_fields[send_pick].deac;
    end
  end

  // Check a range against the namespace size, without overflow
  assign range_index = ns_index_t'(range_ns);
  assign range_end = END_W'(range_slba) + END_W'(range_length);
  assign range_past = (range_end > END_W'(ns_cfg[range_index].nsze));
  assign range_last = (ctx_range[range_index] == ctx_fields[range_index].ranges_less);

  // Tell the splitter how each check ended, so it requests the piece with or without a barrier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_valid <= 1'b0;
    end else begin
      go_valid <= range_valid && (step[range_index] == STEP_CHECK_WAIT)
          && (range_past || range_last);
    end
  end

  always_ff @(posedge clk) begin
    if (range_valid) begin
      go_ns   <= range_ns;
      go_slot <= list_slot[range_index];
      go_ok   <= !range_past;
    end
  end

  // Find the namespace of a response by the tag it was sent on
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(tag_note_t))
  ) u_tag_note (
      .clk(clk),
      .write_en(send_load),
      .write_addr(send_tag[TAG_AW-1:0]),
      .write_data(send_note),
      .read_en(rsp_valid),
      .read_addr(rsp_tag[TAG_AW-1:0]),
      .read_data(rsp_note)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stage_valid <= 1'b0;
    end else begin
      rsp_stage_valid <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      rsp_stage_status <= rsp_status;
      rsp_stage_tag <= rsp_tag;
    end
  end

  assign rsp_index = ns_index_t'(rsp_note.ns);
  assign rsp_fail = (rsp_stage_status != STATUS_SUCCESS);

  // Give a spare back once its response is in
  assign back_valid = rsp_stage_valid && rsp_note.spare;
  assign back_tag = rsp_stage_tag;

  // Cut a deallocation between its requests when its SQ is deleted or the controller stops, because
  // a list can hold far more requests than the stop bound allows
  assign deleting_span = QP_SPAN'(sq_deleting);

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      cut_now[n] = (ctx_op[n] == POP_DEALLOCATE) && !ctx_stop[n]
          && deleting_span[ctx_fields[n].sqid]
          && ((step[n] == STEP_FETCH) || (step[n] == STEP_FETCH_WAIT) || (step[n] == STEP_SEND));
    end
  end

  // Step each namespace's command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_raised <= '0;
      ctx_cleared <= '0;
      ctx_own_busy <= '0;
      ctx_stop <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        step[n] <= STEP_IDLE;
        ctx_tag[n] <= '0;
        ctx_op[n] <= POP_WRITE_ZEROES;
        ctx_slba[n] <= '0;
        ctx_left[n] <= '0;
        ctx_fields[n] <= '0;
        ctx_status[n] <= STATUS_SUCCESS;
        ctx_range[n] <= '0;
        ctx_inflight[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        logic send_n;
        logic rsp_n;
        send_n = send_load && send_grant[n];
        rsp_n  = rsp_stage_valid && (rsp_index == ns_index_t'(n));

        // Check a kept list as soon as it lands, with no barrier up
        if (start_valid && (start_index == ns_index_t'(n))) begin
          ctx_fields[n].ranges_less <= start_ranges_less;
          ctx_status[n] <= STATUS_SUCCESS;
          ctx_range[n] <= '0;
          step[n] <= STEP_CHECK;
        end

        // A piece whose list passed its check comes with its barrier raised, one that failed
        // without
        if (load_valid && (load_index == ns_index_t'(n))) begin
          ctx_tag[n] <= load_piece.tag;
          ctx_op[n] <= load_piece.op;
          ctx_slba[n] <= load_piece.slba;
          ctx_left[n] <= LEFT_W'(load_piece.nblk);
          ctx_fields[n] <= slot_out;
          ctx_raised[n] <= (load_piece.op != POP_DEALLOCATE) || load_checked;
          ctx_range[n] <= '0;
          ctx_stop[n] <= 1'b0;
          if (!load_list) begin
            ctx_status[n] <= STATUS_SUCCESS;
          end
          if ((load_piece.op != POP_DEALLOCATE) || load_checked) begin
            step[n] <= STEP_WAIT_CLEAR;
          end else if (load_list) begin
            step[n] <= STEP_END_LIST;
          end else begin
            step[n] <= STEP_FINISH;
          end
        end

        // Check every range first, then deallocate them in order
        if (fetch_load && fetch_grant[n]) begin
          step[n] <= (step[n] == STEP_CHECK) ? STEP_CHECK_WAIT : STEP_FETCH_WAIT;
        end
        if (range_valid && (range_index == ns_index_t'(n))) begin
          if (step[n] == STEP_CHECK_WAIT) begin
            if (range_past) begin
              ctx_status[n] <= STATUS_LBA_RANGE;
              step[n] <= STEP_CHECKED;
            end else if (range_last) begin
              step[n] <= STEP_CHECKED;
            end else begin
              ctx_range[n] <= ctx_range[n] + 1'b1;
              step[n] <= STEP_CHECK;
            end
          end else begin
            ctx_slba[n] <= range_slba;
            ctx_left[n] <= LEFT_W'(range_length);
            if (ctx_stop[n] || ((range_length == '0) && range_last)) begin
              step[n] <= STEP_DRAIN;
            end else if (range_length != '0) begin
              step[n] <= STEP_SEND;
            end else begin
              ctx_range[n] <= ctx_range[n] + 1'b1;
              step[n] <= STEP_FETCH;
            end
          end
        end

        // Keep the clear, which can come in the cycle the piece loads
        if (barrier_clear_valid && (clear_index == ns_index_t'(n))) begin
          ctx_cleared[n] <= 1'b1;
        end
        if ((step[n] == STEP_WAIT_CLEAR) && ctx_cleared[n]) begin
          step[n] <= (ctx_op[n] == POP_DEALLOCATE) ? STEP_FETCH : STEP_SEND;
        end

        // Send the next part of the range, then fetch the next range while the requests run
        if (send_n) begin
          ctx_slba[n] <= ctx_slba[n] + LBA_W'(ctx_blocks[n]);
          ctx_left[n] <= ctx_left[n] - ctx_blocks[n];
          if (ctx_left[n] != ctx_blocks[n]) begin
            step[n] <= STEP_SEND;
          end else if ((ctx_op[n] != POP_DEALLOCATE) ||
                       (ctx_range[n] == ctx_fields[n].ranges_less)) begin
            step[n] <= STEP_DRAIN;
          end else begin
            ctx_range[n] <= ctx_range[n] + 1'b1;
            step[n] <= STEP_FETCH;
          end
        end
        if (send_n && !send_spare) begin
          ctx_own_busy[n] <= 1'b1;
        end
        if (rsp_n && !rsp_note.spare) begin
          ctx_own_busy[n] <= 1'b0;
        end
        if (send_n != rsp_n) begin
          ctx_inflight[n] <= send_n ? ctx_inflight[n] + 1'b1 : ctx_inflight[n] - 1'b1;
        end

        // Keep the first failing response, send nothing more and wait for the rest
        if (rsp_n && rsp_fail && !ctx_stop[n]) begin
          ctx_status[n] <= rsp_stage_status;
          ctx_stop[n] <= 1'b1;
        end else if (cut_now[n]) begin
          ctx_status[n] <= STATUS_SQ_DELETED;
          ctx_stop[n] <= 1'b1;
        end
        if (ctx_stop[n] && ((step[n] == STEP_FETCH) || (step[n] == STEP_SEND))) begin
          step[n] <= STEP_DRAIN;
        end
        if ((step[n] == STEP_DRAIN) && (ctx_inflight[n] == '0)) begin
          step[n] <= list_kept[n] ? STEP_END_LIST : STEP_FINISH;
        end

        if (given_back[n]) begin
          step[n] <= STEP_FINISH;
        end
        if (finish_take && finish_grant[n]) begin
          step[n] <= STEP_IDLE;
          ctx_cleared[n] <= 1'b0;
        end
      end
    end
  end

  // Lower a raised barrier and free the splitter as the piece reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_lower_valid <= 1'b0;
      barrier_lower_ns <= '0;
      release_valid <= 1'b0;
      release_ns <= '0;
    end else begin
      barrier_lower_valid <= finish_take && ctx_raised[finish_pick];
      barrier_lower_ns <= ns_t'(finish_pick);
      release_valid <= finish_take;
      release_ns <= ns_t'(finish_pick);
    end
  end

  always_comb begin
    done_in = '0;
    done_in.tag = ctx_tag[finish_pick];
    done_in.kind = PEV_MEDIA_DONE;
    done_in.status = ctx_status[finish_pick];
    done_in.blk = '0;
  end

  fxn_lib_fifo #(
      .T(PEVT_T),
      .DEPTH(4)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish_take),
      .in_ready(done_in_ready),
      .in_data(done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data(done),
      .count(unused_done_count)
  );

  logic unused_fields;
  assign unused_fields = ^{ctx, load_piece};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> step[load_index] == (load_list ? STEP_CHECKED : STEP_IDLE))
  else $error("fxn_cvs_space_barrier: second barrier command in namespace %0d", load_piece.ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> step[start_index] == STEP_IDLE)
  else $error("fxn_cvs_space_barrier: list landed in namespace %0d while its context is busy",
              start_ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_piece.op inside {POP_WRITE_ZEROES, POP_WRITE_UNCORR, POP_DEALLOCATE})
  else $error("fxn_cvs_space_barrier: piece that raises no barrier");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_piece.nblk != '0 && load_piece.nblk <= 17'h10000)
  else $error("fxn_cvs_space_barrier: range past one media request");
  assert property (@(posedge clk) disable iff (!rst_n)
      range_valid |-> step[range_index] inside {STEP_CHECK_WAIT, STEP_FETCH_WAIT})
  else $error("fxn_cvs_space_barrier: range for namespace %0d that asked for none", range_ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (load_piece.op == POP_DEALLOCATE)
      |-> load_checked == (load_piece.nblk != BLKCNT_W'(1)))
  else $error("fxn_cvs_space_barrier: deallocate whose check differs from the tracker's raise");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && load_list |-> list_kept[load_index]
      && (list_slot[load_index] == load_piece.slot))
  else
    $error("fxn_cvs_space_barrier: deallocate of namespace %0d without its kept list",
           load_piece.ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_clear_valid |-> !ctx_cleared[clear_index]
      && ((load_valid && (load_index == clear_index))
      || (ctx_raised[clear_index] && (step[clear_index] != STEP_IDLE))))
  else $error("fxn_cvs_space_barrier: clear of namespace %0d that waits for none", barrier_clear_ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_stage_valid |-> ctx_inflight[rsp_index] != '0)
  else $error("fxn_cvs_space_barrier: response for namespace %0d with no request out", rsp_note.ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_stage_valid && !rsp_note.spare |-> ctx_own_busy[rsp_index])
  else $error("fxn_cvs_space_barrier: response on the own tag of namespace %0d, which is not out",
              rsp_note.ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_take |-> !list_kept[finish_pick] && (ctx_inflight[finish_pick] == '0))
  else $error("fxn_cvs_space_barrier: command finished with its list or a request still out");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> ctx_raised[ns_index_t'(cmd.ns)] && ctx_cleared[ns_index_t'(cmd.ns)])
  else $error("fxn_cvs_space_barrier: media request without a raised and cleared barrier");
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch_pos
  ) && $stable(
      fetch_slot
  ))
  else $error("fxn_cvs_space_barrier: range read changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("fxn_cvs_space_barrier: media request changed while waiting");
`endif

endmodule
