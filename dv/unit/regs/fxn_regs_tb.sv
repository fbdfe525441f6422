// Register block unit test

`timescale 1ns / 1ps

module fxn_regs_tb;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_QP = CFG.num_qp;
  localparam logic [16:0] FW = 17'h1_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic s_awvalid = 0, s_awready, s_wvalid = 0, s_wready, s_bvalid, s_bready = 0;
  logic [LITE_ADDR_W-1:0] s_awaddr = '0, s_araddr = '0;
  logic [2:0] s_awprot = '0, s_arprot = '0;
  logic [31:0] s_wdata = '0, s_rdata;
  logic [3:0] s_wstrb = '0;
  logic [1:0] s_bresp, s_rresp;
  logic s_arvalid = 0, s_arready, s_rvalid, s_rready = 0;

  logic db_valid, db_ready;
  doorbell_t db;
  logic qcmd_valid, qcmd_ready, qcmd_rsp_valid;
  qcmd_t qcmd;
  qcmd_rsp_t qcmd_rsp;
  logic ctrl_en, ctrl_stop, ctrl_clear, ctrl_clear_done;
  logic ctrl_idle = 1'b1;
  ns_cfg_t ns_cfg[CFG.num_ns];
  tenant_cfg_t tenant_cfg[CFG.num_tenant];
  arb_cfg_t arb_cfg;
  io_cfg_t io_cfg;
  vec_cfg_t vec_cfg[NUM_QP];
  logic [NUM_QP-1:0] msix_mask;
  logic msix_rd_valid = 1'b0;
  vec_t msix_rd_vector = '0;
  msix_entry_t msix_rd_entry;
  logic [NUM_QP-1:0] msix_pending = '0;
  logic admin_valid = 1'b0, admin_ready;
  admin_cmd_t admin = '0;
  logic admin_cpl_valid;
  logic admin_cpl_ready = 1'b1;
  cpl_req_t admin_cpl;
  logic qctx_evt_valid, qctx_evt_ready;
  event_t qctx_evt;
  logic fetch_evt_valid = 1'b0, fetch_evt_ready;
  event_t fetch_evt = '0;
  logic cpl_evt_valid = 1'b0, cpl_evt_ready;
  event_t cpl_evt = '0;
  logic   fw_irq;
  logic [NUM_QP-1:0] sq_ready, sq_deleting, cq_full;
  tenant_t sq_tenant[NUM_QP];
  prio_e sq_prio[NUM_QP];
  fetch_gnt_t fetch_gnt;
  cq_gnt_t cq_gnt;
  logic fetch_req_ready, fetch_gnt_valid, cq_req_ready, cq_gnt_valid;

  int errors = 0;
  int checks = 0;

  `include "fxn_regs_tb_move.svh"

  fxn_regs #(
      .CFG(CFG)
  ) dut (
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
      .db_valid(db_valid),
      .db_ready(db_ready),
      .db(db),
      .qcmd_valid(qcmd_valid),
      .qcmd_ready(qcmd_ready),
      .qcmd(qcmd),
      .qcmd_rsp_valid(qcmd_rsp_valid),
      .qcmd_rsp(qcmd_rsp),
      .ctrl_en(ctrl_en),
      .ctrl_stop(ctrl_stop),
      .progress_hold(1'b0),
      .ctrl_clear(ctrl_clear),
      .ctrl_clear_done(ctrl_clear_done),
      .ctrl_idle(ctrl_idle),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .arb_cfg(arb_cfg),
      .io_cfg(io_cfg),
      .vec_cfg(vec_cfg),
      .msix_mask(msix_mask),
      .msix_rd_valid(msix_rd_valid),
      .msix_rd_vector(msix_rd_vector),
      .msix_rd_entry(msix_rd_entry),
      .msix_pending(msix_pending),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .mbx_rd_valid(mbx_rd_valid),
      .mbx_rd_ready(mbx_rd_ready),
      .mbx_rd(mbx_rd),
      .mbx_rd_beat_valid(mbx_rd_beat_valid),
      .mbx_rd_beat_ready(mbx_rd_beat_ready),
      .mbx_rd_beat(mbx_rd_beat),
      .mbx_wr_valid(mbx_wr_valid),
      .mbx_wr_ready(mbx_wr_ready),
      .mbx_wr(mbx_wr),
      .mbx_wr_beat_valid(mbx_wr_beat_valid),
      .mbx_wr_beat_ready(mbx_wr_beat_ready),
      .mbx_wr_beat(mbx_wr_beat),
      .mbx_wr_rsp_valid(mbx_wr_rsp_valid),
      .mbx_wr_rsp_err(mbx_wr_rsp_err),
      .qctx_evt_valid(qctx_evt_valid),
      .qctx_evt_ready(qctx_evt_ready),
      .qctx_evt(qctx_evt),
      .fetch_evt_valid(fetch_evt_valid),
      .fetch_evt_ready(fetch_evt_ready),
      .fetch_evt(fetch_evt),
      .cpl_evt_valid(cpl_evt_valid),
      .cpl_evt_ready(cpl_evt_ready),
      .cpl_evt(cpl_evt),
      .fw_irq(fw_irq)
  );

  fxn_qctx #(
      .CFG(CFG)
  ) u_qctx (
      .clk(clk),
      .rst_n(rst_n),
      .db_valid(db_valid),
      .db_ready(db_ready),
      .db(db),
      .qcmd_valid(qcmd_valid),
      .qcmd_ready(qcmd_ready),
      .qcmd(qcmd),
      .qcmd_rsp_valid(qcmd_rsp_valid),
      .qcmd_rsp(qcmd_rsp),
      .ctrl_en(ctrl_en),
      .ctrl_clear(ctrl_clear),
      .ctrl_clear_done(ctrl_clear_done),
      .sq_ready(sq_ready),
      .sq_tenant(sq_tenant),
      .sq_prio(sq_prio),
      .sq_deleting(sq_deleting),
      .fetch_req_valid(1'b0),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req('0),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .sq_stop_valid(1'b0),
      .sq_stop_qid('0),
      .sq_stop_count('0),
      .sq_head_valid(1'b0),
      .sq_head_qid('0),
      .sq_head_index('0),
      .cq_req_valid(1'b0),
      .cq_req_ready(cq_req_ready),
      .cq_req('0),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .cq_full(cq_full),
      .sq_done_valid(1'b0),
      .sq_done_qid('0),
      .evt_valid(qctx_evt_valid),
      .evt_ready(qctx_evt_ready),
      .evt(qctx_evt)
  );

  // Drive AXI4-Lite at the falling edge and sample before the rising one
  task automatic write(input logic [16:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000,
                       input logic [1:0] resp = AXI_RESP_OKAY);
    bit aw_done = 0, w_done = 0;
    s_awaddr  = addr;
    s_awprot  = prot;
    s_wdata   = data;
    s_wstrb   = strb;
    s_awvalid = 1;
    s_wvalid  = 1;
    s_bready  = 1;
    while (!(aw_done && w_done)) begin
      #0.5;
      if (s_awready) aw_done = 1;
      if (s_wready) w_done = 1;
      @(negedge clk);
      if (aw_done) s_awvalid = 0;
      if (w_done) s_wvalid = 0;
    end
    while (!s_bvalid) @(negedge clk);
    checks++;
    if (s_bresp != resp) begin
      $error("write %h: response %0d, expected %0d", addr, s_bresp, resp);
      errors++;
    end
    @(negedge clk);
    s_bready = 0;
  endtask

  task automatic read(input logic [16:0] addr, output logic [31:0] data,
                      input logic [2:0] prot = 3'b000, input logic [1:0] resp = AXI_RESP_OKAY);
    bit done = 0;
    s_araddr  = addr;
    s_arprot  = prot;
    s_arvalid = 1;
    s_rready  = 1;
    while (!done) begin
      #0.5;
      if (s_arready) done = 1;
      @(negedge clk);
    end
    s_arvalid = 0;
    while (!s_rvalid) @(negedge clk);
    data = s_rdata;
    checks++;
    if (s_rresp != resp) begin
      $error("read %h: response %0d, expected %0d", addr, s_rresp, resp);
      errors++;
    end
    @(negedge clk);
    s_rready = 0;
  endtask

  task automatic expect_read(input logic [16:0] addr, input logic [31:0] expected,
                             input logic [2:0] prot = 3'b000,
                             input logic [1:0] resp = AXI_RESP_OKAY);
    logic [31:0] data;
    read(addr, data, prot, resp);
    if (data !== expected) begin
      $error("read %h: %h, expected %h", addr, data, expected);
      errors++;
    end
  endtask

  task automatic expect_event(input event_code_e code, input int arg);
    logic [31:0] data;
    repeat (10) @(negedge clk);
    read(FW + 17'h0010, data);
    if (data !== {1'b1, 7'b0, 8'(code), 16'(arg)}) begin
      $error("event %h, expected code %0h arg %0d", data, code, arg);
      errors++;
    end
  endtask

  task automatic wait_ready(input bit ready);
    logic [31:0] data;
    int tries = 0;
    do begin
      read(17'h001C, data);
      tries++;
    end while (data[0] != ready && tries < 100);
    if (data[0] != ready) begin
      $error("CSTS.RDY stuck at %0d", data[0]);
      errors++;
    end
  endtask

  initial begin
    logic [31:0] data;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    $display("regs test: reset values and responses");
    expect_read(17'h0000, 32'h2803_FFFF);
    expect_read(17'h0004, 32'h0000_0020);
    expect_read(17'h0008, 32'h0001_0400);
    expect_read(17'h0040, 32'h0);
    expect_read(17'h4000, 32'h0, 3'b000, AXI_RESP_DECERR);
    expect_read(FW + 17'h0000, 32'h0001_0000);
    expect_read(FW + 17'h0000, 32'h0, 3'b010, AXI_RESP_SLVERR);
    expect_read(FW + 17'h0300, 32'h0, 3'b000, AXI_RESP_SLVERR);
    expect_read(FW + 17'h0014, 32'd6);
    expect_read(FW + 17'h0018, 32'h0010_0000);
    expect_read(FW + 17'h001C, 32'd40960);
    expect_read(FW + 17'h0020, 32'd45000);
    expect_read(FW + 17'h0024, 32'd3);
    expect_read(FW + 17'h1800, 32'd16);
    expect_read(FW + 17'h1804, 32'd512);
    expect_read(FW + 17'h1808, 32'd40960);
    expect_read(FW + 17'h180C, 32'd131072);
    expect_read(17'h2000 + 16 * 7 + 12, 32'h1);
    expect_read(17'h2000 + 16 * 7, 32'h0);
    expect_read(17'h2000 + 16 * 200, 32'h0);
    write(17'h4100, 32'h1, 4'hF, 3'b000, AXI_RESP_DECERR);
    write(FW + 17'h0018, 32'h1234_5678, 4'hF, 3'b010, AXI_RESP_SLVERR);
    expect_read(FW + 17'h0018, 32'h0010_0000);
    write(FW + 17'h0018, 32'hAABB_CCDD, 4'b0101);
    expect_read(FW + 17'h0018, 32'h00BB_00DD);
    write(FW + 17'h1000 + 64 * 3, 32'hFFFF_FFFF);
    expect_read(FW + 17'h1000 + 64 * 3, 32'h1F7F_3FFF);
    if (!ns_cfg[3].valid || ns_cfg[3].md_bytes != 7'h7F || ns_cfg[3].tenant != 5'h1F) begin
      $error("namespace 3 configuration not driven");
      errors++;
    end
    write(FW + 17'h2000 + 4 * 128, 32'h0001_0A05);
    if (vec_cfg[128].threshold != 8'h05 || vec_cfg[128].time_units != 8'h0A || !vec_cfg[128].coal_disable) begin
      $error("vector 128 configuration not driven");
      errors++;
    end

    // Check MCL against its 131,071-block ceiling
    $display("regs test: MCL ceiling");
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131071);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131071);
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131072);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131071);
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd100);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd100);
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'h0003_0000, 4'b0100);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131071);
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'h0001_0000, 4'b0100);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'h0001_FFFF);
    write(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'hFFFF_FFFF);
    expect_read(FW + 17'h1000 + 64 * 5 + 17'h2C, 32'd131071);
    if (ns_cfg[5].mcl != 32'd131071) begin
      $error("namespace 5 MCL driven as %0d", ns_cfg[5].mcl);
      errors++;
    end

    $display("regs test: MSI-X table and PBA");
    write(17'h2000 + 16 * 5 + 4, 32'hDEAD_BEEF, 4'b0011);
    expect_read(17'h2000 + 16 * 5 + 4, 32'h0000_BEEF);
    expect_read(17'h2000 + 16 * 5, 32'h0);
    write(17'h2000 + 16 * 5 + 8, 32'h1234_5678);
    write(17'h2000 + 16 * 5 + 8, 32'hAB00_0000, 4'b1000);
    write(17'h2000 + 16 * 5 + 8, 32'h1234_5678, 4'b0111);
    expect_read(17'h2000 + 16 * 5 + 8, 32'hAB34_5678);
    write(17'h2000 + 16 * 5 + 8, 32'h1234_5678, 4'b1000);
    write(17'h2000 + 16 * 5 + 12, 32'h0);
    expect_read(17'h2000 + 16 * 5 + 12, 32'h0);
    if (msix_mask[5] || !msix_mask[4]) begin
      $error("MSI-X mask bits wrong");
      errors++;
    end
    @(negedge clk);
    msix_rd_valid  = 1;
    msix_rd_vector = 5;
    @(negedge clk);
    msix_rd_valid = 0;
    if (msix_rd_entry.addr != 64'h0000_BEEF_0000_0000 || msix_rd_entry.data != 32'h1234_5678) begin
      $error("MSI-X entry read %h %h", msix_rd_entry.addr, msix_rd_entry.data);
      errors++;
    end
    msix_pending = '0;
    msix_pending[128] = 1;
    msix_pending[33] = 1;
    expect_read(17'h3004, 32'h0000_0002);
    expect_read(17'h3010, 32'h0000_0001);
    expect_read(17'h3014, 32'h0);

    $display("regs test: controller enable");
    write(17'h0024, 32'h000F_001F);
    write(17'h0028, 32'h0001_0FFF);
    write(17'h002C, 32'h0000_0002);
    write(17'h0030, 32'h0002_0000);
    expect_read(17'h0028, 32'h0001_0000);
    write(17'h1000, 32'h0000_0001);
    expect_event(EVT_DB_INVALID_REG, 0);
    write(17'h0014, 32'h0000_0001);
    wait_ready(1);
    expect_read(FW + 17'h0004, 32'd1);
    expect_event(EVT_CTRL_READY, 0);
    expect_read(FW + 17'h0008, 32'h0);

    $display("regs test: doorbells");
    write(17'h1000, 32'h0000_0003);
    repeat (8) @(negedge clk);
    if (!sq_ready[0]) begin
      $error("SQ 0 doorbell did not reach the queue context");
      errors++;
    end
    write(17'h1000 + 4 * 10, 32'h1);
    expect_event(EVT_DB_INVALID_REG, 10);
    write(17'h1000, 32'h1, 4'b0001);
    expect_event(EVT_DB_INVALID_VALUE, 0);
    write(17'h1000 + 4 * (2 * NUM_QP), 32'h1);
    expect_event(EVT_DB_INVALID_REG, 2 * NUM_QP);
    write(17'h1004, 32'h5);
    expect_event(EVT_DB_INVALID_VALUE, 1);
    write(17'h1000, 32'd40);
    expect_event(EVT_DB_INVALID_VALUE, 0);

    $display("regs test: queue commands");
    write(FW + 17'h0100, 32'd1);
    write(FW + 17'h0104, 32'd63);
    write(FW + 17'h0108, 32'h0000_3000);
    write(FW + 17'h010C, 32'h0000_0000);
    write(FW + 17'h0110, 32'h0304_0000);
    write(FW + 17'h0114, 32'd2);
    expect_event(EVT_QCMD_DONE, {4'd0, 1'b0, 3'd2, 8'd1});
    expect_read(FW + 17'h0118, 32'h0000_0200);
    write(FW + 17'h0110, 32'h0003_0201);
    write(FW + 17'h0114, 32'd1);
    expect_event(EVT_QCMD_DONE, {4'd0, 1'b0, 3'd1, 8'd1});
    if (sq_tenant[1] != 5'd2 || sq_prio[1] != PRIO_LOW) begin
      $error("SQ 1 attributes tenant %0d prio %0d", sq_tenant[1], sq_prio[1]);
      errors++;
    end
    write(FW + 17'h0114, 32'd4);
    expect_event(EVT_QCMD_DONE, {4'd4, 1'b0, 3'd4, 8'd1});
    write(FW + 17'h0100, 32'd0);
    write(FW + 17'h0114, 32'd3);
    expect_event(EVT_QCMD_DONE, {4'd1, 1'b0, 3'd3, 8'd0});
    expect_read(FW + 17'h0118, 32'h0000_0301);
    write(FW + 17'h0100, 32'd1);
    write(FW + 17'h0114, 32'd3);
    expect_event(EVT_SQ_DELETED, 1);
    expect_event(EVT_QCMD_DONE, {4'd0, 1'b0, 3'd3, 8'd1});

    $display("regs test: admin mailbox and interrupt");
    write(FW + 17'h000C, 32'h2);
    admin.slot = 9'd77;
    admin.sqe = '0;
    admin.sqe[3*32+:32] = 32'hCAFE_F00D;
    admin_valid = 1;
    @(negedge clk);
    admin_valid = 0;
    repeat (3) @(negedge clk);
    if (!fw_irq) begin
      $error("fw_irq low with an admin command waiting");
      errors++;
    end
    expect_read(FW + 17'h0200, {1'b1, 6'b0, 9'd77, 11'b0, 5'd1});
    expect_read(FW + 17'h0008, 32'h0001_0000);
    expect_read(FW + 17'h0240 + 12, 32'hCAFE_F00D);
    write(FW + 17'h0208, 32'h0000_0042);
    admin_cpl_ready = 0;
    write(FW + 17'h020C, {7'b0, 9'd77, 1'b0, 15'h0002});
    if (!admin_cpl_valid || admin_cpl.slot != 9'd77 || admin_cpl.dw0 != 32'h42 ||
        admin_cpl.status != 15'h0002) begin
      $error("admin completion slot %0d dw0 %h status %h", admin_cpl.slot, admin_cpl.dw0,
             admin_cpl.status);
      errors++;
    end
    admin_cpl_ready = 1;
    write(FW + 17'h0204, 32'h0);
    expect_read(FW + 17'h0200, 32'h0);
    repeat (3) @(negedge clk);
    if (fw_irq) begin
      $error("fw_irq high with nothing waiting");
      errors++;
    end

    $display("regs test: event overflow");
    for (int i = 0; i < 18; i++) write(17'h1000 + 4 * 300, 32'h0);
    repeat (20) @(negedge clk);
    expect_read(FW + 17'h0008, 32'h0000_0110);
    write(FW + 17'h0008, 32'h0000_0100);
    expect_read(FW + 17'h0008, 32'h0000_0010);
    for (int i = 0; i < 16; i++) expect_event(EVT_DB_INVALID_REG, 300);
    expect_read(FW + 17'h0010, 32'h0);

    $display("regs test: shutdown and controller disable");
    if (ctrl_stop) begin
      $error("I/O commands stopped while the controller is enabled");
      errors++;
    end
    write(17'h0014, 32'h0000_4001);
    repeat (4) @(negedge clk);
    expect_read(17'h001C, 32'h0000_0009);
    if (ctrl_stop) begin
      $error("I/O commands still stopped after shutdown complete");
      errors++;
    end
    write(17'h0014, 32'h0000_0000);
    @(negedge clk);
    if (!ctrl_stop) begin
      $error("I/O commands not stopped after CC.EN cleared");
      errors++;
    end
    wait_ready(0);
    if (!ctrl_stop) begin
      $error("I/O commands not stopped while the controller is disabled");
      errors++;
    end
    expect_event(EVT_CTRL_STOPPED, 0);
    expect_event(EVT_CTRL_CLEARED, 0);
    expect_read(FW + 17'h0004, 32'd0);
    write(17'h1000, 32'h1);
    expect_event(EVT_DB_INVALID_REG, 0);

    // Hold the stop with commands left, and write CC.EN back to 1 meanwhile
    $display("regs test: CC.EN written back during a stop");
    write(17'h0014, 32'h0000_0001);
    wait_ready(1);
    expect_event(EVT_CTRL_READY, 0);
    ctrl_idle = 1'b0;
    write(17'h0014, 32'h0000_0000);
    repeat (4) @(negedge clk);
    write(17'h0014, 32'h0000_0001);
    repeat (50) @(negedge clk);
    expect_read(17'h001C, 32'h0000_0001);
    if (!ctrl_stop) begin
      $error("I/O commands no longer stopped after CC.EN was written back during the stop");
      errors++;
    end
    ctrl_idle = 1'b1;
    expect_event(EVT_CTRL_STOPPED, 0);
    expect_event(EVT_CTRL_CLEARED, 0);
    expect_event(EVT_CTRL_READY, 0);
    wait_ready(1);
    if (ctrl_stop) begin
      $error("I/O commands still stopped after the controller was enabled again");
      errors++;
    end
    write(17'h0014, 32'h0000_0000);
    wait_ready(0);
    expect_event(EVT_CTRL_STOPPED, 0);
    expect_event(EVT_CTRL_CLEARED, 0);

    // Vector 5 still holds its entry in the table RAM, which has no reset. After a reset
    // the entry must read zero, even once only its mask word has been written.
    $display("regs test: MSI-X table after reset");
    @(posedge clk);
    rst_n <= 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    expect_read(17'h2000 + 16 * 5 + 4, 32'h0);
    expect_read(17'h2000 + 16 * 5 + 12, 32'h1);
    write(17'h2000 + 16 * 5 + 12, 32'h0);
    expect_read(17'h2000 + 16 * 5 + 12, 32'h0);
    expect_read(17'h2000 + 16 * 5, 32'h0);
    expect_read(17'h2000 + 16 * 5 + 4, 32'h0);
    expect_read(17'h2000 + 16 * 5 + 8, 32'h0);
    @(negedge clk);
    msix_rd_valid  = 1;
    msix_rd_vector = 5;
    @(negedge clk);
    msix_rd_valid = 0;
    if (msix_rd_entry.addr != 64'h0 || msix_rd_entry.data != 32'h0) begin
      $error("MSI-X entry 5 after reset and a mask write: %h %h", msix_rd_entry.addr,
             msix_rd_entry.data);
      errors++;
    end

    test_moves();

    $display("regs test: %0d accesses checked", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2000000;
    $error("regs test: timeout");
    $display("TEST FAILED (timeout)");
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
