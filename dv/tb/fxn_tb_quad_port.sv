// One instance of a bench with several instances

`timescale 1ns / 1ps

module fxn_tb_quad_port
  import fxn_tb_pkg::*;
#(
    parameter int Index = 0
) (
    input  logic         clk,
    output logic         instance_rst_n,
    output logic         med_req_valid,
    input  logic         med_req_ready,
    output logic [  8:0] med_req_tag,
    output logic [  3:0] med_req_op,
    output logic [  4:0] med_req_ns,
    output logic [ 63:0] med_req_slba,
    output logic [ 15:0] med_req_nlb,
    output logic         med_req_fua,
    output logic         med_req_lr,
    output logic         med_req_deac,
    input  logic         med_rsp_valid,
    output logic         med_rsp_ready,
    input  logic [  8:0] med_rsp_tag,
    input  logic [  3:0] med_rsp_status,
    output logic         med_wr_tvalid,
    input  logic         med_wr_tready,
    output logic [511:0] med_wr_tdata,
    output logic [ 63:0] med_wr_tmeta,
    output logic [  8:0] med_wr_tid,
    output logic         med_wr_tlast,
    output logic         med_wr_tuser_abort,
    input  logic         med_rd_tvalid,
    output logic         med_rd_tready,
    input  logic [511:0] med_rd_tdata,
    input  logic [ 63:0] med_rd_tmeta,
    input  logic [  8:0] med_rd_tid,
    input  logic         med_rd_tlast,
    input  logic [ 15:0] med_rd_tuser_blk,
    input  logic         med_rd_tuser_dealloc,
    input  logic         med_rd_tuser_uncorr,
    output logic         med_drain_req,
    input  logic         med_drain_ack
);

  // Reference model of this instance
  fxn_tb_env env = new();

  logic rst_n;
  assign instance_rst_n = rst_n;


  // AXI4-Lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [16:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [16:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Host AXI4
  logic [5:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [5:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [5:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // MSI-X
  logic msix_awvalid;
  logic msix_awready;
  logic [63:0] msix_awaddr;
  logic msix_wvalid;
  logic msix_wready;
  logic [31:0] msix_wdata;
  logic [3:0] msix_wstrb;
  logic msix_bvalid;
  logic msix_bready;
  logic [1:0] msix_bresp;
  logic msix_enable;
  logic msix_function_mask;

  logic fw_irq;

  string test_name = "quad";
  longint unsigned budget;

  // Design under test
  fxn_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .msix_awvalid(msix_awvalid),
      .msix_awready(msix_awready),
      .msix_awaddr(msix_awaddr),
      .msix_wvalid(msix_wvalid),
      .msix_wready(msix_wready),
      .msix_wdata(msix_wdata),
      .msix_wstrb(msix_wstrb),
      .msix_bvalid(msix_bvalid),
      .msix_bready(msix_bready),
      .msix_bresp(msix_bresp),
      .msix_enable(msix_enable),
      .msix_function_mask(msix_function_mask),
      .med_req_valid(med_req_valid),
      .med_req_ready(med_req_ready),
      .med_req_tag(med_req_tag),
      .med_req_op(med_req_op),
      .med_req_ns(med_req_ns),
      .med_req_slba(med_req_slba),
      .med_req_nlb(med_req_nlb),
      .med_req_fua(med_req_fua),
      .med_req_lr(med_req_lr),
      .med_req_deac(med_req_deac),
      .med_rsp_valid(med_rsp_valid),
      .med_rsp_ready(med_rsp_ready),
      .med_rsp_tag(med_rsp_tag),
      .med_rsp_status(med_rsp_status),
      .med_wr_tvalid(med_wr_tvalid),
      .med_wr_tready(med_wr_tready),
      .med_wr_tdata(med_wr_tdata),
      .med_wr_tmeta(med_wr_tmeta),
      .med_wr_tid(med_wr_tid),
      .med_wr_tlast(med_wr_tlast),
      .med_wr_tuser_abort(med_wr_tuser_abort),
      .med_rd_tvalid(med_rd_tvalid),
      .med_rd_tready(med_rd_tready),
      .med_rd_tdata(med_rd_tdata),
      .med_rd_tmeta(med_rd_tmeta),
      .med_rd_tid(med_rd_tid),
      .med_rd_tlast(med_rd_tlast),
      .med_rd_tuser_blk(med_rd_tuser_blk),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr),
      .med_drain_req(med_drain_req),
      .med_drain_ack(med_drain_ack),
      .fw_irq(fw_irq)
  );

  // Models
  fxn_tb_host_mem host (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  fxn_tb_msix msix (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(msix_awvalid),
      .awready(msix_awready),
      .awaddr(msix_awaddr),
      .wvalid(msix_wvalid),
      .wready(msix_wready),
      .wdata(msix_wdata),
      .wstrb(msix_wstrb),
      .bvalid(msix_bvalid),
      .bready(msix_bready),
      .bresp(msix_bresp),
      .enable(msix_enable),
      .function_mask(msix_function_mask)
  );


  // Point the models at this instance's environment
  initial begin
    env.label = $sformatf("instance %0d: ", Index);
    host.env = env;
    msix.env = env;
  end

  always @(posedge clk) env.cycle++;

  // Sample AXI-Lite handshakes before the edge's updates land, then count the sample
  longint unsigned lite_samples;
  bit lite_aw_fire;
  bit lite_w_fire;
  bit lite_b_fire;
  bit lite_ar_fire;
  bit lite_r_fire;
  bit [1:0] lite_bresp;
  bit [1:0] lite_rresp;
  bit [31:0] lite_rdata;
  always @(posedge clk) begin
    lite_aw_fire = s_axil_awvalid && s_axil_awready;
    lite_w_fire = s_axil_wvalid && s_axil_wready;
    lite_b_fire = s_axil_bvalid && s_axil_bready;
    lite_ar_fire = s_axil_arvalid && s_axil_arready;
    lite_r_fire = s_axil_rvalid && s_axil_rready;
    lite_bresp = s_axil_bresp;
    lite_rresp = s_axil_rresp;
    lite_rdata = s_axil_rdata;
    lite_samples++;
  end

  // Drive the AXI-Lite handshake from one process
  // One transaction can lower a valid or ready in the same time step as the next one raises it,
  // often from another process. Tasks set these variables and only this block writes the ports,
  // because Verilator commits nonblocking writes to a variable in source order, not run order.
  bit lite_awvalid;
  bit lite_wvalid;
  bit lite_bready;
  bit lite_arvalid;
  bit lite_rready;
  always @(lite_awvalid, lite_wvalid, lite_bready, lite_arvalid, lite_rready) begin
    s_axil_awvalid <= lite_awvalid;
    s_axil_wvalid <= lite_wvalid;
    s_axil_bready <= lite_bready;
    s_axil_arvalid <= lite_arvalid;
    s_axil_rready <= lite_rready;
  end

  // Wait for the next sampled edge
  task automatic lite_wait_edge();
    longint unsigned seen = lite_samples;
    wait (lite_samples != seen);
  endtask

  // Outputs stay quiet in reset
`ifndef SYNTHESIS
  assert property (@(posedge clk) reset_checks && !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !msix_awvalid && !msix_wvalid)
  else env.fail("AXI-Lite or MSI-X valid or ready high in reset");
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else env.fail("AXI-Lite write response dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else env.fail("AXI-Lite read data changed before it was taken");
`endif

  `include "fxn_tb_host.svh"
  `include "fxn_tb_mbox.svh"

  // Traffic of one instance
  bit traffic_stop;
  bit traffic_end;
  bit traffic_waiting = 1;
  int rounds_done;
  int resets;
  bit started;
  fxn_tb_cmd round_writes[$];

  // Hold the ports idle and raise the first reset
  initial begin
    rst_n = 1;
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    s_axil_awaddr = 0;
    s_axil_awprot = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_araddr = 0;
    s_axil_arprot = 0;
    msix_enable = 1;
    msix_function_mask = 0;
    #0.5 rst_n = 0;
    #0;
    apply_plusargs();
    repeat (10) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);
    fork
      cq_consumer();
      fw_admin_server();
    join_none
    started = 1;
  end

  // Bring up namespace 1, tenant 0 and queue pair 1
  // Odd instances use 4 KiB blocks with 8 bytes of separate metadata, so the backend carries
  // two formats at once.
  task automatic quad_setup();
    /*verilator no_inline_task*/
    consumer_enable = 1;
    admin_serve = 1;
    basic_setup(Index % 2, (Index % 2) * 8, 0, 64);
    env.sqs[1].next_cid = 16'(1000 * resets + 1);
    if (resets == 0) env.preload_blocks(0, 0, 512);
  endtask

  // Run rounds of eight Reads and Writes on separate ranges, each round to its end
  task automatic quad_traffic(int rounds);
    /*verilator no_inline_task*/
    traffic_stop = 0;
    traffic_end = 0;
    for (int round = 0; round < rounds && !traffic_stop && !traffic_end; round++) begin
      round_writes.delete();
      traffic_waiting = 0;
      for (int i = 0; i < 8; i++) begin
        bit write = 1'($urandom_range(0, 1));
        fxn_tb_cmd cmd = make_io(1, write ? OpWrite : OpRead, 1, 64 * i + $urandom_range(0, 48),
                                 $urandom_range(0, 7));
        submit(cmd, i % 3 == 2 || i == 7);
        if (write) round_writes.push_back(cmd);
      end
      traffic_waiting = 1;
      wait_idle(400000);
      if (!traffic_stop) rounds_done++;
    end
    traffic_waiting = 1;
  endtask

  // End the traffic after the round in progress, which runs to its end and counts
  function automatic void quad_end_traffic();
    traffic_end = 1;
  endfunction

  // Stop submitting and let the AXI-Lite driver go quiet
  task automatic quad_quiet();
    /*verilator no_inline_task*/
    traffic_stop = 1;
    consumer_enable = 0;
    admin_serve = 0;
    wait (traffic_waiting);
    while (lite_busy || fxn_tb_lite_queue::posted != fxn_tb_lite_queue::retired) @(posedge clk);
  endtask

  // Reset the instance alone, the backend running on
  // The reset falls just after a rising edge, as one launched from a clk flop does
  task automatic quad_reset();
    /*verilator no_inline_task*/
    @(posedge clk);
    #0.3 rst_n = 0;
    resets++;
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    foreach (env.msix_masked[v]) env.msix_masked[v] = 1;
    foreach (env.namespaces[n]) env.namespaces[n].valid = 0;
    env.note("reset");
    repeat (4) @(posedge clk);
  endtask

  // Release the reset with an AXI-Lite transfer on offer, and check each port until the drain ends
  // With write_first set, a write of IRQ_MASK is offered and read back, else a read of VS.
  task automatic quad_release(bit write_first);
    /*verilator no_inline_task*/
    longint unsigned rise;
    longint unsigned limit;
    int edges = 0;
    bit answered = 0;
    bit drain_raised = 0;
    bit drain_ended = 0;
    bit [31:0] value;
    #0.3;
    rst_n = 1;
    rise = env.cycle;
    lite_busy = 1;
    if (write_first) begin
      lite_awvalid = 1;
      lite_wvalid = 1;
      lite_bready = 1;
      s_axil_awaddr = 17'(FwIrqMask);
      s_axil_awprot = 0;
      s_axil_wdata = 32'h5;
      s_axil_wstrb = 4'hF;
    end else begin
      lite_arvalid = 1;
      lite_rready = 1;
      s_axil_araddr = 17'(RegVs);
      s_axil_arprot = 0;
    end
    limit = env.cycle + 60000;
    while (env.cycle < limit && !(answered && drain_ended)) begin
      lite_wait_edge();
      edges++;

      // Take the offered transfer
      if (lite_aw_fire) lite_awvalid = 0;
      if (lite_w_fire) lite_wvalid = 0;
      if (lite_ar_fire) lite_arvalid = 0;
      if (write_first && lite_b_fire) begin
        if (lite_bresp != RespOkay) env.fail($sformatf("first write after reset got response %0d", lite_bresp));
        lite_bready = 0;
        answered = 1;
        env.note($sformatf("first write after reset answered at edge %0d after the rise", edges));
      end
      if (!write_first && lite_r_fire) begin
        if (lite_rdata != 32'h0001_0400 || lite_rresp != RespOkay)
          env.fail($sformatf("first read after reset returned %08h response %0d", lite_rdata, lite_rresp));
        lite_rready = 0;
        answered = 1;
        env.note($sformatf("first read after reset answered at edge %0d after the rise", edges));
      end

      // Check the media ports until the drain ends
      // The release takes effect at the second edge after the rise, so the first cycle after it
      // ends at the third edge, and the readies must be low in it and high from the next.
      if (!drain_ended) begin
        if (edges == 3 && (med_rd_tready || med_rsp_ready))
          env.fail($sformatf("media read ready %0d and response ready %0d in the first cycle after the release",
                             med_rd_tready, med_rsp_ready));
        if (edges >= 4 && !(med_rd_tready && med_rsp_ready))
          env.fail($sformatf("media read ready %0d and response ready %0d in cycle %0d after the reset's rise, before the drain ended",
                             med_rd_tready, med_rsp_ready, edges));
        if (med_req_valid || med_wr_tvalid) env.fail("media request or write beat offered before the drain ended");
        if (med_drain_req) drain_raised = 1;
        if (drain_raised && !med_drain_req) begin
          drain_ended = 1;
          env.note($sformatf("drain ended %0d cycles after the reset's rise", edges));
        end
      end
      if (m_axi_arvalid || m_axi_awvalid || msix_awvalid)
        env.fail("host or MSI-X transfer started before the controller was enabled");
    end
    if (!answered) env.fail("the transfer offered at the reset's release was never answered");
    if (!drain_ended) env.fail("the media drain did not end");
    lite_busy = 0;
    if (write_first) begin
      lite_read(FwIrqMask, value);
      if (value[2:0] != 3'h5) env.fail($sformatf("IRQ_MASK written in the first cycle reads %08h", value));
      lite_write(FwIrqMask, 0);
    end
  endtask

  // Every block of a Write cut by the reset holds its old or its new data
  function automatic void quad_check_cut_writes();
    int wrong = 0;
    foreach (round_writes[w]) begin
      fxn_tb_cmd cmd = round_writes[w];
      if (!cmd.validated) continue;
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + b);
        if (!env.same_bytes(now, cmd.write_image[b]) && !env.same_bytes(now, cmd.old_image[b]) && wrong < 4) begin
          env.fail($sformatf("%s cut by the reset left block %0d holding neither old nor new data",
                             cmd.describe(), cmd.slba + b));
          wrong++;
        end
      end
    end
    env.note($sformatf("%0d writes of the cut round hold old or new data", round_writes.size()));
  endfunction

endmodule
