// Queue context

module fxn_qctx
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type DOORBELL_T = doorbell_t,
    parameter type QCMD_T = qcmd_t,
    parameter type QCMD_RSP_T = qcmd_rsp_t,
    parameter type FETCH_REQ_T = fetch_req_t,
    parameter type FETCH_GNT_T = fetch_gnt_t,
    parameter type CQ_REQ_T = cq_req_t,
    parameter type CQ_GNT_T = cq_gnt_t,
    parameter type EVENT_T = event_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Doorbells and queue management
    input  logic                        db_valid,
    output logic                        db_ready,
    input  DOORBELL_T                   db,
    input  logic                        qcmd_valid,
    output logic                        qcmd_ready,
    input  QCMD_T                       qcmd,
    output logic                        qcmd_rsp_valid,
    output QCMD_RSP_T                   qcmd_rsp,
    input  logic                        ctrl_en,
    input  logic                        ctrl_clear,
    output logic                        ctrl_clear_done,
    // SQ state for arbitration
    output logic       [CFG.num_qp-1:0] sq_ready,
    output tenant_t                     sq_tenant      [CFG.num_qp],
    output prio_e                       sq_prio        [CFG.num_qp],
    output logic       [CFG.num_qp-1:0] sq_deleting,
    // SQ fetch grants
    input  logic                        fetch_req_valid,
    output logic                        fetch_req_ready,
    input  FETCH_REQ_T                  fetch_req,
    output logic                        fetch_gnt_valid,
    output FETCH_GNT_T                  fetch_gnt,
    input  logic                        sq_stop_valid,
    input  qid_t                        sq_stop_qid,
    input  logic       [   BURST_W-1:0] sq_stop_count,
    // SQ heads past the fetched entries that have arrived
    input  logic                        sq_head_valid,
    input  qid_t                        sq_head_qid,
    input  qidx_t                       sq_head_index,
    // CQ entry reservation
    input  logic                        cq_req_valid,
    output logic                        cq_req_ready,
    input  CQ_REQ_T                     cq_req,
    output logic                        cq_gnt_valid,
    output CQ_GNT_T                     cq_gnt,
    output logic       [CFG.num_qp-1:0] cq_full,
    input  logic                        sq_done_valid,
    input  qid_t                        sq_done_qid,
    // Firmware events
    output logic                        evt_valid,
    input  logic                        evt_ready,
    output EVENT_T                      evt
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned QSEL_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned QSEL_SPAN = 2 ** QSEL_W;
  localparam int unsigned OUTSTANDING_W = SLOT_W + 1;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CHECK,
    ST_CREATE,
    ST_RESPOND,
    ST_DELETE_DRAIN,
    ST_DELETE_WAIT,
    ST_DELETE_EVENT,
    ST_DELETE_SENT,
    ST_CLEAR_DRAIN,
    ST_CLEAR
  } state_e;

  state_e state;
  logic alive;

  // Queue state flops
  logic [NUM_QP-1:0] sq_exists;
  logic [NUM_QP-1:0] sq_stopped;
  logic [NUM_QP-1:0] sq_nonempty;
  qid_t sq_cqid[NUM_QP];
  logic [NUM_QP-1:0] cq_exists;
  logic [OUTSTANDING_W-1:0] outstanding[NUM_QP];
  logic [NUM_QP-1:0] sq_exists_next;
  logic [NUM_QP-1:0] sq_deleting_next;
  logic [NUM_QP-1:0] sq_stopped_next;
  logic [NUM_QP-1:0] sq_nonempty_next;

  // Flags padded to every index value, so a queue number past the last reads as absent
  logic [QSEL_SPAN-1:0] sq_exists_span;
  logic [QSEL_SPAN-1:0] sq_deleting_span;
  logic [QSEL_SPAN-1:0] cq_exists_span;
  logic [OUTSTANDING_W-1:0] outstanding_span[QSEL_SPAN];

  // Queue command
  QCMD_T command;
  qcmd_status_e command_status;
  logic [QSEL_W-1:0] command_qsel;
  logic [QSEL_W-1:0] command_cqsel;
  logic command_qid_ok;
  logic command_cqid_ok;
  logic cq_in_use;
  logic [DRAIN_W-1:0] drain_count;
  logic clear_pending;
  logic command_take;
  logic create_sq;
  logic create_cq;
  logic mark_deleting;
  logic finish_delete;
  logic remove_cq;
  logic clear_all;

  // Pipeline operations
  logic doorbell_take;
  logic sq_doorbell_take;
  logic cq_doorbell_take;
  logic sq_op_valid;
  logic cq_op_valid;
  logic sq_pointer_valid;
  qid_t sq_pointer_qid;
  logic sq_pointer_nonempty;
  logic taken_valid;
  qid_t taken_qid;
  logic [BURST_W-1:0] taken_count;
  logic sq_event_valid;
  EVENT_T sq_event;
  logic cq_event_valid;
  EVENT_T cq_event;
  logic [1:0] sq_doorbells;
  logic [1:0] cq_doorbells;
  logic sq_busy;
  logic cq_busy;
  logic full_valid;
  qid_t full_qid;
  logic full_value;

  // Registered completions from fetch and completion units
  logic done_valid;
  qid_t done_qid;
  logic stop_valid;
  qid_t stop_qid;
  logic [BURST_W-1:0] stop_count;

  // Firmware events
  logic event_push;
  EVENT_T event_in;
  logic event_in_ready;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [EVENT_COUNT_W+1:0] event_claims;
  logic delete_event_push;

  // Hold readies low until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Arbitrate the pipelines
  assign event_claims = (EVENT_COUNT_W + 2)'(event_count) + (EVENT_COUNT_W + 2)'(sq_doorbells) +
      (EVENT_COUNT_W + 2)'(cq_doorbells) + (EVENT_COUNT_W + 2)'(state == ST_DELETE_EVENT);
  assign db_ready = alive && (state != ST_CREATE) && (event_claims < (EVENT_COUNT_W + 2)'(EVENT_DEPTH));
  assign doorbell_take = db_valid && db_ready;
  assign sq_doorbell_take = doorbell_take && !db.is_cq;
  assign cq_doorbell_take = doorbell_take && db.is_cq;
  assign create_sq = (state == ST_CREATE) && (command.op == QCMD_CREATE_SQ);
  assign create_cq = (state == ST_CREATE) && (command.op == QCMD_CREATE_CQ);
  assign fetch_req_ready = alive && !create_sq && !sq_doorbell_take;
  assign cq_req_ready = alive && !create_cq && !cq_doorbell_take;
  assign sq_op_valid = create_sq || sq_doorbell_take || (fetch_req_valid && fetch_req_ready);
  assign cq_op_valid = create_cq || cq_doorbell_take || (cq_req_valid && cq_req_ready);

  fxn_qctx_sq #(
      .NUM_QP(NUM_QP),
      .FETCH_GNT_T(FETCH_GNT_T),
      .EVENT_T(EVENT_T)
  ) u_sq (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(sq_op_valid),
      .op_fetch(!create_sq && !sq_doorbell_take),
      .op_doorbell(sq_doorbell_take),
      .op_create(create_sq),
      .op_qid(create_sq ? command.qid : (sq_doorbell_take ? db.qid : fetch_req.qid)),
      .op_max_count(fetch_req.max_count),
      .op_value(create_sq ? command.size : db.value),
      .op_page(command.base[ADDR_W-1:12]),
      .op_cqid(command.cqid),
      .ctrl_en(ctrl_en),
      .sq_exists(sq_exists),
      .sq_deleting(sq_deleting),
      .sq_stopped(sq_stopped),
      .sq_tenant(sq_tenant),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .pointer_valid(sq_pointer_valid),
      .pointer_qid(sq_pointer_qid),
      .pointer_nonempty(sq_pointer_nonempty),
      .taken_valid(taken_valid),
      .taken_qid(taken_qid),
      .taken_count(taken_count),
      .event_valid(sq_event_valid),
      .event_data(sq_event),
      .doorbells_in_flight(sq_doorbells),
      .busy(sq_busy)
  );

  fxn_qctx_cq #(
      .NUM_QP  (NUM_QP),
      .CQ_GNT_T(CQ_GNT_T),
      .EVENT_T (EVENT_T)
  ) u_cq (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(cq_op_valid),
      .op_reserve(!create_cq && !cq_doorbell_take),
      .op_doorbell(cq_doorbell_take),
      .op_create(create_cq),
      .op_qid(create_cq ? command.qid : (cq_doorbell_take ? db.qid : cq_req.cqid)),
      .op_sqid(cq_req.sqid),
      .op_value(create_cq ? command.size : db.value),
      .op_page(command.base[ADDR_W-1:12]),
      .op_vector(command.vector),
      .op_irq_en(command.irq_en),
      .cq_exists(cq_exists),
      .head_write_valid(sq_head_valid),
      .head_write_qid(sq_head_qid),
      .head_write_value(sq_head_index),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .full_valid(full_valid),
      .full_qid(full_qid),
      .full_value(full_value),
      .event_valid(cq_event_valid),
      .event_data(cq_event),
      .doorbells_in_flight(cq_doorbells),
      .busy(cq_busy)
  );

  // Queue doorbell and deletion events
  assign delete_event_push = (state == ST_DELETE_EVENT) && event_in_ready &&
      !sq_event_valid && !cq_event_valid;
  assign event_push = sq_event_valid || cq_event_valid || delete_event_push;

  always_comb begin
    if (sq_event_valid) begin
      event_in = sq_event;
    end else if (cq_event_valid) begin
      event_in = cq_event;
    end else begin
      event_in.code = EVT_SQ_DELETED;
      event_in.arg  = EVT_ARG_W'(command.qid);
    end
  end

  fxn_lib_fifo #(
      .T(EVENT_T),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(event_in_ready),
      .in_data(event_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(event_count)
  );

  // Register unit inputs that only update counters and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      stop_valid <= 1'b0;
    end else begin
      done_valid <= sq_done_valid;
      stop_valid <= sq_stop_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_qid   <= sq_done_qid;
    stop_qid   <= sq_stop_qid;
    stop_count <= sq_stop_count;
  end

  // Pad the flags read by queue number
  assign sq_exists_span   = QSEL_SPAN'(sq_exists);
  assign sq_deleting_span = QSEL_SPAN'(sq_deleting);
  assign cq_exists_span   = QSEL_SPAN'(cq_exists);

  for (genvar q = NUM_QP; q < QSEL_SPAN; q++) begin : g_outstanding_pad
    assign outstanding_span[q] = '0;
  end

  // Check the latched queue command
  assign command_qsel = command.qid[QSEL_W-1:0];
  assign command_cqsel = command.cqid[QSEL_W-1:0];
  assign command_qid_ok = (command.qid < QID_W'(NUM_QP));
  assign command_cqid_ok = (command.cqid < QID_W'(NUM_QP));

  always_comb begin
    cq_in_use = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      if (sq_exists[q] && (sq_cqid[q] == command.qid)) begin
        cq_in_use = 1'b1;
      end
    end
  end

  always_comb begin
    command_status = QST_OK;
    if (!command_qid_ok) begin
      command_status = QST_INVALID_QID;
    end else if (!ctrl_en && (command.qid != '0)) begin
      command_status = QST_NOT_READY;
    end else begin
      case (command.op)
        QCMD_CREATE_SQ: begin
          if (sq_exists_span[command_qsel]) begin
            command_status = QST_QUEUE_EXISTS;
          end else if (!command_cqid_ok || !cq_exists_span[command_cqsel]) begin
            command_status = QST_INVALID_CQ;
          end else if (command.size == '0) begin
            command_status = QST_INVALID_SIZE;
          end else if (command.base[11:0] != '0) begin
            command_status = QST_INVALID_BASE;
          end
        end
        QCMD_CREATE_CQ: begin
          if (cq_exists_span[command_qsel]) begin
            command_status = QST_QUEUE_EXISTS;
          end else if (command.size == '0) begin
            command_status = QST_INVALID_SIZE;
          end else if (command.base[11:0] != '0) begin
            command_status = QST_INVALID_BASE;
          end
        end
        QCMD_DELETE_SQ: begin
          if (!sq_exists_span[command_qsel] || sq_deleting_span[command_qsel]) begin
            command_status = QST_QUEUE_ABSENT;
          end
        end
        QCMD_DELETE_CQ: begin
          if (!cq_exists_span[command_qsel]) begin
            command_status = QST_QUEUE_ABSENT;
          end else if (cq_in_use) begin
            command_status = QST_CQ_IN_USE;
          end
        end
        default: command_status = QST_INVALID_QID;
      endcase
    end
  end

  // Sequence queue commands and the controller clear
  assign qcmd_ready = alive && (state == ST_IDLE) && !clear_pending && !ctrl_clear;
  assign command_take = qcmd_valid && qcmd_ready;
  assign mark_deleting = (state == ST_CHECK) && (command_status == QST_OK) &&
      (command.op == QCMD_DELETE_SQ);
  assign remove_cq = (state == ST_CHECK) && (command_status == QST_OK) &&
      (command.op == QCMD_DELETE_CQ);
  assign finish_delete = (state == ST_DELETE_SENT) && (event_count == '0);
  assign clear_all = (state == ST_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      clear_pending <= 1'b0;
      drain_count <= '0;
      qcmd_rsp_valid <= 1'b0;
      ctrl_clear_done <= 1'b0;
    end else begin
      qcmd_rsp_valid  <= 1'b0;
      ctrl_clear_done <= 1'b0;
      if (ctrl_clear) begin
        clear_pending <= 1'b1;
      end
      case (state)
        ST_IDLE: begin
          if (clear_pending) begin
            clear_pending <= ctrl_clear;
            state <= ST_CLEAR_DRAIN;
          end else if (command_take) begin
            state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (command_status != QST_OK) begin
            state <= ST_RESPOND;
          end else if (command.op == QCMD_DELETE_SQ) begin
            drain_count <= DRAIN_W'(DRAIN_CYCLES);
            state <= ST_DELETE_DRAIN;
          end else if (command.op == QCMD_DELETE_CQ) begin
            state <= ST_RESPOND;
          end else begin
            state <= ST_CREATE;
          end
        end
        ST_CREATE: state <= ST_RESPOND;
        ST_RESPOND: begin
          qcmd_rsp_valid <= 1'b1;
          state <= ST_IDLE;
        end
        ST_DELETE_DRAIN: begin
          drain_count <= drain_count - 1'b1;
          if (drain_count == DRAIN_W'(1)) begin
            state <= ST_DELETE_WAIT;
          end
        end
        ST_DELETE_WAIT: begin
          if (outstanding_span[command_qsel] == '0) begin
            state <= ST_DELETE_EVENT;
          end
        end
        ST_DELETE_EVENT: begin
          if (delete_event_push) begin
            state <= ST_DELETE_SENT;
          end
        end
        ST_DELETE_SENT: begin
          if (finish_delete) begin
            state <= ST_RESPOND;
          end
        end
        ST_CLEAR_DRAIN: begin
          if (!sq_busy && !cq_busy) begin
            state <= ST_CLEAR;
          end
        end
        ST_CLEAR: begin
          ctrl_clear_done <= 1'b1;
          state <= ST_IDLE;
        end
        default:   state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (command_take) begin
      command <= qcmd;
    end
    if (state == ST_CHECK) begin
      qcmd_rsp.qid <= command.qid;
      qcmd_rsp.op <= command.op;
      qcmd_rsp.status <= command_status;
    end
  end

  // Update the SQ flags
  always_comb begin
    sq_exists_next   = sq_exists;
    sq_deleting_next = sq_deleting;
    sq_stopped_next  = sq_stopped;
    sq_nonempty_next = sq_nonempty;
    if (sq_pointer_valid) begin
      sq_nonempty_next[sq_pointer_qid[QSEL_W-1:0]] = sq_pointer_nonempty;
    end
    if (stop_valid && (stop_qid < QID_W'(NUM_QP))) begin
      sq_stopped_next[stop_qid[QSEL_W-1:0]] = 1'b1;
    end
    if (create_sq) begin
      sq_exists_next[command_qsel]   = 1'b1;
      sq_deleting_next[command_qsel] = 1'b0;
      sq_stopped_next[command_qsel]  = 1'b0;
      sq_nonempty_next[command_qsel] = 1'b0;
    end
    if (mark_deleting) begin
      sq_deleting_next[command_qsel] = 1'b1;
    end
    if (finish_delete) begin
      sq_exists_next[command_qsel]   = 1'b0;
      sq_deleting_next[command_qsel] = 1'b0;
      sq_stopped_next[command_qsel]  = 1'b0;
      sq_nonempty_next[command_qsel] = 1'b0;
    end
    if (clear_all) begin
      sq_exists_next   = '0;
      sq_deleting_next = '0;
      sq_stopped_next  = '0;
      sq_nonempty_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_exists <= '0;
      sq_deleting <= '0;
      sq_stopped <= '0;
      sq_nonempty <= '0;
      sq_ready <= '0;
    end else begin
      sq_exists <= sq_exists_next;
      sq_deleting <= sq_deleting_next;
      sq_stopped <= sq_stopped_next;
      sq_nonempty <= sq_nonempty_next;
      sq_ready <= sq_exists_next & ~sq_deleting_next & ~sq_stopped_next & sq_nonempty_next &
          {NUM_QP{ctrl_en}};
    end
  end

  // Keep the SQ attributes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QP; q++) begin
        sq_tenant[q] <= '0;
        sq_prio[q]   <= PRIO_URGENT;
        sq_cqid[q]   <= '0;
      end
    end else if (create_sq) begin
      sq_tenant[command_qsel] <= command.tenant;
      sq_prio[command_qsel]   <= command.prio;
      sq_cqid[command_qsel]   <= command.cqid;
    end
  end

  // Update the CQ flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_exists <= '0;
      cq_full   <= '0;
    end else begin
      if (full_valid && (full_qid < QID_W'(NUM_QP))) begin
        cq_full[full_qid[QSEL_W-1:0]] <= full_value;
      end
      if (create_cq) begin
        cq_exists[command_qsel] <= 1'b1;
      end
      if (remove_cq) begin
        cq_exists[command_qsel] <= 1'b0;
        cq_full[command_qsel]   <= 1'b0;
      end
      if (clear_all) begin
        cq_exists <= '0;
        cq_full   <= '0;
      end
    end
  end

  // Count commands fetched and not yet finished, per SQ
  for (genvar q = 0; q < NUM_QP; q++) begin : g_outstanding
    logic [OUTSTANDING_W-1:0] added;
    logic [OUTSTANDING_W-1:0] removed;

    always_comb begin
      added   = '0;
      removed = '0;
      if (taken_valid && (taken_qid == QID_W'(q))) begin
        added = OUTSTANDING_W'(taken_count);
      end
      if (stop_valid && (stop_qid == QID_W'(q))) begin
        removed = OUTSTANDING_W'(stop_count);
      end
      if (done_valid && (done_qid == QID_W'(q))) begin
        removed = removed + 1'b1;
      end
    end

    assign outstanding_span[q] = outstanding[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding[q] <= '0;
      end else if (clear_all) begin
        outstanding[q] <= '0;
      end else begin
        outstanding[q] <= outstanding[q] + added - removed;
      end
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_all |-> {1'b0, outstanding[q]} + {1'b0, added} >= {1'b0, removed})
    else $error("fxn_qctx: outstanding count of SQ %0d below zero", q);
`endif
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_in_ready)
  else $error("fxn_qctx: event FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_event_valid && cq_event_valid))
  else $error("fxn_qctx: two doorbell events in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) command_take |=> !qcmd_ready until qcmd_rsp_valid)
  else $error("fxn_qctx: second queue command before the answer");
  assert property (@(posedge clk) disable iff (!rst_n) db_valid && !db_ready |=> db_valid && $stable(
      db
  ))
  else $error("fxn_qctx: doorbell dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req_valid && !fetch_req_ready |=> fetch_req_valid && $stable(
      fetch_req
  ))
  else $error("fxn_qctx: fetch request dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_req_valid && !cq_req_ready |=> cq_req_valid && $stable(
      cq_req
  ))
  else $error("fxn_qctx: CQ request dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) (sq_ready & ~sq_exists) == '0)
  else $error("fxn_qctx: ready SQ that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n) (sq_deleting & ~sq_exists) == '0)
  else $error("fxn_qctx: deleting SQ that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n) (cq_full & ~cq_exists) == '0)
  else $error("fxn_qctx: full CQ that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n) finish_delete |-> outstanding_span[command_qsel] == '0)
  else $error("fxn_qctx: SQ deleted with commands outstanding");
`endif

endmodule
