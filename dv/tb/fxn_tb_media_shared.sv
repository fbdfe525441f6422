// Media backend shared by several instances

module fxn_tb_media_shared
  import fxn_tb_pkg::*;
#(
    parameter int Instances = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [Instances-1:0]         instance_rst_n,
    input  logic [Instances-1:0]         drain_req,
    output logic [Instances-1:0]         drain_ack,
    input  logic [Instances-1:0]         req_valid,
    output logic [Instances-1:0]         req_ready,
    input  logic [Instances-1:0][  8:0]  req_tag,
    input  logic [Instances-1:0][  3:0]  req_op,
    input  logic [Instances-1:0][  4:0]  req_ns,
    input  logic [Instances-1:0][ 63:0]  req_slba,
    input  logic [Instances-1:0][ 15:0]  req_nlb,
    input  logic [Instances-1:0]         req_fua,
    input  logic [Instances-1:0]         req_lr,
    input  logic [Instances-1:0]         req_deac,
    output logic [Instances-1:0]         rsp_valid,
    input  logic [Instances-1:0]         rsp_ready,
    output logic [Instances-1:0][  8:0]  rsp_tag,
    output logic [Instances-1:0][  3:0]  rsp_status,
    input  logic [Instances-1:0]         wr_tvalid,
    output logic [Instances-1:0]         wr_tready,
    input  logic [Instances-1:0][511:0]  wr_tdata,
    input  logic [Instances-1:0][ 63:0]  wr_tmeta,
    input  logic [Instances-1:0][  8:0]  wr_tid,
    input  logic [Instances-1:0]         wr_tlast,
    input  logic [Instances-1:0]         wr_tuser_abort,
    output logic [Instances-1:0]         rd_tvalid,
    input  logic [Instances-1:0]         rd_tready,
    output logic [Instances-1:0][511:0]  rd_tdata,
    output logic [Instances-1:0][ 63:0]  rd_tmeta,
    output logic [Instances-1:0][  8:0]  rd_tid,
    output logic [Instances-1:0]         rd_tlast,
    output logic [Instances-1:0][ 15:0]  rd_tuser_blk,
    output logic [Instances-1:0]         rd_tuser_dealloc,
    output logic [Instances-1:0]         rd_tuser_uncorr
);

  // One request a cycle over all instances, granted in turn
  // A grant stays on its instance until the request is taken, so no offered request is
  // withdrawn from the model's port.
  logic [Instances-1:0] grant;
  logic [Instances-1:0] held;
  logic [Instances-1:0] lane_ready;
  int last_grant;
  longint unsigned taken[Instances];

  always_comb begin
    grant = held & req_valid;
    if (grant == '0)
    for (int step = 1; step <= Instances; step++) begin
      automatic int lane = (last_grant + step) % Instances;
      if (grant == '0 && req_valid[lane]) grant[lane] = 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= Instances - 1;
      held <= '0;
    end else begin
      held <= grant & ~lane_ready;
      for (int lane = 0; lane < Instances; lane++)
      if (grant[lane] && lane_ready[lane]) begin
        last_grant <= lane;
        taken[lane]++;
      end
    end
  end

  // Give every instance its own queues and return path
  for (genvar lane = 0; lane < Instances; lane++) begin : gen_lane
    assign req_ready[lane] = lane_ready[lane] && grant[lane];

    fxn_tb_media model (
        .clk(clk),
        .rst_n(rst_n),
        .instance_rst_n(instance_rst_n[lane]),
        .drain_port(1'b1),
        .drain_req(drain_req[lane]),
        .drain_ack(drain_ack[lane]),
        .req_valid(req_valid[lane] && grant[lane]),
        .req_ready(lane_ready[lane]),
        .req_tag(req_tag[lane]),
        .req_op(req_op[lane]),
        .req_ns(req_ns[lane]),
        .req_slba(req_slba[lane]),
        .req_nlb(req_nlb[lane]),
        .req_fua(req_fua[lane]),
        .req_lr(req_lr[lane]),
        .req_deac(req_deac[lane]),
        .rsp_valid(rsp_valid[lane]),
        .rsp_ready(rsp_ready[lane]),
        .rsp_tag(rsp_tag[lane]),
        .rsp_status(rsp_status[lane]),
        .wr_tvalid(wr_tvalid[lane]),
        .wr_tready(wr_tready[lane]),
        .wr_tdata(wr_tdata[lane]),
        .wr_tmeta(wr_tmeta[lane]),
        .wr_tid(wr_tid[lane]),
        .wr_tlast(wr_tlast[lane]),
        .wr_tuser_abort(wr_tuser_abort[lane]),
        .rd_tvalid(rd_tvalid[lane]),
        .rd_tready(rd_tready[lane]),
        .rd_tdata(rd_tdata[lane]),
        .rd_tmeta(rd_tmeta[lane]),
        .rd_tid(rd_tid[lane]),
        .rd_tlast(rd_tlast[lane]),
        .rd_tuser_blk(rd_tuser_blk[lane]),
        .rd_tuser_dealloc(rd_tuser_dealloc[lane]),
        .rd_tuser_uncorr(rd_tuser_uncorr[lane])
    );
  end

  // At most one request taken a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid & req_ready))
  else $error("shared backend took two requests in one cycle");

endmodule
