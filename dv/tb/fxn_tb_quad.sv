// Top-level testbench of four instances on one media backend

`timescale 1ns / 1ps

module fxn_tb_quad;
  import fxn_tb_pkg::*;

  localparam int Instances = 4;

  logic clk;
  logic backend_rst_n;
  logic [Instances-1:0] instance_rst_n;

  // Media ports of every instance
  logic [Instances-1:0] med_req_valid;
  logic [Instances-1:0] med_req_ready;
  logic [Instances-1:0][8:0] med_req_tag;
  logic [Instances-1:0][3:0] med_req_op;
  logic [Instances-1:0][4:0] med_req_ns;
  logic [Instances-1:0][63:0] med_req_slba;
  logic [Instances-1:0][15:0] med_req_nlb;
  logic [Instances-1:0] med_req_fua;
  logic [Instances-1:0] med_req_lr;
  logic [Instances-1:0] med_req_deac;
  logic [Instances-1:0] med_rsp_valid;
  logic [Instances-1:0] med_rsp_ready;
  logic [Instances-1:0][8:0] med_rsp_tag;
  logic [Instances-1:0][3:0] med_rsp_status;
  logic [Instances-1:0] med_wr_tvalid;
  logic [Instances-1:0] med_wr_tready;
  logic [Instances-1:0][511:0] med_wr_tdata;
  logic [Instances-1:0][63:0] med_wr_tmeta;
  logic [Instances-1:0][8:0] med_wr_tid;
  logic [Instances-1:0] med_wr_tlast;
  logic [Instances-1:0] med_wr_tuser_abort;
  logic [Instances-1:0] med_rd_tvalid;
  logic [Instances-1:0] med_rd_tready;
  logic [Instances-1:0][511:0] med_rd_tdata;
  logic [Instances-1:0][63:0] med_rd_tmeta;
  logic [Instances-1:0][8:0] med_rd_tid;
  logic [Instances-1:0] med_rd_tlast;
  logic [Instances-1:0][15:0] med_rd_tuser_blk;
  logic [Instances-1:0] med_rd_tuser_dealloc;
  logic [Instances-1:0] med_rd_tuser_uncorr;
  logic [Instances-1:0] med_drain_req;
  logic [Instances-1:0] med_drain_ack;

  string test_name;
  longint unsigned max_cycles;
  longint unsigned cycle;
  bit finished;

  // Instances with their own host side and reference model
  fxn_tb_quad_port #(
      .Index(0)
  ) port0 (
      .clk(clk),
      .instance_rst_n(instance_rst_n[0]),
      .med_req_valid(med_req_valid[0]),
      .med_req_ready(med_req_ready[0]),
      .med_req_tag(med_req_tag[0]),
      .med_req_op(med_req_op[0]),
      .med_req_ns(med_req_ns[0]),
      .med_req_slba(med_req_slba[0]),
      .med_req_nlb(med_req_nlb[0]),
      .med_req_fua(med_req_fua[0]),
      .med_req_lr(med_req_lr[0]),
      .med_req_deac(med_req_deac[0]),
      .med_rsp_valid(med_rsp_valid[0]),
      .med_rsp_ready(med_rsp_ready[0]),
      .med_rsp_tag(med_rsp_tag[0]),
      .med_rsp_status(med_rsp_status[0]),
      .med_wr_tvalid(med_wr_tvalid[0]),
      .med_wr_tready(med_wr_tready[0]),
      .med_wr_tdata(med_wr_tdata[0]),
      .med_wr_tmeta(med_wr_tmeta[0]),
      .med_wr_tid(med_wr_tid[0]),
      .med_wr_tlast(med_wr_tlast[0]),
      .med_wr_tuser_abort(med_wr_tuser_abort[0]),
      .med_rd_tvalid(med_rd_tvalid[0]),
      .med_rd_tready(med_rd_tready[0]),
      .med_rd_tdata(med_rd_tdata[0]),
      .med_rd_tmeta(med_rd_tmeta[0]),
      .med_rd_tid(med_rd_tid[0]),
      .med_rd_tlast(med_rd_tlast[0]),
      .med_rd_tuser_blk(med_rd_tuser_blk[0]),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc[0]),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr[0]),
      .med_drain_req(med_drain_req[0]),
      .med_drain_ack(med_drain_ack[0])
  );

  fxn_tb_quad_port #(
      .Index(1)
  ) port1 (
      .clk(clk),
      .instance_rst_n(instance_rst_n[1]),
      .med_req_valid(med_req_valid[1]),
      .med_req_ready(med_req_ready[1]),
      .med_req_tag(med_req_tag[1]),
      .med_req_op(med_req_op[1]),
      .med_req_ns(med_req_ns[1]),
      .med_req_slba(med_req_slba[1]),
      .med_req_nlb(med_req_nlb[1]),
      .med_req_fua(med_req_fua[1]),
      .med_req_lr(med_req_lr[1]),
      .med_req_deac(med_req_deac[1]),
      .med_rsp_valid(med_rsp_valid[1]),
      .med_rsp_ready(med_rsp_ready[1]),
      .med_rsp_tag(med_rsp_tag[1]),
      .med_rsp_status(med_rsp_status[1]),
      .med_wr_tvalid(med_wr_tvalid[1]),
      .med_wr_tready(med_wr_tready[1]),
      .med_wr_tdata(med_wr_tdata[1]),
      .med_wr_tmeta(med_wr_tmeta[1]),
      .med_wr_tid(med_wr_tid[1]),
      .med_wr_tlast(med_wr_tlast[1]),
      .med_wr_tuser_abort(med_wr_tuser_abort[1]),
      .med_rd_tvalid(med_rd_tvalid[1]),
      .med_rd_tready(med_rd_tready[1]),
      .med_rd_tdata(med_rd_tdata[1]),
      .med_rd_tmeta(med_rd_tmeta[1]),
      .med_rd_tid(med_rd_tid[1]),
      .med_rd_tlast(med_rd_tlast[1]),
      .med_rd_tuser_blk(med_rd_tuser_blk[1]),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc[1]),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr[1]),
      .med_drain_req(med_drain_req[1]),
      .med_drain_ack(med_drain_ack[1])
  );

  fxn_tb_quad_port #(
      .Index(2)
  ) port2 (
      .clk(clk),
      .instance_rst_n(instance_rst_n[2]),
      .med_req_valid(med_req_valid[2]),
      .med_req_ready(med_req_ready[2]),
      .med_req_tag(med_req_tag[2]),
      .med_req_op(med_req_op[2]),
      .med_req_ns(med_req_ns[2]),
      .med_req_slba(med_req_slba[2]),
      .med_req_nlb(med_req_nlb[2]),
      .med_req_fua(med_req_fua[2]),
      .med_req_lr(med_req_lr[2]),
      .med_req_deac(med_req_deac[2]),
      .med_rsp_valid(med_rsp_valid[2]),
      .med_rsp_ready(med_rsp_ready[2]),
      .med_rsp_tag(med_rsp_tag[2]),
      .med_rsp_status(med_rsp_status[2]),
      .med_wr_tvalid(med_wr_tvalid[2]),
      .med_wr_tready(med_wr_tready[2]),
      .med_wr_tdata(med_wr_tdata[2]),
      .med_wr_tmeta(med_wr_tmeta[2]),
      .med_wr_tid(med_wr_tid[2]),
      .med_wr_tlast(med_wr_tlast[2]),
      .med_wr_tuser_abort(med_wr_tuser_abort[2]),
      .med_rd_tvalid(med_rd_tvalid[2]),
      .med_rd_tready(med_rd_tready[2]),
      .med_rd_tdata(med_rd_tdata[2]),
      .med_rd_tmeta(med_rd_tmeta[2]),
      .med_rd_tid(med_rd_tid[2]),
      .med_rd_tlast(med_rd_tlast[2]),
      .med_rd_tuser_blk(med_rd_tuser_blk[2]),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc[2]),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr[2]),
      .med_drain_req(med_drain_req[2]),
      .med_drain_ack(med_drain_ack[2])
  );

  fxn_tb_quad_port #(
      .Index(3)
  ) port3 (
      .clk(clk),
      .instance_rst_n(instance_rst_n[3]),
      .med_req_valid(med_req_valid[3]),
      .med_req_ready(med_req_ready[3]),
      .med_req_tag(med_req_tag[3]),
      .med_req_op(med_req_op[3]),
      .med_req_ns(med_req_ns[3]),
      .med_req_slba(med_req_slba[3]),
      .med_req_nlb(med_req_nlb[3]),
      .med_req_fua(med_req_fua[3]),
      .med_req_lr(med_req_lr[3]),
      .med_req_deac(med_req_deac[3]),
      .med_rsp_valid(med_rsp_valid[3]),
      .med_rsp_ready(med_rsp_ready[3]),
      .med_rsp_tag(med_rsp_tag[3]),
      .med_rsp_status(med_rsp_status[3]),
      .med_wr_tvalid(med_wr_tvalid[3]),
      .med_wr_tready(med_wr_tready[3]),
      .med_wr_tdata(med_wr_tdata[3]),
      .med_wr_tmeta(med_wr_tmeta[3]),
      .med_wr_tid(med_wr_tid[3]),
      .med_wr_tlast(med_wr_tlast[3]),
      .med_wr_tuser_abort(med_wr_tuser_abort[3]),
      .med_rd_tvalid(med_rd_tvalid[3]),
      .med_rd_tready(med_rd_tready[3]),
      .med_rd_tdata(med_rd_tdata[3]),
      .med_rd_tmeta(med_rd_tmeta[3]),
      .med_rd_tid(med_rd_tid[3]),
      .med_rd_tlast(med_rd_tlast[3]),
      .med_rd_tuser_blk(med_rd_tuser_blk[3]),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc[3]),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr[3]),
      .med_drain_req(med_drain_req[3]),
      .med_drain_ack(med_drain_ack[3])
  );

  // Shared backend with a return path per instance
  fxn_tb_media_shared #(
      .Instances(Instances)
  ) backend (
      .clk(clk),
      .rst_n(backend_rst_n),
      .instance_rst_n(instance_rst_n),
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
      .rd_tuser_uncorr(med_rd_tuser_uncorr),
      .drain_req(med_drain_req),
      .drain_ack(med_drain_ack)
  );

  // Give each backend lane the environment of its instance
  initial begin
    backend.gen_lane[0].model.env = port0.env;
    backend.gen_lane[1].model.env = port1.env;
    backend.gen_lane[2].model.env = port2.env;
    backend.gen_lane[3].model.env = port3.env;
  end

  // Clock and cycle count
  initial begin
    clk = 0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle++;

  // Check quiet ports from the second edge of the first reset
  always @(posedge clk) reset_checks <= 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (!finished && max_cycles != 0 && cycle > max_cycles) begin
      $error("[%0d] test %s did not finish in %0d cycles", cycle, test_name, max_cycles);
      finished = 1;
      $display("TEST FAILED");
      $finish;
    end
  end

  `include "fxn_tb_quad_tests.svh"

  initial begin
    backend_rst_n = 1;
    #0.5 backend_rst_n = 0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "quad_reset_one";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    $display("running test %s, watchdog %0d cycles", test_name, max_cycles);
    repeat (10) @(posedge clk);
    backend_rst_n <= 1;
    wait (port0.started && port1.started && port2.started && port3.started);
    run_quad_test(test_name);
    finish_quad();
  end

  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
