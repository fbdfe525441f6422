// Register writes

module fxn_regs_write
  import fxn_pkg::*;
  import fxn_regs_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type DOORBELL_T = doorbell_t,
    parameter type CPL_T = cpl_req_t,
    parameter type EVENT_T = event_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Write held by the bus interface
    input  logic                                 aw_held,
    input  logic        [       LITE_ADDR_W-1:2] aw_addr,
    input  logic                                 aw_privileged,
    input  logic                                 w_held,
    input  logic        [       LITE_DATA_W-1:0] w_data,
    input  logic        [     LITE_DATA_W/8-1:0] w_strb,
    input  logic                                 s_bvalid,
    output logic                                 write_fire,
    output target_t                              write_target,
    // State that holds a write back
    input  logic                                 csts_rdy,
    input  logic                                 qcmd_event_valid,
    input  logic                                 move_busy,
    input  logic                                 msix_wait,
    // Write actions taken elsewhere
    output logic                                 qcmd_op_write,
    output logic        [                   2:0] qcmd_op_value,
    output logic                                 qcmd_op_valid,
    output logic                                 adm_pop_write,
    output logic                                 evt_status_write,
    output logic                                 msix_write,
    output logic                                 move_ctrl_write,
    output logic                                 move_status_write,
    output logic                                 data_write,
    // Host registers
    output logic        [                  31:0] cc,
    output logic        [                  31:0] aqa,
    output logic        [                  63:0] asq,
    output logic        [                  63:0] acq,
    // Firmware registers
    output logic        [                   2:0] irq_mask,
    output logic        [                   3:0] io_mdts,
    output logic        [                  31:0] admit_window,
    output logic        [                  19:0] read_cap,
    output logic        [                  19:0] coal_tick,
    output logic        [                  31:0] arb_word,
    output qid_t                                 qcmd_qid,
    output qidx_t                                qcmd_size,
    output logic        [                  63:0] qcmd_base,
    output logic        [                  31:0] qcmd_attr,
    output logic        [                  31:0] adm_cpl_dw0,
    output logic        [                  63:0] move_host,
    output logic        [     MOVE_OFFSET_W-1:0] move_ram,
    output logic        [        MOVE_LEN_W-1:0] move_len,
    output arb_cfg_t                             arb_cfg,
    output io_cfg_t                              io_cfg,
    // Doorbells, and the event of a rejected one
    output logic                                 db_valid,
    input  logic                                 db_ready,
    output DOORBELL_T                            db,
    output logic                                 doorbell_event_valid,
    input  logic                                 doorbell_event_ready,
    output EVENT_T                               doorbell_event,
    // Admin completions posted by firmware
    output logic                                 admin_cpl_valid,
    input  logic                                 admin_cpl_ready,
    output CPL_T                                 admin_cpl
);

  localparam int unsigned NUM_QP = CFG.num_qp;

  // Fixed values and writable bits
  localparam logic [31:0] CC_BITS = 32'h00FF_FFF1;
  localparam logic [31:0] AQA_BITS = 32'h0FFF_0FFF;
  localparam logic [31:0] QUEUE_BASE_LOW_BITS = 32'hFFFF_F000;
  localparam logic [31:0] ARB_BITS = 32'hFFFF_FF07;
  localparam logic [31:0] QCMD_ATTR_BITS = 32'hFF07_1FFF;
  localparam logic [31:0] IO_CFG_RESET = 32'd6;
  localparam logic [31:0] ADMIT_WINDOW_RESET = 32'h0010_0000;
  localparam logic [31:0] READ_CAP_RESET = 32'd40960;
  localparam logic [31:0] COAL_TICK_RESET = 32'd45000;
  localparam logic [31:0] ARB_RESET = 32'd3;
  localparam logic [31:0] IRQ_MASK_BITS = 32'h7;
  localparam logic [31:0] MOVE_RAM_BITS = 32'h1FFF;
  localparam logic [31:0] MOVE_LEN_BITS = 32'h3FFF;

  slot_t post_slot;
  status_t post_status;
  logic write_stall;
  logic doorbell_write;
  logic doorbell_forward;
  logic doorbell_reject;
  logic adm_post_write;
  logic post_held;

  // Decode the write and find whether its side effect can be taken now
  fxn_regs_decode #(
      .CFG(CFG)
  ) u_write_decode (
      .addr(aw_addr),
      .privileged(aw_privileged),
      .target(write_target)
  );

  assign post_slot = {w_strb[3] ? w_data[24] : 1'b0, w_strb[2] ? w_data[23:16] : 8'h00};
  assign post_status = {w_strb[1] ? w_data[14:8] : 7'h00, w_strb[0] ? w_data[7:0] : 8'h00};
  assign doorbell_write = (write_target.region == REGION_DOORBELL);
  assign doorbell_reject = !csts_rdy || (write_target.index >= INDEX_W'(2 * NUM_QP)) ||
      (w_strb[1:0] != 2'b11);
  assign doorbell_forward = doorbell_write && !doorbell_reject;
  assign qcmd_op_write = (write_target.region == REGION_FW) && (write_target.offset == OFS_QCMD_OP);
  assign qcmd_op_value = w_strb[0] ? w_data[2:0] : 3'd0;
  assign qcmd_op_valid = (qcmd_op_value >= 3'(QCMD_CREATE_SQ)) && (qcmd_op_value <= 3'(QCMD_DELETE_CQ));
  assign adm_post_write = (write_target.region == REGION_FW) &&
      (write_target.offset == OFS_ADM_CPL_POST);
  assign adm_pop_write = (write_target.region == REGION_FW) && (write_target.offset == OFS_ADM_POP);
  assign evt_status_write = (write_target.region == REGION_FW) &&
      (write_target.offset == OFS_EVT_STATUS);
  assign msix_write = write_fire && (write_target.region == REGION_MSIX);
  assign move_ctrl_write = (write_target.region == REGION_FW) &&
      (write_target.offset == OFS_MOVE_CTRL);
  assign move_status_write = (write_target.region == REGION_FW) &&
      (write_target.offset == OFS_MOVE_STATUS);
  assign data_write = (write_target.region == REGION_DATA);

  always_comb begin
    write_stall = 1'b0;
    if (doorbell_write && (db_valid || doorbell_event_valid)) begin
      write_stall = 1'b1;
    end
    if (qcmd_op_write && qcmd_event_valid) begin
      write_stall = 1'b1;
    end
    if (adm_post_write && post_held) begin
      write_stall = 1'b1;
    end
    if (data_write && move_busy) begin
      write_stall = 1'b1;
    end
    if ((write_target.region == REGION_MSIX) && msix_wait) begin
      write_stall = 1'b1;
    end
  end

  assign write_fire = aw_held && w_held && !s_bvalid && !write_stall;

  // Write the host registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc  <= '0;
      aqa <= '0;
      asq <= '0;
      acq <= '0;
    end else if (write_fire && (write_target.region == REGION_HOST)) begin
      case (write_target.offset)
        OFS_CC: cc <= merge(cc, w_data, w_strb, CC_BITS);
        OFS_AQA: aqa <= merge(aqa, w_data, w_strb, AQA_BITS);
        OFS_ASQ_LOW: asq[31:0] <= merge(asq[31:0], w_data, w_strb, QUEUE_BASE_LOW_BITS);
        OFS_ASQ_HIGH: asq[63:32] <= merge(asq[63:32], w_data, w_strb, '1);
        OFS_ACQ_LOW: acq[31:0] <= merge(acq[31:0], w_data, w_strb, QUEUE_BASE_LOW_BITS);
        OFS_ACQ_HIGH: acq[63:32] <= merge(acq[63:32], w_data, w_strb, '1);
        default: ;
      endcase
    end
  end

  // Write the firmware registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask <= '0;
      io_mdts <= IO_CFG_RESET[3:0];
      admit_window <= ADMIT_WINDOW_RESET;
      read_cap <= READ_CAP_RESET[19:0];
      coal_tick <= COAL_TICK_RESET[19:0];
      arb_word <= ARB_RESET;
      qcmd_qid <= '0;
      qcmd_size <= '0;
      qcmd_base <= '0;
      qcmd_attr <= '0;
      adm_cpl_dw0 <= '0;
      move_host <= '0;
      move_ram <= '0;
      move_len <= '0;
    end else if (write_fire && (write_target.region == REGION_FW)) begin
      case (write_target.offset)
        OFS_IRQ_MASK: irq_mask <= 3'(merge(32'(irq_mask), w_data, w_strb, IRQ_MASK_BITS));
        OFS_IO_CFG: io_mdts <= 4'(merge(32'(io_mdts), w_data, w_strb, 32'hF));
        OFS_ADMIT_WINDOW: admit_window <= merge(admit_window, w_data, w_strb, '1);
        OFS_READ_CAP: read_cap <= 20'(merge(32'(read_cap), w_data, w_strb, 32'hF_FFFF));
        OFS_COAL_TICK: coal_tick <= 20'(merge(32'(coal_tick), w_data, w_strb, 32'hF_FFFF));
        OFS_ARB: arb_word <= merge(arb_word, w_data, w_strb, ARB_BITS);
        OFS_QCMD_QID: qcmd_qid <= QID_W'(merge(32'(qcmd_qid), w_data, w_strb, 32'hFF));
        OFS_QCMD_SIZE: qcmd_size <= QIDX_W'(merge(32'(qcmd_size), w_data, w_strb, 32'hFFFF));
        OFS_QCMD_BASE_LOW: qcmd_base[31:0] <= merge(qcmd_base[31:0], w_data, w_strb, '1);
        OFS_QCMD_BASE_HIGH: qcmd_base[63:32] <= merge(qcmd_base[63:32], w_data, w_strb, '1);
        OFS_QCMD_ATTR: qcmd_attr <= merge(qcmd_attr, w_data, w_strb, QCMD_ATTR_BITS);
        OFS_ADM_CPL_DW0: adm_cpl_dw0 <= merge(adm_cpl_dw0, w_data, w_strb, '1);
        OFS_MOVE_HOST_LOW: move_host[31:0] <= merge(move_host[31:0], w_data, w_strb, '1);
        OFS_MOVE_HOST_HIGH: move_host[63:32] <= merge(move_host[63:32], w_data, w_strb, '1);
        OFS_MOVE_RAM: begin
          move_ram <= MOVE_OFFSET_W'(merge(32'(move_ram), w_data, w_strb, MOVE_RAM_BITS));
        end
        OFS_MOVE_LEN: begin
          move_len <= MOVE_LEN_W'(merge(32'(move_len), w_data, w_strb, MOVE_LEN_BITS));
        end
        default: ;
      endcase
    end
  end

  assign io_cfg.mdts = io_mdts;
  assign io_cfg.admit_window = admit_window;
  assign io_cfg.read_cap = read_cap;
  assign io_cfg.coal_tick = coal_tick;
  assign arb_cfg.wrr_en = (cc[13:11] == 3'b001);
  assign arb_cfg.high_weight = arb_word[31:24];
  assign arb_cfg.medium_weight = arb_word[23:16];
  assign arb_cfg.low_weight = arb_word[15:8];
  assign arb_cfg.burst = arb_word[2:0];

  // Forward doorbells and raise the ones this block rejects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid <= 1'b0;
      doorbell_event_valid <= 1'b0;
    end else begin
      if (write_fire && doorbell_forward) begin
        db_valid <= 1'b1;
      end else if (db_ready) begin
        db_valid <= 1'b0;
      end
      if (write_fire && doorbell_write && doorbell_reject) begin
        doorbell_event_valid <= 1'b1;
      end else if (doorbell_event_ready) begin
        doorbell_event_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire && doorbell_write) begin
      db.is_cq <= write_target.index[0];
      db.qid <= QID_W'(write_target.index[INDEX_W-1:1]);
      db.value <= w_data[QIDX_W-1:0];
      doorbell_event.code <= (!csts_rdy || (write_target.index >= INDEX_W'(2 * NUM_QP))) ?
          EVT_DB_INVALID_REG : EVT_DB_INVALID_VALUE;
      doorbell_event.arg <= EVT_ARG_W'(write_target.index);
    end
  end

  // Post admin completions once no move is busy
  // A completion waits for the moves started before it, so its CQE follows their write responses.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_held <= 1'b0;
      admin_cpl_valid <= 1'b0;
    end else begin
      if (write_fire && adm_post_write) begin
        post_held <= 1'b1;
      end else if (admin_cpl_valid && admin_cpl_ready) begin
        post_held <= 1'b0;
      end
      if (admin_cpl_valid && admin_cpl_ready) begin
        admin_cpl_valid <= 1'b0;
      end else if (post_held && !move_busy) begin
        admin_cpl_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire && adm_post_write) begin
      admin_cpl.slot <= post_slot;
      admin_cpl.status <= post_status;
      admin_cpl.dw0 <= adm_cpl_dw0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) db_valid && !db_ready |=> db_valid && $stable(
      db
  ))
  else $error("fxn_regs_write: doorbell changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_cpl_valid && !admin_cpl_ready |=> admin_cpl_valid && $stable(
      admin_cpl
  ))
  else $error("fxn_regs_write: admin completion changed while waiting");
`endif

endmodule
