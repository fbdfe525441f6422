// Host write channels

module fxn_hif_wr
  import fxn_pkg::*;
#(
    parameter type HWR_REQ_T  = hwr_req_t,
    parameter type HWR_BEAT_T = hwr_beat_t,
    parameter type CQE_WR_T   = cqe_wr_t,
    parameter type WR_RSP_T   = wr_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Host write address, data and response
    output logic      [ AXI_ID_W-1:0] m_awid,
    output addr_t                     m_awaddr,
    output logic      [AXI_LEN_W-1:0] m_awlen,
    output logic      [          2:0] m_awsize,
    output logic      [          1:0] m_awburst,
    output logic                      m_awvalid,
    input  logic                      m_awready,
    output logic      [  HDATA_W-1:0] m_wdata,
    output logic      [  HSTRB_W-1:0] m_wstrb,
    output logic                      m_wlast,
    output logic                      m_wvalid,
    input  logic                      m_wready,
    input  logic      [ AXI_ID_W-1:0] m_bid,
    input  logic      [          1:0] m_bresp,
    input  logic                      m_bvalid,
    output logic                      m_bready,
    // Clients
    input  logic                      hwr_valid,
    output logic                      hwr_ready,
    input  HWR_REQ_T                  hwr,
    input  logic                      hwr_beat_valid,
    output logic                      hwr_beat_ready,
    input  HWR_BEAT_T                 hwr_beat,
    input  logic                      mbx_wr_valid,
    output logic                      mbx_wr_ready,
    input  HWR_REQ_T                  mbx_wr,
    input  logic                      mbx_wr_beat_valid,
    output logic                      mbx_wr_beat_ready,
    input  HWR_BEAT_T                 mbx_wr_beat,
    output logic                      mbx_wr_rsp_valid,
    output logic                      mbx_wr_rsp_err,
    input  logic                      cqe_wr_valid,
    output logic                      cqe_wr_ready,
    input  CQE_WR_T                   cqe_wr,
    output logic                      wr_issue_valid,
    output slot_t                     wr_issue_slot,
    output logic                      wr_rsp_valid,
    output WR_RSP_T                   wr_rsp
);

  localparam int unsigned RSP_DEPTH = 256;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned LANE_W = 2;

  typedef struct packed {
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    logic is_cqe;
    logic is_mbx;
    slot_t slot;
  } aw_beat_t;

  typedef struct packed {
    logic is_cqe;
    logic is_mbx;
    logic [AXI_LEN_W-1:0] len;
    logic [CQE_W-1:0] cqe;
    logic [LANE_W-1:0] lane;
  } order_t;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] strb;
    logic last;
  } w_beat_t;

  typedef struct packed {
    logic  is_cqe;
    logic  is_mbx;
    slot_t slot;
  } rsp_entry_t;

  typedef struct packed {logic [1:0] resp;} b_beat_t;

  // Address stage
  logic aw_in_ready;
  logic aw_in_valid;
  aw_beat_t aw_in;
  logic aw_out_valid;
  aw_beat_t aw_out;
  logic aw_fire;
  logic [1:0] aw_queued;
  logic cqe_first;
  logic pick_cqe;
  logic room;
  logic hwr_fire;
  logic cqe_fire;
  logic data_valid;
  logic data_fire;
  logic pick_mbx;
  logic mbx_first;
  logic mbx_fire;
  HWR_REQ_T data_req;

  // Order of data bursts
  logic order_in_ready;
  logic order_valid;
  logic order_pop;
  order_t order_in;
  order_t order_head;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [3:0] aw_ahead;
  logic w_allowed;
  logic [AXI_LEN_W-1:0] w_beat;

  // Data stage
  logic w_in_ready;
  logic w_in_valid;
  w_beat_t w_in;
  w_beat_t w_out;
  logic w_fire;

  // Response stage
  rsp_entry_t rsp_in;
  logic rsp_valid;
  logic rsp_pop;
  logic [$bits(rsp_entry_t)-1:0] rsp_head;
  rsp_entry_t rsp_entry;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic b_out_valid;
  b_beat_t b_in;
  b_beat_t b_out;

  // Pick a data burst from the data mover or the mailbox, alternating when both wait
  assign data_valid = hwr_valid || mbx_wr_valid;
  assign pick_mbx = mbx_wr_valid && (!hwr_valid || mbx_first);
  assign data_req = pick_mbx ? mbx_wr : hwr;

  // Arbitrate per burst between data and CQEs, alternating when both wait
  // The response queue is checked against bursts still waiting in the address stage, because they
  // are pushed only at their handshake.
  assign room = aw_in_ready && order_in_ready && (32'(rsp_count) + 32'(aw_queued) + 1 < RSP_DEPTH);
  assign pick_cqe = cqe_wr_valid && (!data_valid || cqe_first);
  assign data_fire = room && data_valid && !pick_cqe;
  assign hwr_fire = data_fire && !pick_mbx;
  assign mbx_fire = data_fire && pick_mbx;
  assign cqe_fire = room && pick_cqe;
  assign hwr_ready = room && !pick_cqe && !pick_mbx;
  assign mbx_wr_ready = room && !pick_cqe && pick_mbx;
  assign cqe_wr_ready = room && (cqe_first || !data_valid);
  assign aw_in_valid = data_fire || cqe_fire;

  always_comb begin
    aw_in.addr = pick_cqe ? cqe_wr.addr : data_req.addr;
    aw_in.len = pick_cqe ? '0 : data_req.len;
    aw_in.is_cqe = pick_cqe;
    aw_in.is_mbx = !pick_cqe && pick_mbx;
    aw_in.slot = pick_cqe ? cqe_wr.slot : data_req.slot;
    order_in.is_cqe = pick_cqe;
    order_in.is_mbx = aw_in.is_mbx;
    order_in.len = aw_in.len;
    order_in.cqe = cqe_wr.cqe;
    order_in.lane = cqe_wr.addr[5:4];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_first <= 1'b0;
      mbx_first <= 1'b0;
      aw_queued <= '0;
      wr_issue_valid <= 1'b0;
      wr_issue_slot <= '0;
    end else begin
      if (data_fire) begin
        cqe_first <= 1'b1;
      end else if (cqe_fire) begin
        cqe_first <= 1'b0;
      end
      if (hwr_fire) begin
        mbx_first <= 1'b1;
      end else if (mbx_fire) begin
        mbx_first <= 1'b0;
      end
      aw_queued <= aw_queued + 2'(aw_in_valid) - 2'(aw_fire);
      wr_issue_valid <= hwr_fire;
      if (hwr_fire) begin
        wr_issue_slot <= hwr.slot;
      end
    end
  end

  fxn_lib_skid #(
      .T(aw_beat_t)
  ) u_aw_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_in_valid),
      .in_ready(aw_in_ready),
      .in_data(aw_in),
      .out_valid(aw_out_valid),
      .out_ready(m_awready),
      .out_data(aw_out)
  );

  assign m_awvalid = aw_out_valid;
  assign m_awid = AXI_ID_WRITE;
  assign m_awaddr = aw_out.addr;
  assign m_awlen = aw_out.len;
  assign m_awsize = 3'd6;
  assign m_awburst = 2'b01;
  assign aw_fire = m_awvalid && m_awready;

  // Queue bursts for the data channel in address order
  fxn_lib_fifo #(
      .T(order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_in_valid),
      .in_ready(order_in_ready),
      .in_data(order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(order_count)
  );

  // Send data only for bursts whose address has been accepted
  assign w_allowed = order_valid && aw_ahead != '0;

  always_comb begin
    w_in = '0;
    w_in_valid = 1'b0;
    hwr_beat_ready = 1'b0;
    mbx_wr_beat_ready = 1'b0;
    if (w_allowed && order_head.is_cqe) begin
      w_in_valid = 1'b1;
      w_in.data  = HDATA_W'(order_head.cqe) << (CQE_W * 32'(order_head.lane));
      w_in.strb  = HSTRB_W'({(CQE_W / 8) {1'b1}}) << ((CQE_W / 8) * 32'(order_head.lane));
      w_in.last  = 1'b1;
    end else if (w_allowed && order_head.is_mbx) begin
      w_in_valid = mbx_wr_beat_valid;
      mbx_wr_beat_ready = w_in_ready;
      w_in.data = mbx_wr_beat.data;
      w_in.strb = mbx_wr_beat.strb;
      w_in.last = w_beat == order_head.len;
    end else if (w_allowed) begin
      w_in_valid = hwr_beat_valid;
      hwr_beat_ready = w_in_ready;
      w_in.data = hwr_beat.data;
      w_in.strb = hwr_beat.strb;
      w_in.last = w_beat == order_head.len;
    end
    w_fire = w_in_valid && w_in_ready;
    order_pop = w_fire && w_in.last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat   <= '0;
      aw_ahead <= '0;
    end else begin
      if (order_pop) begin
        w_beat <= '0;
      end else if (w_fire) begin
        w_beat <= w_beat + 1'b1;
      end
      aw_ahead <= aw_ahead + 4'(aw_fire) - 4'(order_pop);
    end
  end

  fxn_lib_skid #(
      .T(w_beat_t)
  ) u_w_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_in_valid),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(m_wvalid),
      .out_ready(m_wready),
      .out_data(w_out)
  );

  assign m_wdata = w_out.data;
  assign m_wstrb = w_out.strb;
  assign m_wlast = w_out.last;

  // Queue responses in address order
  assign rsp_in.is_cqe = aw_out.is_cqe;
  assign rsp_in.is_mbx = aw_out.is_mbx;
  assign rsp_in.slot = aw_out.slot;

  fxn_hif_bfifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_data(rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data(rsp_head),
      .count(rsp_count)
  );

  assign b_in.resp = m_bresp;

  fxn_lib_skid #(
      .T(b_beat_t)
  ) u_b_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_bvalid),
      .in_ready(m_bready),
      .in_data(b_in),
      .out_valid(b_out_valid),
      .out_ready(rsp_valid),
      .out_data(b_out)
  );

  assign rsp_pop   = b_out_valid && rsp_valid;
  assign rsp_entry = rsp_entry_t'(rsp_head);

  // Report write responses, mailbox ones apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
      mbx_wr_rsp_valid <= 1'b0;
      mbx_wr_rsp_err <= 1'b0;
    end else begin
      wr_rsp_valid <= rsp_pop && !rsp_entry.is_mbx;
      mbx_wr_rsp_valid <= rsp_pop && rsp_entry.is_mbx;
      if (rsp_pop) begin
        wr_rsp.is_cqe <= rsp_entry.is_cqe;
        wr_rsp.slot <= rsp_entry.slot;
        wr_rsp.err <= b_out.resp != AXI_RESP_OKAY;
        mbx_wr_rsp_err <= b_out.resp != AXI_RESP_OKAY;
      end
    end
  end

`ifndef SYNTHESIS
  // Expected burst lengths, pushed at the address handshake
  logic shadow_ready;
  logic shadow_valid;
  logic [AXI_LEN_W-1:0] shadow_len;
  logic [AXI_LEN_W-1:0] shadow_beat;
  logic [3:0] shadow_count;
  logic [RSP_COUNT_W:0] writes_open;

  fxn_lib_fifo #(
      .T(logic [AXI_LEN_W-1:0]),
      .DEPTH(8)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(shadow_ready),
      .in_data(m_awlen),
      .out_valid(shadow_valid),
      .out_ready(m_wvalid && m_wready && m_wlast),
      .out_data(shadow_len),
      .count(shadow_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_beat <= '0;
      writes_open <= '0;
    end else begin
      if (m_wvalid && m_wready) begin
        shadow_beat <= m_wlast ? '0 : shadow_beat + 1'b1;
      end
      writes_open <= writes_open + (RSP_COUNT_W + 1)'(aw_fire) - (RSP_COUNT_W + 1)'(m_bvalid && m_bready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> shadow_ready &&
                   shadow_count < 4'd8 && order_count <= 3'(ORDER_DEPTH))
  else $error("fxn_hif_wr: shadow queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |-> shadow_valid)
  else $error("fxn_hif_wr: write data ahead of its address");
  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |->
                   m_wlast == (shadow_beat == shadow_len))
  else $error("fxn_hif_wr: wlast does not match the burst length");
  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |-> m_wstrb != '0)
  else $error("fxn_hif_wr: write beat without strobes");
  assert property (@(posedge clk) disable iff (!rst_n) m_awvalid |-> m_awlen <= AXI_LEN_W'(63))
  else $error("fxn_hif_wr: write burst longer than 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) m_awvalid |->
                   7'(m_awaddr[11:6]) + 7'(m_awlen) < 7'd64)
  else $error("fxn_hif_wr: write burst crosses 4 KiB");
  assert property (@(posedge clk) disable iff (!rst_n) m_awvalid && !m_awready |=>
                   m_awvalid && $stable(
      m_awaddr
  ) && $stable(
      m_awlen
  ))
  else $error("fxn_hif_wr: write address changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |->
                   m_bid == AXI_ID_WRITE && writes_open != '0)
  else $error("fxn_hif_wr: write response with no outstanding write");
  assert property (@(posedge clk) disable iff (!rst_n) hwr_beat_valid && hwr_beat_ready |->
                   hwr_beat.last == w_in.last)
  else $error("fxn_hif_wr: data beats do not match the burst length");
  assert property (@(posedge clk) disable iff (!rst_n) mbx_wr_beat_valid && mbx_wr_beat_ready |->
                   mbx_wr_beat.last == w_in.last)
  else $error("fxn_hif_wr: mailbox beats do not match the burst length");
  assert property (@(posedge clk) disable iff (!rst_n) mbx_wr_valid && !mbx_wr_ready |=>
                   mbx_wr_valid && $stable(
      mbx_wr
  ))
  else $error("fxn_hif_wr: mailbox write request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) cqe_wr_valid |-> cqe_wr.addr[3:0] == 4'h0)
  else $error("fxn_hif_wr: CQE address not 16-byte aligned");
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> rsp_count < RSP_COUNT_W'(RSP_DEPTH))
  else $error("fxn_hif_wr: response queue overflow");
`endif

endmodule
