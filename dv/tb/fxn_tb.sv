// Flaxen-NVMe top-level testbench

`timescale 1ns / 1ps

module fxn_tb;
  import fxn_tb_pkg::*;

  logic clk;
  logic rst_n;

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

  // Media
  logic med_req_valid;
  logic med_req_ready;
  logic [8:0] med_req_tag;
  logic [3:0] med_req_op;
  logic [4:0] med_req_ns;
  logic [63:0] med_req_slba;
  logic [15:0] med_req_nlb;
  logic med_req_fua;
  logic med_req_lr;
  logic med_req_deac;
  logic med_rsp_valid;
  logic med_rsp_ready;
  logic [8:0] med_rsp_tag;
  logic [3:0] med_rsp_status;
  logic med_wr_tvalid;
  logic med_wr_tready;
  logic [511:0] med_wr_tdata;
  logic [63:0] med_wr_tmeta;
  logic [8:0] med_wr_tid;
  logic med_wr_tlast;
  logic med_wr_tuser_abort;
  logic med_rd_tvalid;
  logic med_rd_tready;
  logic [511:0] med_rd_tdata;
  logic [63:0] med_rd_tmeta;
  logic [8:0] med_rd_tid;
  logic med_rd_tlast;
  logic [15:0] med_rd_tuser_blk;
  logic med_rd_tuser_dealloc;
  logic med_rd_tuser_uncorr;
  logic med_drain_req;
  logic med_drain_ack;

  // The media backend has its own reset and runs on through the instance's
  logic backend_rst_n;

  // Without the drain ports the backend must share the instance's reset
`ifdef FXN_MEDIA_DRAIN
  localparam bit MediaDrainPort = 1;
`else
  localparam bit MediaDrainPort = 0;
  always_comb med_drain_req = 0;
`endif

  logic fw_irq;

  string test_name;
  string missed_figures[$];
  longint unsigned budget;
  bit finished;
  bit test_done;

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
`ifdef FXN_MEDIA_DRAIN
      .med_drain_req(med_drain_req),
      .med_drain_ack(med_drain_ack),
`endif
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

  fxn_tb_media media (
      .clk(clk),
      .rst_n(MediaDrainPort ? backend_rst_n : rst_n),
      .instance_rst_n(rst_n),
      .drain_port(MediaDrainPort),
      .drain_req(med_drain_req),
      .drain_ack(med_drain_ack),
      .req_valid(med_req_valid),
      .req_ready(med_req_ready),
      .req_tag(med_req_tag),
      .req_op(med_req_op),
      .req_ns(med_req_ns),
      .req_slba(med_req_slba),
      .req_nlb(med_req_nlb),
      .req_fua(med_req_fua),
      .req_lr(med_req_lr),
      .req_deac(med_req_deac),
      .rsp_valid(med_rsp_valid),
      .rsp_ready(med_rsp_ready),
      .rsp_tag(med_rsp_tag),
      .rsp_status(med_rsp_status),
      .wr_tvalid(med_wr_tvalid),
      .wr_tready(med_wr_tready),
      .wr_tdata(med_wr_tdata),
      .wr_tmeta(med_wr_tmeta),
      .wr_tid(med_wr_tid),
      .wr_tlast(med_wr_tlast),
      .wr_tuser_abort(med_wr_tuser_abort),
      .rd_tvalid(med_rd_tvalid),
      .rd_tready(med_rd_tready),
      .rd_tdata(med_rd_tdata),
      .rd_tmeta(med_rd_tmeta),
      .rd_tid(med_rd_tid),
      .rd_tlast(med_rd_tlast),
      .rd_tuser_blk(med_rd_tuser_blk),
      .rd_tuser_dealloc(med_rd_tuser_dealloc),
      .rd_tuser_uncorr(med_rd_tuser_uncorr)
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

  // Clock and cycle count
  initial begin
    clk = 0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) env.cycle++;

  // Check quiet ports from the second edge of the first reset, because flops that start at
  // random values in a two-state run only see that reset at the first edge
  always @(posedge clk) reset_checks <= 1;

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

  // Watchdog
  always @(posedge clk) begin
    if (!finished && budget != 0 && env.cycle > budget) begin
      env.fail($sformatf("test %s did not finish in %0d cycles", test_name, budget));
      finish_test();
    end
  end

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
  `include "fxn_tb_tests_cvs.svh"
  `include "fxn_tb_tests_host.svh"
  `include "fxn_tb_tests_rate.svh"
  `include "fxn_tb_tests_stop.svh"
  `include "fxn_tb_tests_paths.svh"
  `include "fxn_tb_tests.svh"

  // End the run with the verdict
  task automatic finish_test();
    if (finished) return;
    finished = 1;

    // Fail missed figures last. The simulator stops at its first error, so an earlier miss
    // would skip the drain and final checks, and a later fault would pass as the known miss.
    foreach (missed_figures[i]) env.fail({"figure missed: ", missed_figures[i]});

    env.cover_report(test_name);
    $display("%0d cycles run of a budget of %0d", env.cycle, budget);
    if (env.errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", env.errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  final begin
    if (!finished) $display("TEST FAILED");
  end

  // Quiet the design's assertions at the first edge of a random start
  // A variable that starts low gets no falling edge in Verilator. When the reset synchronizer
  // starts low, the design's flops keep their random values up to the first edge, which resets
  // them, and the assertions at that edge would check the values from before the reset.
`ifdef VERILATOR
  initial begin
    if ($test$plusargs("random_init")) begin
      $assertoff(0, dut);
      @(posedge clk);
      #0.1 $asserton(0, dut);
    end
  end
`endif

  // Select and run the test
  // Give the reset a falling edge, which a two-state start would not have
  initial begin
    rst_n = 1;
    backend_rst_n = 1;
    #0.5 rst_n = 0;
    backend_rst_n = 0;
  end

  initial begin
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
    finished = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    budget = test_budget(test_name);
    begin
      longint unsigned value;
      if ($value$plusargs("budget=%d", value)) budget = value;
      if ($value$plusargs("max_cycles=%d", value)) budget = value;
    end
    #0;
    apply_plusargs();
    $display("running test %s, budget %0d cycles", test_name, budget);
    repeat (10) @(posedge clk);
    rst_n <= 1;
    backend_rst_n <= 1;
    repeat (5) @(posedge clk);
    fork
      cq_consumer();
      fw_admin_server();
    join_none
    run_test(test_name);
    drain();
    final_checks();
    finish_test();
  end

endmodule
