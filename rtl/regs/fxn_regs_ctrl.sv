// Controller sequence and queue commands

module fxn_regs_ctrl
  import fxn_pkg::*;
#(
    parameter type QCMD_T = qcmd_t,
    parameter type QCMD_RSP_T = qcmd_rsp_t,
    parameter type EVENT_T = event_t
) (
    input  logic             clk,
    input  logic             rst_n,
    // CC and admin queue registers
    input  logic             enable,
    input  logic      [ 1:0] shutdown,
    input  logic      [11:0] admin_sq_size,
    input  logic      [11:0] admin_cq_size,
    input  addr_t            admin_sq_base,
    input  addr_t            admin_cq_base,
    // Firmware queue command
    input  logic             fw_op_write,
    input  QCMD_T            fw_op_command,
    output logic             fw_busy,
    output logic      [ 2:0] last_op,
    output logic      [ 3:0] last_status,
    // Queue command port
    output logic             qcmd_valid,
    input  logic             qcmd_ready,
    output QCMD_T            qcmd,
    input  logic             qcmd_rsp_valid,
    input  QCMD_RSP_T        qcmd_rsp,
    // Controller state
    output logic             ctrl_en,
    output logic             ctrl_stop,
    input  logic             progress_hold,
    output logic             ctrl_clear,
    input  logic             ctrl_clear_done,
    input  logic             ctrl_idle,
    output logic             csts_rdy,
    output logic      [ 1:0] csts_shst,
    output logic      [ 1:0] ctrl_phase,
    // Events
    output logic             qcmd_event_valid,
    input  logic             qcmd_event_ready,
    output EVENT_T           qcmd_event,
    output logic             ctrl_event_valid,
    input  logic             ctrl_event_ready,
    output EVENT_T           ctrl_event
);

  localparam int unsigned STOP_DELAY = 4;
  localparam int unsigned STOP_DELAY_W = $clog2(STOP_DELAY + 1);

  typedef enum logic [3:0] {
    CTRL_DISABLED,
    CTRL_CREATE_CQ,
    CTRL_CREATE_SQ,
    CTRL_ANNOUNCE,
    CTRL_ENABLED,
    CTRL_FAILED,
    CTRL_STOPPING,
    CTRL_CLEARING,
    CTRL_CLEARED
  } ctrl_state_e;

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_SEND,
    PORT_WAIT,
    PORT_REPORT
  } port_state_e;

  port_state_e port_state;
  logic port_internal;
  logic fw_pending;
  QCMD_T fw_command;
  QCMD_RSP_T fw_result;
  logic internal_request;
  QCMD_T internal_command;
  logic internal_done;
  logic internal_ok;
  ctrl_state_e ctrl_state;
  logic [STOP_DELAY_W-1:0] stop_delay;

  // Run queue commands, one at a time, internal ones first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_state <= PORT_IDLE;
      port_internal <= 1'b0;
      qcmd_valid <= 1'b0;
      fw_busy <= 1'b0;
      fw_pending <= 1'b0;
      last_op <= '0;
      last_status <= '0;
      qcmd_event_valid <= 1'b0;
      internal_done <= 1'b0;
      internal_ok <= 1'b0;
    end else begin
      internal_done <= 1'b0;
      if (qcmd_event_ready) begin
        qcmd_event_valid <= 1'b0;
      end
      if (fw_op_write && !fw_busy) begin
        if (fw_op_command.qid == '0) begin
          last_op <= fw_op_command.op;
          last_status <= QST_INVALID_QID;
          qcmd_event_valid <= 1'b1;
        end else begin
          fw_busy <= 1'b1;
          fw_pending <= 1'b1;
        end
      end
      case (port_state)
        PORT_IDLE: begin
          if (internal_request) begin
            port_internal <= 1'b1;
            qcmd_valid <= 1'b1;
            port_state <= PORT_SEND;
          end else if (fw_pending) begin
            port_internal <= 1'b0;
            fw_pending <= 1'b0;
            qcmd_valid <= 1'b1;
            port_state <= PORT_SEND;
          end
        end
        PORT_SEND: begin
          if (qcmd_ready) begin
            qcmd_valid <= 1'b0;
            port_state <= PORT_WAIT;
          end
        end
        PORT_WAIT: begin
          if (qcmd_rsp_valid) begin
            if (port_internal) begin
              internal_done <= 1'b1;
              internal_ok <= (qcmd_rsp.status == QST_OK);
              port_state <= PORT_IDLE;
            end else begin
              port_state <= PORT_REPORT;
            end
          end
        end
        PORT_REPORT: begin
          if (!qcmd_event_valid) begin
            last_op <= fw_result.op;
            last_status <= fw_result.status;
            qcmd_event_valid <= 1'b1;
            fw_busy <= 1'b0;
            port_state <= PORT_IDLE;
          end
        end
        default: port_state <= PORT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fw_op_write && !fw_busy) begin
      fw_command <= fw_op_command;
    end
    if ((port_state == PORT_IDLE) && (internal_request || fw_pending)) begin
      qcmd <= internal_request ? internal_command : fw_command;
    end
    if ((port_state == PORT_WAIT) && qcmd_rsp_valid) begin
      fw_result <= qcmd_rsp;
    end
    if (fw_op_write && !fw_busy && (fw_op_command.qid == '0)) begin
      qcmd_event.code <= EVT_QCMD_DONE;
      qcmd_event.arg  <= {QST_INVALID_QID, 1'b0, fw_op_command.op, fw_op_command.qid};
    end else if ((port_state == PORT_REPORT) && !qcmd_event_valid) begin
      qcmd_event.code <= EVT_QCMD_DONE;
      qcmd_event.arg  <= {fw_result.status, 1'b0, fw_result.op, fw_result.qid};
    end
  end

  // Enable and disable the controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state <= CTRL_DISABLED;
      ctrl_en <= 1'b0;
      ctrl_clear <= 1'b0;
      csts_rdy <= 1'b0;
      stop_delay <= '0;
      internal_request <= 1'b0;
      ctrl_event_valid <= 1'b0;
    end else begin
      ctrl_clear <= 1'b0;
      if (ctrl_event_ready) begin
        ctrl_event_valid <= 1'b0;
      end
      if ((port_state == PORT_IDLE) && internal_request) begin
        internal_request <= 1'b0;
      end
      case (ctrl_state)
        CTRL_DISABLED: begin
          if (enable) begin
            internal_request <= 1'b1;
            ctrl_state <= CTRL_CREATE_CQ;
          end
        end
        CTRL_CREATE_CQ: begin
          if (internal_done) begin
            if (internal_ok) begin
              internal_request <= 1'b1;
              ctrl_state <= CTRL_CREATE_SQ;
            end else begin
              ctrl_state <= CTRL_FAILED;
            end
          end
        end
        CTRL_CREATE_SQ: begin
          if (internal_done) begin
            ctrl_state <= internal_ok ? CTRL_ANNOUNCE : CTRL_FAILED;
          end
        end
        CTRL_ANNOUNCE: begin
          if (!ctrl_event_valid) begin
            ctrl_event_valid <= 1'b1;
            ctrl_en <= 1'b1;
            csts_rdy <= 1'b1;
            ctrl_state <= CTRL_ENABLED;
          end
        end
        CTRL_ENABLED, CTRL_FAILED: begin
          if (!enable) begin
            ctrl_en <= 1'b0;
            stop_delay <= STOP_DELAY_W'(STOP_DELAY);
            ctrl_state <= CTRL_STOPPING;
          end
        end
        CTRL_STOPPING: begin
          if (stop_delay != '0) begin
            stop_delay <= stop_delay - 1'b1;
          end else if (ctrl_idle && !ctrl_event_valid) begin
            ctrl_event_valid <= 1'b1;
            ctrl_clear <= 1'b1;
            ctrl_state <= CTRL_CLEARING;
          end
        end
        CTRL_CLEARING: begin
          if (ctrl_clear_done) begin
            ctrl_state <= CTRL_CLEARED;
          end
        end
        CTRL_CLEARED: begin
          if (!ctrl_event_valid) begin
            ctrl_event_valid <= 1'b1;
            csts_rdy <= 1'b0;
            ctrl_state <= CTRL_DISABLED;
          end
        end
        default: ctrl_state <= CTRL_DISABLED;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((ctrl_state == CTRL_DISABLED) && enable) begin
      internal_command <= '0;
      internal_command.op <= QCMD_CREATE_CQ;
      internal_command.size <= QIDX_W'(admin_cq_size);
      internal_command.base <= admin_cq_base;
      internal_command.irq_en <= 1'b1;
    end else if ((ctrl_state == CTRL_CREATE_CQ) && internal_done) begin
      internal_command <= '0;
      internal_command.op <= QCMD_CREATE_SQ;
      internal_command.size <= QIDX_W'(admin_sq_size);
      internal_command.base <= admin_sq_base;
      internal_command.prio <= PRIO_URGENT;
    end
    ctrl_event.arg <= '0;
    case (ctrl_state)
      CTRL_ANNOUNCE: ctrl_event.code <= EVT_CTRL_READY;
      CTRL_STOPPING: ctrl_event.code <= EVT_CTRL_STOPPED;
      CTRL_CLEARED: ctrl_event.code <= EVT_CTRL_CLEARED;
      default: ;
    endcase
  end

  // Report shutdown once no command is outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csts_shst <= 2'b00;
    end else if (shutdown == 2'b00) begin
      csts_shst <= 2'b00;
    end else if ((ctrl_state == CTRL_ENABLED) && (csts_shst != 2'b10)) begin
      csts_shst <= ctrl_idle ? 2'b10 : 2'b01;
    end
  end

  // Stop every I/O command while disabled or while a shutdown is in progress
  assign ctrl_stop = !ctrl_en || (csts_shst == 2'b01);

  // Report the phase in CTRL_STATE
  always_comb begin
    case (ctrl_state)
      CTRL_ENABLED: ctrl_phase = 2'd1;
      CTRL_STOPPING, CTRL_CLEARING, CTRL_CLEARED: ctrl_phase = 2'd2;
      default: ctrl_phase = 2'd0;
    endcase
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) qcmd_valid && !qcmd_ready |=> qcmd_valid && $stable(
      qcmd
  ))
  else $error("fxn_regs_ctrl: queue command changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) qcmd_rsp_valid |-> port_state == PORT_WAIT)
  else $error("fxn_regs_ctrl: queue command answer without a command");
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_clear_done |-> ctrl_state == CTRL_CLEARING)
  else $error("fxn_regs_ctrl: controller clear done while not clearing");
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_en |-> csts_rdy)
  else $error("fxn_regs_ctrl: enabled without ready");

  // Bound the controller stop, a shutdown and every queue command, which no rate limit may stretch.
  // Cycles in which a completion waits for CQ room or the media drain runs are not counted, because
  // the host and the backend set their length.
  localparam int unsigned STOP_BOUND_W = 21;

  logic [STOP_BOUND_W:0] stop_age;
  logic [STOP_BOUND_W:0] shutdown_age;
  logic [STOP_BOUND_W:0] qcmd_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_age <= '0;
      shutdown_age <= '0;
      qcmd_age <= '0;
    end else begin
      if (ctrl_phase != 2'd2) begin
        stop_age <= '0;
      end else if (!progress_hold) begin
        stop_age <= stop_age + 1'b1;
      end
      if (csts_shst != 2'b01) begin
        shutdown_age <= '0;
      end else if (!progress_hold) begin
        shutdown_age <= shutdown_age + 1'b1;
      end
      if (port_state == PORT_IDLE) begin
        qcmd_age <= '0;
      end else if (!progress_hold) begin
        qcmd_age <= qcmd_age + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stop_age[STOP_BOUND_W])
  else $error("fxn_regs_ctrl: controller stop took 2^%0d cycles", STOP_BOUND_W);
  assert property (@(posedge clk) disable iff (!rst_n) !shutdown_age[STOP_BOUND_W])
  else $error("fxn_regs_ctrl: shutdown took 2^%0d cycles", STOP_BOUND_W);
  assert property (@(posedge clk) disable iff (!rst_n) !qcmd_age[STOP_BOUND_W])
  else $error("fxn_regs_ctrl: queue command took 2^%0d cycles", STOP_BOUND_W);
`endif

endmodule
