// Register block

module fxn_regs
  import fxn_pkg::*;
  import fxn_regs_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type DOORBELL_T = doorbell_t,
    parameter type QCMD_T = qcmd_t,
    parameter type QCMD_RSP_T = qcmd_rsp_t,
    parameter type ADMIN_T = admin_cmd_t,
    parameter type CPL_T = cpl_req_t,
    parameter type EVENT_T = event_t,
    parameter type HRD_REQ_T = hrd_req_t,
    parameter type HRD_BEAT_T = hrd_beat_t,
    parameter type HWR_REQ_T = hwr_req_t,
    parameter type HWR_BEAT_T = hwr_beat_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // AXI4-Lite slave
    input  logic                            s_awvalid,
    output logic                            s_awready,
    input  logic        [  LITE_ADDR_W-1:0] s_awaddr,
    input  logic        [              2:0] s_awprot,
    input  logic                            s_wvalid,
    output logic                            s_wready,
    input  logic        [  LITE_DATA_W-1:0] s_wdata,
    input  logic        [LITE_DATA_W/8-1:0] s_wstrb,
    output logic                            s_bvalid,
    input  logic                            s_bready,
    output logic        [              1:0] s_bresp,
    input  logic                            s_arvalid,
    output logic                            s_arready,
    input  logic        [  LITE_ADDR_W-1:0] s_araddr,
    input  logic        [              2:0] s_arprot,
    output logic                            s_rvalid,
    input  logic                            s_rready,
    output logic        [  LITE_DATA_W-1:0] s_rdata,
    output logic        [              1:0] s_rresp,
    // Doorbells and queue management toward queue context
    output logic                            db_valid,
    input  logic                            db_ready,
    output DOORBELL_T                       db,
    output logic                            qcmd_valid,
    input  logic                            qcmd_ready,
    output QCMD_T                           qcmd,
    input  logic                            qcmd_rsp_valid,
    input  QCMD_RSP_T                       qcmd_rsp,
    // Controller enable and clear sequence
    output logic                            ctrl_en,
    output logic                            ctrl_stop,
    input  logic                            progress_hold,
    output logic                            ctrl_clear,
    input  logic                            ctrl_clear_done,
    input  logic                            ctrl_idle,
    // Configuration tables
    output ns_cfg_t                         ns_cfg           [    CFG.num_ns],
    output tenant_cfg_t                     tenant_cfg       [CFG.num_tenant],
    output arb_cfg_t                        arb_cfg,
    output io_cfg_t                         io_cfg,
    output vec_cfg_t                        vec_cfg          [    CFG.num_qp],
    // MSI-X table and PBA
    output logic        [   CFG.num_qp-1:0] msix_mask,
    input  logic                            msix_rd_valid,
    input  vec_t                            msix_rd_vector,
    output msix_entry_t                     msix_rd_entry,
    input  logic        [   CFG.num_qp-1:0] msix_pending,
    // Admin command mailbox
    input  logic                            admin_valid,
    output logic                            admin_ready,
    input  ADMIN_T                          admin,
    output logic                            admin_cpl_valid,
    input  logic                            admin_cpl_ready,
    output CPL_T                            admin_cpl,
    // Admin data moves on the host port
    output logic                            mbx_rd_valid,
    input  logic                            mbx_rd_ready,
    output HRD_REQ_T                        mbx_rd,
    input  logic                            mbx_rd_beat_valid,
    output logic                            mbx_rd_beat_ready,
    input  HRD_BEAT_T                       mbx_rd_beat,
    output logic                            mbx_wr_valid,
    input  logic                            mbx_wr_ready,
    output HWR_REQ_T                        mbx_wr,
    output logic                            mbx_wr_beat_valid,
    input  logic                            mbx_wr_beat_ready,
    output HWR_BEAT_T                       mbx_wr_beat,
    input  logic                            mbx_wr_rsp_valid,
    input  logic                            mbx_wr_rsp_err,
    // Firmware events
    input  logic                            qctx_evt_valid,
    output logic                            qctx_evt_ready,
    input  EVENT_T                          qctx_evt,
    input  logic                            fetch_evt_valid,
    output logic                            fetch_evt_ready,
    input  EVENT_T                          fetch_evt,
    input  logic                            cpl_evt_valid,
    output logic                            cpl_evt_ready,
    input  EVENT_T                          cpl_evt,
    output logic                            fw_irq
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned VSEL_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned EVENT_DEPTH = 16;
  localparam int unsigned MAILBOX_DEPTH = 16;
  localparam int unsigned EVENT_SOURCES = 6;

  logic alive;

  // AXI4-Lite channels
  logic aw_held;
  logic [LITE_ADDR_W-1:2] aw_addr;
  logic aw_privileged;
  logic w_held;
  logic [LITE_DATA_W-1:0] w_data;
  logic [LITE_DATA_W/8-1:0] w_strb;
  logic ar_held;
  logic [LITE_ADDR_W-1:2] ar_addr;
  logic ar_privileged;
  target_t write_target;
  target_t read_target;
  logic write_fire;
  logic read_fire;
  logic read_stage;
  target_t read_stage_target;
  logic [31:0] read_value;

  // Host registers
  logic [31:0] cc;
  logic [31:0] aqa;
  logic [63:0] asq;
  logic [63:0] acq;
  logic csts_rdy;
  logic [1:0] csts_shst;

  // Firmware registers
  logic [2:0] irq_mask;
  logic [3:0] io_mdts;
  logic [31:0] admit_window;
  logic [19:0] read_cap;
  logic [19:0] coal_tick;
  logic [31:0] arb_word;
  qid_t qcmd_qid;
  qidx_t qcmd_size;
  logic [63:0] qcmd_base;
  logic [31:0] qcmd_attr;
  logic [31:0] adm_cpl_dw0;
  logic [63:0] move_host;
  logic [MOVE_OFFSET_W-1:0] move_ram;
  logic [MOVE_LEN_W-1:0] move_len;
  logic [31:0] ns_read_data;
  logic [31:0] tenant_read_data;
  logic [31:0] vec_read_data;

  // Write actions
  logic qcmd_op_write;
  logic [2:0] qcmd_op_value;
  logic qcmd_op_valid;
  logic adm_pop_write;
  logic msix_write;
  logic msix_held;
  logic msix_wait;
  logic evt_status_write;
  logic move_ctrl_write;
  logic move_status_write;
  logic data_write;
  logic data_read;

  // Queue command port
  logic fw_busy;
  logic [2:0] last_op;
  logic [3:0] last_status;

  // Controller sequence
  logic [1:0] ctrl_phase;
  QCMD_T fw_op_command;

  // Events raised by this block
  logic doorbell_event_valid;
  EVENT_T doorbell_event;
  logic qcmd_event_valid;
  EVENT_T qcmd_event;
  logic ctrl_event_valid;
  EVENT_T ctrl_event;
  logic [EVENT_SOURCES-1:0] source_valid;
  logic [EVENT_SOURCES-1:0] source_ready;
  EVENT_T source_event[EVENT_SOURCES];
  logic event_pop;
  logic event_head_valid;
  EVENT_T event_head;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic event_overflow;

  // Admin mailbox and MSI-X table
  logic mailbox_read;
  logic [SQE_W-1:0] mailbox_sqe;
  logic [$clog2(MAILBOX_DEPTH+1)-1:0] mailbox_count;
  slot_t mailbox_slot;
  logic mailbox_valid;
  logic move_busy;
  logic move_done;
  logic [MOVE_RESULT_W-1:0] move_result;
  logic [LITE_DATA_W-1:0] data_read_value;
  logic data_write_pending;
  logic [MOVE_WORD_W-1:0] data_word;
  logic msix_read;
  logic msix_busy;
  logic [LITE_DATA_W-1:0] msix_words[3];

  // Bus interface
  fxn_regs_lite u_lite (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awaddr(s_awaddr),
      .s_awprot(s_awprot),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_araddr(s_araddr),
      .s_arprot(s_arprot),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .alive(alive),
      .aw_held(aw_held),
      .aw_addr(aw_addr),
      .aw_privileged(aw_privileged),
      .w_held(w_held),
      .w_data(w_data),
      .w_strb(w_strb),
      .ar_held(ar_held),
      .ar_addr(ar_addr),
      .ar_privileged(ar_privileged),
      .write_fire(write_fire),
      .write_resp(response(write_target.region)),
      .read_fire(read_fire),
      .read_resp(response(read_target.region)),
      .read_stage(read_stage),
      .read_value(read_value)
  );

  // Decode writes and hold the host and firmware registers
  fxn_regs_write #(
      .CFG(CFG),
      .DOORBELL_T(DOORBELL_T),
      .CPL_T(CPL_T),
      .EVENT_T(EVENT_T)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .aw_held(aw_held),
      .aw_addr(aw_addr),
      .aw_privileged(aw_privileged),
      .w_held(w_held),
      .w_data(w_data),
      .w_strb(w_strb),
      .s_bvalid(s_bvalid),
      .write_fire(write_fire),
      .write_target(write_target),
      .csts_rdy(csts_rdy),
      .qcmd_event_valid(qcmd_event_valid),
      .move_busy(move_busy),
      .qcmd_op_write(qcmd_op_write),
      .qcmd_op_value(qcmd_op_value),
      .qcmd_op_valid(qcmd_op_valid),
      .adm_pop_write(adm_pop_write),
      .evt_status_write(evt_status_write),
      .msix_wait(msix_wait),
      .msix_write(msix_write),
      .move_ctrl_write(move_ctrl_write),
      .move_status_write(move_status_write),
      .data_write(data_write),
      .cc(cc),
      .aqa(aqa),
      .asq(asq),
      .acq(acq),
      .irq_mask(irq_mask),
      .io_mdts(io_mdts),
      .admit_window(admit_window),
      .read_cap(read_cap),
      .coal_tick(coal_tick),
      .arb_word(arb_word),
      .qcmd_qid(qcmd_qid),
      .qcmd_size(qcmd_size),
      .qcmd_base(qcmd_base),
      .qcmd_attr(qcmd_attr),
      .adm_cpl_dw0(adm_cpl_dw0),
      .move_host(move_host),
      .move_ram(move_ram),
      .move_len(move_len),
      .arb_cfg(arb_cfg),
      .io_cfg(io_cfg),
      .db_valid(db_valid),
      .db_ready(db_ready),
      .db(db),
      .doorbell_event_valid(doorbell_event_valid),
      .doorbell_event_ready(source_ready[3]),
      .doorbell_event(doorbell_event),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl)
  );

  // Namespace, tenant and vector tables
  fxn_regs_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .ns_write(write_fire && (write_target.region == REGION_NS)),
      .tenant_write(write_fire && (write_target.region == REGION_TENANT)),
      .vec_write(write_fire && (write_target.region == REGION_VEC)),
      .write_index(write_target.index),
      .write_word(write_target.word),
      .write_data(w_data),
      .write_strb(w_strb),
      .read_index(read_stage_target.index),
      .read_word(read_stage_target.word),
      .ns_read_data(ns_read_data),
      .tenant_read_data(tenant_read_data),
      .vec_read_data(vec_read_data),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .vec_cfg(vec_cfg)
  );

  // Sequence the controller and queue commands
  assign fw_op_command.op = qcmd_op_e'(qcmd_op_value);
  assign fw_op_command.qid = qcmd_qid;
  assign fw_op_command.size = qcmd_size;
  assign fw_op_command.base = qcmd_base;
  assign fw_op_command.cqid = qcmd_attr[7:0];
  assign fw_op_command.tenant = qcmd_attr[12:8];
  assign fw_op_command.prio = prio_e'(qcmd_attr[17:16]);
  assign fw_op_command.irq_en = qcmd_attr[18];
  assign fw_op_command.vector = qcmd_attr[31:24];

  fxn_regs_ctrl #(
      .QCMD_T(QCMD_T),
      .QCMD_RSP_T(QCMD_RSP_T),
      .EVENT_T(EVENT_T)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cc[0]),
      .shutdown(cc[15:14]),
      .admin_sq_size(aqa[11:0]),
      .admin_cq_size(aqa[27:16]),
      .admin_sq_base(asq),
      .admin_cq_base(acq),
      .fw_op_write(write_fire && qcmd_op_write && qcmd_op_valid),
      .fw_op_command(fw_op_command),
      .fw_busy(fw_busy),
      .last_op(last_op),
      .last_status(last_status),
      .qcmd_valid(qcmd_valid),
      .qcmd_ready(qcmd_ready),
      .qcmd(qcmd),
      .qcmd_rsp_valid(qcmd_rsp_valid),
      .qcmd_rsp(qcmd_rsp),
      .ctrl_en(ctrl_en),
      .ctrl_stop(ctrl_stop),
      .progress_hold(progress_hold),
      .ctrl_clear(ctrl_clear),
      .ctrl_clear_done(ctrl_clear_done),
      .ctrl_idle(ctrl_idle),
      .csts_rdy(csts_rdy),
      .csts_shst(csts_shst),
      .ctrl_phase(ctrl_phase),
      .qcmd_event_valid(qcmd_event_valid),
      .qcmd_event_ready(source_ready[4]),
      .qcmd_event(qcmd_event),
      .ctrl_event_valid(ctrl_event_valid),
      .ctrl_event_ready(source_ready[5]),
      .ctrl_event(ctrl_event)
  );

  // Queue firmware events
  assign source_valid = {
    ctrl_event_valid,
    qcmd_event_valid,
    doorbell_event_valid,
    cpl_evt_valid,
    fetch_evt_valid,
    qctx_evt_valid
  };
  assign source_event[0] = qctx_evt;
  assign source_event[1] = fetch_evt;
  assign source_event[2] = cpl_evt;
  assign source_event[3] = doorbell_event;
  assign source_event[4] = qcmd_event;
  assign source_event[5] = ctrl_event;
  assign qctx_evt_ready = source_ready[0];
  assign fetch_evt_ready = source_ready[1];
  assign cpl_evt_ready = source_ready[2];

  fxn_regs_events #(
      .SOURCES(EVENT_SOURCES),
      .DEPTH  (EVENT_DEPTH),
      .EVENT_T(EVENT_T)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .alive(alive),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_event(source_event),
      .pop(event_pop),
      .head_valid(event_head_valid),
      .head_event(event_head),
      .count(event_count),
      .overflow(event_overflow),
      .clear_overflow(write_fire && evt_status_write && w_strb[1] && w_data[8])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_irq <= 1'b0;
    end else begin
      fw_irq <= (event_head_valid && irq_mask[0]) || (mailbox_valid && irq_mask[1]) ||
          (move_done && irq_mask[2]);
    end
  end

  fxn_regs_mailbox #(
      .DEPTH  (MAILBOX_DEPTH),
      .ADMIN_T(ADMIN_T)
  ) u_mailbox (
      .clk(clk),
      .rst_n(rst_n),
      .alive(alive),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .pop(write_fire && adm_pop_write),
      .read_en(mailbox_read),
      .read_sqe(mailbox_sqe),
      .count(mailbox_count),
      .oldest_slot(mailbox_slot),
      .oldest_valid(mailbox_valid)
  );

  // Move admin data between the data RAM and the host
  assign data_word = data_read ? read_target.offset[MOVE_WORD_W+1:2] :
      write_target.offset[MOVE_WORD_W+1:2];

  fxn_regs_move #(
      .HRD_REQ_T (HRD_REQ_T),
      .HRD_BEAT_T(HRD_BEAT_T),
      .HWR_REQ_T (HWR_REQ_T),
      .HWR_BEAT_T(HWR_BEAT_T)
  ) u_move (
      .clk(clk),
      .rst_n(rst_n),
      .start(write_fire && move_ctrl_write),
      .start_to_host(w_strb[0] && w_data[0]),
      .start_host(move_host),
      .start_ram(move_ram),
      .start_len(move_len),
      .clear_done(write_fire && move_status_write && w_strb[2] && w_data[16]),
      .busy(move_busy),
      .done(move_done),
      .result(move_result),
      .fw_read_en(data_read),
      .fw_write_en(write_fire && data_write),
      .fw_word(data_word),
      .fw_write_data(w_data),
      .fw_write_strb(w_strb),
      .fw_read_data(data_read_value),
      .fw_write_pending(data_write_pending),
      .rd_valid(mbx_rd_valid),
      .rd_ready(mbx_rd_ready),
      .rd(mbx_rd),
      .rd_beat_valid(mbx_rd_beat_valid),
      .rd_beat_ready(mbx_rd_beat_ready),
      .rd_beat(mbx_rd_beat),
      .wr_valid(mbx_wr_valid),
      .wr_ready(mbx_wr_ready),
      .wr(mbx_wr),
      .wr_beat_valid(mbx_wr_beat_valid),
      .wr_beat_ready(mbx_wr_beat_ready),
      .wr_beat(mbx_wr_beat),
      .wr_rsp_valid(mbx_wr_rsp_valid),
      .wr_rsp_err(mbx_wr_rsp_err)
  );

  assign msix_held = aw_held && w_held && (write_target.region == REGION_MSIX);

  fxn_regs_msix #(
      .VECTORS(NUM_QP)
  ) u_msix (
      .clk(clk),
      .rst_n(rst_n),
      .write_held(msix_held),
      .write_wait(msix_wait),
      .write_en(msix_write),
      .write_vector(write_target.index[VSEL_W-1:0]),
      .write_word(write_target.word[1:0]),
      .write_data(w_data),
      .write_strb(w_strb),
      .read_en(msix_read),
      .read_vector(read_target.index[VSEL_W-1:0]),
      .read_busy(msix_busy),
      .read_words(msix_words),
      .entry_read_valid(msix_rd_valid),
      .entry_read_vector(msix_rd_vector),
      .entry(msix_rd_entry),
      .mask(msix_mask)
  );

  // Start a read once no write is waiting, and select its data
  fxn_regs_read #(
      .CFG(CFG),
      .EVENT_T(EVENT_T)
  ) u_read (
      .clk(clk),
      .ar_held(ar_held),
      .ar_addr(ar_addr),
      .ar_privileged(ar_privileged),
      .read_stage(read_stage),
      .s_rvalid(s_rvalid),
      .aw_held(aw_held),
      .s_awvalid(s_awvalid),
      .msix_busy(msix_busy),
      .move_busy(move_busy),
      .data_write_pending(data_write_pending),
      .read_fire(read_fire),
      .read_target(read_target),
      .read_stage_target(read_stage_target),
      .data_read(data_read),
      .msix_read(msix_read),
      .mailbox_read(mailbox_read),
      .event_pop(event_pop),
      .cc(cc),
      .aqa(aqa),
      .asq(asq),
      .acq(acq),
      .csts_rdy(csts_rdy),
      .csts_shst(csts_shst),
      .irq_mask(irq_mask),
      .io_mdts(io_mdts),
      .admit_window(admit_window),
      .read_cap(read_cap),
      .coal_tick(coal_tick),
      .arb_word(arb_word),
      .qcmd_qid(qcmd_qid),
      .qcmd_size(qcmd_size),
      .qcmd_base(qcmd_base),
      .qcmd_attr(qcmd_attr),
      .adm_cpl_dw0(adm_cpl_dw0),
      .move_host(move_host),
      .move_ram(move_ram),
      .move_len(move_len),
      .move_done(move_done),
      .move_result(move_result),
      .ctrl_phase(ctrl_phase),
      .fw_busy(fw_busy),
      .last_op(last_op),
      .last_status(last_status),
      .event_head_valid(event_head_valid),
      .event_head(event_head),
      .event_count(event_count),
      .event_overflow(event_overflow),
      .mailbox_valid(mailbox_valid),
      .mailbox_slot(mailbox_slot),
      .mailbox_count(mailbox_count),
      .mailbox_sqe(mailbox_sqe),
      .msix_words(msix_words),
      .msix_mask(msix_mask),
      .msix_pending(msix_pending),
      .data_read_value(data_read_value),
      .ns_read_data(ns_read_data),
      .tenant_read_data(tenant_read_data),
      .vec_read_data(vec_read_data),
      .read_value(read_value)
  );

  logic unused_targets;
  assign unused_targets = ^{read_target, read_stage_target};

endmodule
