// Fetch and host interface unit testbench

`timescale 1ns / 1ps

module tb_fetch;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NQ = CFG.num_qp;
  localparam int NT = CFG.num_tenant;
  localparam int NS = CFG.num_slot;

  typedef struct {
    int index;
    bit at_tail;
  } expect_t;

  typedef struct {
    int id;
    longint addr;
    int len;
    int beat;
    longint ready_at;
  } host_burst_t;

  typedef struct {
    int slot;
    int tenant;
    int sqid;
    longint due;
  } free_t;

  typedef struct {
    bit is_cqe;
    longint addr;
    int len;
    int slot;
    logic [CQE_W-1:0] cqe;
    int first_beat;
  } write_t;

  typedef struct {
    longint addr;
    int len;
    int tenant;
    int ctag;
  } data_read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  // Configuration
  logic ctrl_en;
  arb_cfg_t arb_cfg;
  io_cfg_t io_cfg;
  tenant_cfg_t tenant_cfg[NT];

  // Queue context side
  logic [NQ-1:0] sq_ready;
  tenant_t sq_tenant[NQ];
  prio_e sq_prio[NQ];
  logic [NQ-1:0] fused_held;
  logic fetch_req_valid;
  logic fetch_req_ready;
  fetch_req_t fetch_req;
  logic fetch_gnt_valid;
  fetch_gnt_t fetch_gnt;
  logic sq_stop_valid;
  qid_t sq_stop_qid;
  logic [BURST_W-1:0] sq_stop_count;

  // Fetch to host interface
  logic fetch_ar_valid;
  logic fetch_ar_ready;
  axi_ar_t fetch_ar;
  logic fetch_r_valid;
  logic fetch_r_ready;
  axi_r_t fetch_r;

  // Decode side
  logic sqe_valid;
  logic sqe_ready;
  sqe_t sqe;
  logic slot_free_valid;
  slot_free_t slot_free;
  logic idle;
  logic evt_valid;
  logic evt_ready;
  event_t evt;

  // Other host interface clients
  logic walk_ar_valid;
  logic walk_ar_ready;
  axi_ar_t walk_ar;
  logic walk_r_valid;
  logic walk_r_ready;
  axi_r_t walk_r;
  logic hrd_valid;
  logic hrd_ready;
  hrd_req_t hrd;
  logic hrd_beat_valid;
  logic hrd_beat_ready;
  hrd_beat_t hrd_beat;
  logic hwr_valid;
  logic hwr_ready;
  hwr_req_t hwr;
  logic hwr_beat_valid;
  logic hwr_beat_ready;
  hwr_beat_t hwr_beat;
  logic cqe_wr_valid;
  logic cqe_wr_ready;
  cqe_wr_t cqe_wr;
  logic wr_issue_valid;
  slot_t wr_issue_slot;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;

  // Host AXI4
  logic [AXI_ID_W-1:0] m_awid;
  addr_t m_awaddr;
  logic [AXI_LEN_W-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  logic m_awready;
  logic [HDATA_W-1:0] m_wdata;
  logic [HSTRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [AXI_ID_W-1:0] m_arid;
  addr_t m_araddr;
  logic [AXI_LEN_W-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic m_arready;
  logic [AXI_ID_W-1:0] m_rid;
  logic [HDATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  fxn_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .arb_cfg(arb_cfg),
      .tenant_cfg(tenant_cfg),
      .sq_ready(sq_ready),
      .sq_tenant(sq_tenant),
      .sq_prio(sq_prio),
      .fused_held(fused_held),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req(fetch_req),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .sq_stop_valid(sq_stop_valid),
      .sq_stop_qid(sq_stop_qid),
      .sq_stop_count(sq_stop_count),
      .ar_valid(fetch_ar_valid),
      .ar_ready(fetch_ar_ready),
      .ar(fetch_ar),
      .r_valid(fetch_r_valid),
      .r_ready(fetch_r_ready),
      .r(fetch_r),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .idle(idle),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  fxn_hif #(
      .CFG(CFG)
  ) u_hif (
      .clk(clk),
      .rst_n(rst_n),
      .io_cfg(io_cfg),
      .tenant_cfg(tenant_cfg),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .fetch_ar_valid(fetch_ar_valid),
      .fetch_ar_ready(fetch_ar_ready),
      .fetch_ar(fetch_ar),
      .fetch_r_valid(fetch_r_valid),
      .fetch_r_ready(fetch_r_ready),
      .fetch_r(fetch_r),
      .walk_ar_valid(walk_ar_valid),
      .walk_ar_ready(walk_ar_ready),
      .walk_ar(walk_ar),
      .walk_r_valid(walk_r_valid),
      .walk_r_ready(walk_r_ready),
      .walk_r(walk_r),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .mbx_rd_valid(1'b0),
      .mbx_rd_ready(),
      .mbx_rd('0),
      .mbx_rd_beat_valid(),
      .mbx_rd_beat_ready(1'b1),
      .mbx_rd_beat(),
      .mbx_wr_valid(1'b0),
      .mbx_wr_ready(),
      .mbx_wr('0),
      .mbx_wr_beat_valid(1'b0),
      .mbx_wr_beat_ready(),
      .mbx_wr_beat('0),
      .mbx_wr_rsp_valid(),
      .mbx_wr_rsp_err(),
      .cqe_wr_valid(cqe_wr_valid),
      .cqe_wr_ready(cqe_wr_ready),
      .cqe_wr(cqe_wr),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot(wr_issue_slot),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp(wr_rsp)
  );

  // Host memory contents
  function automatic logic [HDATA_W-1:0] pattern(input longint addr);
    logic [HDATA_W-1:0] data;
    for (int k = 0; k < HDATA_W / 64; k++) begin
      data[64*k+:64] = (addr * 8 + k) ^ 64'h5a5a_0123_4567_89ab;
    end
    return data;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Queue context model
  bit q_exists[NQ];
  int q_size[NQ];
  int q_head[NQ];
  int q_tail[NQ];
  longint q_base[NQ];
  int q_ten[NQ];
  prio_e q_prio[NQ];
  int q_cq[NQ];
  bit q_stopped[NQ];
  int q_granted[NQ];
  int q_stop_total[NQ];
  int q_drop_open[NQ];
  int q_delivered[NQ];
  int q_requests[NQ];
  expect_t expected[NQ][$];
  fetch_req_t requests[$];
  longint request_due[$];
  int ar_expected[longint];
  int fetch_ready_pct = 90;

  function automatic int entries_waiting(input int q);
    return (q_tail[q] - q_head[q] + q_size[q]) % q_size[q];
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_gnt_valid <= 1'b0;
      fetch_req_ready <= 1'b0;
      sq_ready <= '0;
    end else begin
      if (fetch_req_valid && fetch_req_ready) begin
        requests.push_back(fetch_req);
        request_due.push_back(cycle + 1 + $urandom_range(0, 2));
        q_requests[fetch_req.qid]++;
      end

      if (requests.size() != 0 && request_due[0] <= cycle) begin
        fetch_req_t request;
        fetch_gnt_t grant;
        int q;
        int count;
        request = requests.pop_front();
        void'(request_due.pop_front());
        q = request.qid;
        count = 0;
        if (q_exists[q] && !q_stopped[q] && ctrl_en) begin
          count = min2(int'(request.max_count), entries_waiting(q));
          count = min2(count, q_size[q] - q_head[q]);
          count = min2(count, 64 - q_head[q] % 64);
        end
        grant = '0;
        grant.qid = request.qid;
        grant.addr = q_base[q] + 64 * q_head[q];
        grant.count = BURST_W'(count);
        grant.first_index = qidx_t'(q_head[q]);
        grant.to_tail = ((q_head[q] + count) % q_size[q]) == q_tail[q];
        grant.tenant = tenant_t'(q_ten[q]);
        grant.cqid = qid_t'(q_cq[q]);
        for (int k = 0; k < count; k++) begin
          expect_t item;
          item.index   = q_head[q] + k;
          item.at_tail = grant.to_tail && (k == count - 1);
          expected[q].push_back(item);
        end
        if (count != 0) begin
          ar_expected[grant.addr] = count - 1;
        end
        q_granted[q] += count;
        q_head[q] = (q_head[q] + count) % q_size[q];
        fetch_gnt_valid <= 1'b1;
        fetch_gnt <= grant;
      end else begin
        fetch_gnt_valid <= 1'b0;
      end

      // Dropped entries follow every delivered one of the SQ, so they are left at the end of its
      // expected list and checked when the phase settles
      if (sq_stop_valid) begin
        q_stopped[sq_stop_qid] = 1'b1;
        q_stop_total[sq_stop_qid] += int'(sq_stop_count);
        q_drop_open[sq_stop_qid] += int'(sq_stop_count);
      end

      fetch_req_ready <= ($urandom_range(1, 100) <= fetch_ready_pct);
      for (int q = 0; q < NQ; q++) begin
        sq_ready[q] <= q_exists[q] && !q_stopped[q] && ctrl_en && q_head[q] != q_tail[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      sq_tenant[q] = tenant_t'(q_ten[q]);
      sq_prio[q]   = q_prio[q];
    end
  end

  // Host memory model, reads
  host_burst_t bursts[$];
  bit poison[longint];
  int read_latency_max = 60;
  int r_current;
  int data_flight_global;
  int data_flight_tenant[NT];
  data_read_t data_reads[longint];
  int data_id_tenant[64];
  int data_id_bytes[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 1'b0;
      m_rvalid  <= 1'b0;
      r_current = -1;
    end else begin
      if (m_arvalid && m_arready) begin
        host_burst_t burst;
        if (m_arsize != 3'd6 || m_arburst != 2'b01) begin
          fail("read burst is not INCR of 64-byte beats");
        end
        if (int'(m_araddr[11:6]) + int'(m_arlen) > 63) begin
          fail($sformatf("read at %h len %0d crosses 4 KiB", m_araddr, m_arlen));
        end
        if (m_arid < AXI_ID_W'(AXI_ID_WALK_BASE)) begin
          if (!ar_expected.exists(m_araddr)) begin
            fail($sformatf("fetch read at %h matches no grant", m_araddr));
          end else begin
            if (ar_expected[m_araddr] != int'(m_arlen)) begin
              fail($sformatf(
                   "fetch read at %h has len %0d, grant gave %0d",
                   m_araddr,
                   m_arlen,
                   ar_expected[m_araddr]
                   ));
            end
            ar_expected.delete(m_araddr);
          end
        end else if (m_arid >= AXI_ID_W'(AXI_ID_DATA_BASE)) begin
          if (!data_reads.exists(m_araddr)) begin
            fail($sformatf("data read at %h was never requested", m_araddr));
          end else begin
            data_read_t request;
            int bytes;
            request = data_reads[m_araddr];
            bytes   = (int'(m_arlen) + 1) * 64;
            if (data_flight_global != 0 && data_flight_global + bytes > int'(io_cfg.read_cap)) begin
              fail("global read cap exceeded");
            end
            if (data_flight_tenant[request.tenant] != 0 &&
                data_flight_tenant[request.tenant] + bytes >
                int'(tenant_cfg[request.tenant].read_cap)) begin
              fail($sformatf("read cap of tenant %0d exceeded", request.tenant));
            end
            data_flight_global += bytes;
            data_flight_tenant[request.tenant] += bytes;
            data_id_tenant[m_arid] = request.tenant;
            data_id_bytes[m_arid]  = bytes;
          end
        end
        burst.id = m_arid;
        burst.addr = m_araddr;
        burst.len = m_arlen;
        burst.beat = 0;
        burst.ready_at = cycle + $urandom_range(4, read_latency_max);
        bursts.push_back(burst);
      end
      m_arready <= ($urandom_range(1, 100) <= 85);

      if (m_rvalid && m_rready) begin
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].id == r_current) begin
            bursts[i].beat++;
            if (bursts[i].beat > bursts[i].len) begin
              if (r_current >= AXI_ID_DATA_BASE) begin
                data_flight_global -= data_id_bytes[r_current];
                data_flight_tenant[data_id_tenant[r_current]] -= data_id_bytes[r_current];
              end
              bursts.delete(i);
            end
            break;
          end
        end
      end

      if (!(m_rvalid && !m_rready)) begin
        int choices[$];
        choices.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].ready_at <= cycle) begin
            choices.push_back(i);
          end
        end
        if (choices.size() != 0 && $urandom_range(0, 9) != 0) begin
          int pick;
          longint beat_addr;
          pick = choices[$urandom_range(0, choices.size()-1)];
          beat_addr = {bursts[pick].addr[63:6], 6'b0} + 64 * bursts[pick].beat;
          r_current = bursts[pick].id;
          m_rvalid <= 1'b1;
          m_rid <= AXI_ID_W'(bursts[pick].id);
          m_rdata <= pattern(beat_addr);
          m_rresp <= poison.exists(beat_addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          m_rlast <= bursts[pick].beat == bursts[pick].len;
        end else begin
          m_rvalid <= 1'b0;
          r_current = -1;
        end
      end
    end
  end

  // Decode side: check entries and free their slots later
  bit slot_held[NS];
  int tenant_held[NT];
  int admin_held;
  int tenant_limit[NT];
  free_t frees[$];
  int hold_tenant = -1;
  int free_delay_max = 40;
  int sqe_ready_pct = 75;
  int class_count[4];
  bit count_classes;
  int total_delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      sqe_ready <= 1'b0;
      slot_free_valid <= 1'b0;
    end else begin
      if (sqe_valid && sqe_ready) begin
        int q;
        q = sqe.qid;
        total_delivered++;
        q_delivered[q]++;
        if (expected[q].size() == 0) begin
          fail($sformatf("SQ %0d entry %0d delivered but not expected", q, sqe.index));
        end else begin
          expect_t item;
          item = expected[q].pop_front();
          if (int'(sqe.index) != item.index) begin
            fail($sformatf("SQ %0d delivered entry %0d, expected %0d", q, sqe.index, item.index));
          end
          if (sqe.at_tail != item.at_tail) begin
            fail($sformatf(
                 "SQ %0d entry %0d at_tail %0b, expected %0b",
                 q,
                 sqe.index,
                 sqe.at_tail,
                 item.at_tail
                 ));
          end
        end
        if (sqe.sqe != pattern(q_base[q] + 64 * longint'(sqe.index))) begin
          fail($sformatf("SQ %0d entry %0d data mismatch", q, sqe.index));
        end
        if (int'(sqe.tenant) != q_ten[q] || int'(sqe.cqid) != q_cq[q]) begin
          fail($sformatf("SQ %0d entry %0d tenant or CQ wrong", q, sqe.index));
        end
        if (slot_held[sqe.slot]) begin
          fail($sformatf("slot %0d handed out twice", sqe.slot));
        end
        slot_held[sqe.slot] = 1'b1;
        if (q == 0) begin
          admin_held++;
          if (admin_held > 16) begin
            fail("more than 16 admin commands in flight");
          end
        end else begin
          tenant_held[q_ten[q]]++;
          if (tenant_held[q_ten[q]] > tenant_limit[q_ten[q]]) begin
            fail($sformatf(
                 "tenant %0d holds %0d slots, limit %0d",
                 q_ten[q],
                 tenant_held[q_ten[q]],
                 tenant_limit[q_ten[q]]
                 ));
          end
        end
        if (count_classes && q != 0) begin
          class_count[q_prio[q]]++;
        end
        begin
          free_t item;
          item.slot = sqe.slot;
          item.tenant = sqe.tenant;
          item.sqid = q;
          item.due = cycle + $urandom_range(2, free_delay_max);
          frees.push_back(item);
        end
      end
      sqe_ready <= ($urandom_range(1, 100) <= sqe_ready_pct);

      slot_free_valid <= 1'b0;
      for (int i = 0; i < frees.size(); i++) begin
        if (frees[i].due <= cycle && frees[i].tenant != hold_tenant) begin
          slot_free_valid  <= 1'b1;
          slot_free.slot   <= slot_t'(frees[i].slot);
          slot_free.tenant <= tenant_t'(frees[i].tenant);
          slot_free.sqid   <= qid_t'(frees[i].sqid);
          slot_held[frees[i].slot] = 1'b0;
          if (frees[i].sqid == 0) begin
            admin_held--;
          end else begin
            tenant_held[frees[i].tenant]--;
          end
          frees.delete(i);
          break;
        end
      end
    end
  end

  // Firmware events
  int fetch_error_events[NQ];
  assign evt_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && evt_valid) begin
      if (evt.code != EVT_SQ_FETCH_ERROR) begin
        fail($sformatf("unexpected event code %0h", evt.code));
      end else begin
        fetch_error_events[evt.arg]++;
      end
    end
  end

  // Host memory model, writes
  write_t writes[$];
  write_t aw_seen[$];
  logic [HDATA_W-1:0] beats_sent[$];
  bit beats_last[$];
  int beats_total;
  int w_beat;
  longint b_due[$];
  bit b_err[$];
  bit rsp_expect_cqe[$];
  int rsp_expect_slot[$];
  bit rsp_expect_err[$];
  int write_error_every = 7;
  int writes_done;
  int issues_expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_bvalid  <= 1'b0;
      w_beat = 0;
    end else begin
      if (m_awvalid && m_awready) begin
        write_t item;
        if (writes.size() == 0) begin
          fail("write address with no write request");
        end else begin
          item = writes.pop_front();
          if (m_awaddr != item.addr || int'(m_awlen) != item.len || m_awid != AXI_ID_WRITE) begin
            fail($sformatf(
                 "write address %h len %0d, expected %h len %0d",
                 m_awaddr,
                 m_awlen,
                 item.addr,
                 item.len
                 ));
          end
          if (int'(m_awaddr[11:6]) + int'(m_awlen) > 63) begin
            fail("write burst crosses 4 KiB");
          end
          aw_seen.push_back(item);
          rsp_expect_cqe.push_back(item.is_cqe);
          rsp_expect_slot.push_back(item.slot);
        end
      end
      m_awready <= ($urandom_range(1, 100) <= 80);

      if (m_wvalid && m_wready) begin
        if (aw_seen.size() == 0) begin
          fail("write data ahead of its address");
        end else begin
          write_t item;
          logic [HDATA_W-1:0] data_expected;
          logic [HSTRB_W-1:0] strb_expected;
          item = aw_seen[0];
          if (item.is_cqe) begin
            int lane;
            lane = int'(item.addr[5:4]);
            data_expected = HDATA_W'(item.cqe) << (128 * lane);
            strb_expected = HSTRB_W'(16'hffff) << (16 * lane);
            if ((m_wdata & expand(strb_expected)) != data_expected) begin
              fail("CQE write data in the wrong lane");
            end
          end else begin
            data_expected = beats_sent[item.first_beat+w_beat];
            strb_expected = '1;
            if (m_wdata != data_expected) begin
              fail("write data mismatch");
            end
          end
          if (m_wstrb != strb_expected) begin
            fail("write strobes wrong");
          end
          if (m_wlast != (w_beat == item.len)) begin
            fail("wlast does not match the burst length");
          end
          if (m_wlast) begin
            bit error;
            void'(aw_seen.pop_front());
            w_beat = 0;
            error  = ($urandom_range(1, write_error_every) == 1);
            b_due.push_back(cycle + $urandom_range(3, 30));
            b_err.push_back(error);
            rsp_expect_err.push_back(error);
          end else begin
            w_beat++;
          end
        end
      end
      m_wready <= ($urandom_range(1, 100) <= 80);

      if (m_bvalid && m_bready) begin
        m_bvalid <= 1'b0;
      end else if (!m_bvalid && b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        m_bvalid <= 1'b1;
        m_bid <= AXI_ID_WRITE;
        m_bresp <= b_err.pop_front() ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end

      if (wr_rsp_valid) begin
        if (rsp_expect_cqe.size() == 0) begin
          fail("write response report with no write");
        end else begin
          bit is_cqe;
          int slot;
          bit error;
          is_cqe = rsp_expect_cqe.pop_front();
          slot   = rsp_expect_slot.pop_front();
          error  = rsp_expect_err.pop_front();
          if (wr_rsp.is_cqe != is_cqe || int'(wr_rsp.slot) != slot || wr_rsp.err != error) begin
            fail($sformatf(
                 "wr_rsp {%0b %0d %0b}, expected {%0b %0d %0b}",
                 wr_rsp.is_cqe,
                 wr_rsp.slot,
                 wr_rsp.err,
                 is_cqe,
                 slot,
                 error
                 ));
          end
          writes_done++;
        end
      end

      if (wr_issue_valid) begin
        if (issues_expected.size() == 0 || issues_expected.pop_front() != int'(wr_issue_slot)) begin
          fail("wr_issue slot out of order");
        end
      end
    end
  end

  function automatic logic [HDATA_W-1:0] expand(input logic [HSTRB_W-1:0] strb);
    logic [HDATA_W-1:0] mask;
    for (int i = 0; i < HSTRB_W; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // Data read client
  int hrd_open[int];
  int hrd_beat_next[int];
  data_read_t hrd_by_tag[int];
  int hrd_done;
  assign walk_ar_valid = 1'b0;
  assign walk_ar = '0;
  assign walk_r_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      hrd_beat_ready <= 1'b0;
    end else begin
      if (walk_r_valid) begin
        fail("walker read data with no walker read");
      end
      if (hrd_beat_valid && hrd_beat_ready) begin
        int tag;
        tag = hrd_beat.ctag;
        if (!hrd_by_tag.exists(tag)) begin
          fail($sformatf("data beat with unknown ctag %0d", tag));
        end else begin
          data_read_t request;
          request = hrd_by_tag[tag];
          if (int'(hrd_beat.beat) != hrd_beat_next[tag]) begin
            fail($sformatf("ctag %0d beat %0d, expected %0d", tag, hrd_beat.beat, hrd_beat_next[tag]
                 ));
          end
          if (hrd_beat.data != pattern(request.addr + 64 * longint'(hrd_beat.beat))) begin
            fail($sformatf("ctag %0d beat %0d data mismatch", tag, hrd_beat.beat));
          end
          if (hrd_beat.last != (int'(hrd_beat.beat) == request.len)) begin
            fail($sformatf("ctag %0d last flag wrong", tag));
          end
          hrd_beat_next[tag]++;
          if (hrd_beat.last) begin
            hrd_by_tag.delete(tag);
            hrd_done++;
          end
        end
      end
      hrd_beat_ready <= ($urandom_range(1, 100) <= 85);
    end
  end

  // Stimulus helpers
  task automatic step(input int count);
    repeat (count) @(posedge clk);
    #0.1;
  endtask

  task automatic make_sq(input int q, input int size, input longint base, input int tenant,
                         input prio_e prio);
    q_exists[q] = 1'b1;
    q_size[q] = size;
    q_head[q] = 0;
    q_tail[q] = 0;
    q_base[q] = base;
    q_ten[q] = tenant;
    q_prio[q] = prio;
    q_cq[q] = q;
    q_stopped[q] = 1'b0;
  endtask

  task automatic ring(input int q, input int entries);
    q_tail[q] = (q_tail[q] + entries) % q_size[q];
  endtask

  // Reads still owed by the fetch unit, leaving out bursts of stopped SQs, which may be dropped
  // before their read is issued
  function automatic int reads_open();
    int open;
    open = 0;
    foreach (ar_expected[addr]) begin
      bit stopped_owner;
      stopped_owner = 1'b0;
      for (int q = 0; q < NQ; q++) begin
        if (q_exists[q] && q_stopped[q] && addr >= q_base[q] && addr < q_base[q] + 64 * q_size[q]) begin
          stopped_owner = 1'b1;
        end
      end
      if (!stopped_owner) begin
        open++;
      end
    end
    return open;
  endfunction

  function automatic bit all_settled();
    for (int q = 0; q < NQ; q++) begin
      if (expected[q].size() != q_drop_open[q]) return 1'b0;
      if (q_exists[q] && !q_stopped[q] && q_head[q] != q_tail[q]) return 1'b0;
    end
    return requests.size() == 0 && frees.size() == 0 && reads_open() == 0;
  endfunction

  task automatic wait_settled(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!(all_settled() && idle) && waited < limit) begin
      step(1);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("%s did not settle within %0d cycles", phase, limit));
    end
    step(4);
    if (!idle) begin
      fail($sformatf("%s: fetch not idle after settling", phase));
    end
  endtask

  // Keep the given SQs topped up
  bit keep_full[NQ];

  always @(posedge clk) begin
    #0.2;
    for (int q = 0; q < NQ; q++) begin
      if (keep_full[q] && q_exists[q] && entries_waiting(q) < 40) begin
        ring(q, 16);
      end
    end
  end

  task automatic phase_order();
    $display("[%0d] phase 1: order and burst limits", cycle);
    arb_cfg.wrr_en = 1'b0;
    arb_cfg.burst  = 3'd3;
    make_sq(0, 32, 64'h0001_0000, 0, PRIO_URGENT);
    make_sq(1, 100, 64'h0010_0000, 1, PRIO_HIGH);
    make_sq(2, 192, 64'h0020_0000, 2, PRIO_MEDIUM);
    make_sq(3, 10, 64'h0030_0000, 1, PRIO_LOW);
    make_sq(7, 300, 64'h0040_0000, 3, PRIO_URGENT);
    q_head[2] = 60;
    q_tail[2] = 60;
    q_head[7] = 250;
    q_tail[7] = 250;
    ring(0, 20);
    ring(1, 99);
    ring(2, 150);
    ring(3, 9);
    ring(7, 149);
    step(300);
    ring(1, 60);
    ring(3, 5);
    ring(0, 11);
    step(200);
    ring(1, 30);
    ring(3, 9);
    wait_settled("phase 1", 20000);
    for (int q = 0; q < 8; q++) begin
      if (q_exists[q] && q_head[q] != q_tail[q]) begin
        fail($sformatf("SQ %0d not drained: head %0d tail %0d", q, q_head[q], q_tail[q]));
      end
    end
    $display("[%0d] phase 1 done, %0d entries delivered", cycle, total_delivered);
  endtask

  task automatic phase_wrr();
    int high_count;
    int medium_count;
    int low_count;
    $display("[%0d] phase 2: weighted round robin proportions", cycle);
    arb_cfg.wrr_en = 1'b1;
    arb_cfg.burst = 3'd3;
    arb_cfg.high_weight = 8'd15;
    arb_cfg.medium_weight = 8'd7;
    arb_cfg.low_weight = 8'd3;
    for (int i = 0; i < 3; i++) begin
      make_sq(10 + i, 256, 64'h0100_0000 + 64'h1_0000 * i, 4 + i, PRIO_HIGH);
      make_sq(20 + i, 256, 64'h0200_0000 + 64'h1_0000 * i, 7 + i, PRIO_MEDIUM);
      make_sq(30 + i, 256, 64'h0300_0000 + 64'h1_0000 * i, 10 + i, PRIO_LOW);
      keep_full[10+i] = 1'b1;
      keep_full[20+i] = 1'b1;
      keep_full[30+i] = 1'b1;
    end
    step(600);
    class_count   = '{default: 0};
    count_classes = 1'b1;
    step(8000);
    count_classes = 1'b0;
    high_count = class_count[PRIO_HIGH];
    medium_count = class_count[PRIO_MEDIUM];
    low_count = class_count[PRIO_LOW];
    $display("[%0d] delivered high %0d, medium %0d, low %0d", cycle, high_count, medium_count,
             low_count);
    if (low_count == 0 || high_count * 10 < low_count * 36 || high_count * 10 > low_count * 44 ||
        medium_count * 10 < low_count * 18 || medium_count * 10 > low_count * 22) begin
      fail($sformatf(
           "proportions %0d:%0d:%0d are not 4:2:1 within 10 percent",
           high_count,
           medium_count,
           low_count
           ));
    end
    if (high_count + medium_count + low_count < 4000) begin
      fail($sformatf("only %0d entries in 8000 cycles", high_count + medium_count + low_count));
    end
  endtask

  task automatic phase_urgent();
    int others;
    int urgent_start;
    $display("[%0d] phase 3: urgent and admin strictly first", cycle);
    tenant_cfg[13].slot_quota = 10'd400;
    tenant_limit[13] = 400;
    make_sq(40, 512, 64'h0500_0000, 13, PRIO_URGENT);
    ring(40, 200);
    step(12);
    others = 0;
    urgent_start = q_requests[40];
    while (q_head[40] != q_tail[40]) begin
      if (fetch_req_valid && fetch_req_ready && fetch_req.qid != 8'd40) begin
        others++;
      end
      step(1);
    end
    $display("[%0d] urgent SQ drained with %0d requests, %0d others", cycle,
             q_requests[40] - urgent_start, others);
    if (others > 2) begin
      fail($sformatf("%0d lower-class requests while urgent work waited", others));
    end
    ring(0, 12);
    step(12);
    others = 0;
    while (q_head[0] != q_tail[0]) begin
      if (fetch_req_valid && fetch_req_ready && fetch_req.qid != 8'd0) begin
        others++;
      end
      step(1);
    end
    $display("[%0d] admin SQ drained, %0d others", cycle, others);
    if (others > 2) begin
      fail($sformatf("%0d I/O requests while admin work waited", others));
    end
    for (int q = 0; q < NQ; q++) begin
      keep_full[q] = 1'b0;
    end
    wait_settled("phase 3", 40000);
    $display("[%0d] phase 3 done", cycle);
  endtask

  task automatic phase_quota();
    int delivered_before;
    $display("[%0d] phase 4: quota and fused reserve", cycle);
    arb_cfg.wrr_en = 1'b0;
    tenant_cfg[20].slot_quota = 10'd6;
    tenant_limit[20] = 6;
    make_sq(60, 64, 64'h0600_0000, 20, PRIO_LOW);
    make_sq(61, 64, 64'h0610_0000, 20, PRIO_HIGH);
    hold_tenant = 20;
    ring(60, 30);
    ring(61, 30);
    step(600);
    if (tenant_held[20] != 6) begin
      fail($sformatf("tenant 20 holds %0d slots, quota 6", tenant_held[20]));
    end
    $display("[%0d] tenant 20 at quota with %0d slots", cycle, tenant_held[20]);
    delivered_before = q_delivered[60];
    tenant_limit[20] = 7;
    fused_held[60]   = 1'b1;
    step(400);
    if (tenant_held[20] != 7 || q_delivered[60] != delivered_before + 1) begin
      fail($sformatf(
           "fused reserve gave %0d entries, expected one", q_delivered[60] - delivered_before));
    end
    fused_held[61] = 1'b1;
    step(400);
    if (tenant_held[20] != 7) begin
      fail("second fused SQ took a reserve slot while the first held it");
    end
    fused_held[60] = 1'b0;
    fused_held[61] = 1'b0;
    $display("[%0d] reserve used once, releasing", cycle);
    hold_tenant = -1;
    wait_settled("phase 4", 20000);
    tenant_limit[20] = 6;
    if (q_delivered[60] != 30 || q_delivered[61] != 30) begin
      fail("quota phase lost entries");
    end
    $display("[%0d] phase 4 done", cycle);
  endtask

  // The pool keeps its last NT slots for fused seconds. SQ 91 of tenant 25 comes after tenant 24
  // in round robin, and it must stay out of the pick while the pool is full, or it would shut
  // out the fused SQ.
  task automatic phase_pool_full();
    $display("[%0d] phase 5: full pool and fused reserve", cycle);
    arb_cfg.wrr_en = 1'b0;
    arb_cfg.burst = 3'd3;
    tenant_cfg[24].slot_quota = 10'd600;
    tenant_limit[24] = 600;
    hold_tenant = 24;
    make_sq(90, 512, 64'h0700_0000, 24, PRIO_MEDIUM);
    ring(90, 500);
    step(1500);
    if (tenant_held[24] != NS - NT || admin_held != 0) begin
      fail($sformatf(
           "tenant 24 holds %0d slots with the pool full, expected %0d", tenant_held[24], NS - NT));
    end
    $display("[%0d] pool full with %0d slots", cycle, tenant_held[24]);

    // Ring a plain SQ of tenant 25, then a fused SQ of tenant 24
    make_sq(91, 64, 64'h0710_0000, 25, PRIO_MEDIUM);
    make_sq(92, 64, 64'h0720_0000, 24, PRIO_MEDIUM);
    ring(91, 8);
    step(20);
    ring(92, 8);
    fused_held[92] = 1'b1;
    step(400);
    if (q_delivered[92] != 1 || tenant_held[24] != NS - NT + 1) begin
      fail($sformatf(
           "fused SQ got %0d entries from the reserve with the pool full, expected one",
           q_delivered[92]
           ));
    end
    if (q_delivered[91] != 0) begin
      fail($sformatf("SQ 91 got %0d entries with the pool full", q_delivered[91]));
    end

    // Release the held slots and drain
    fused_held[92] = 1'b0;
    hold_tenant = -1;
    wait_settled("phase 5", 20000);
    if (q_delivered[90] != 500 || q_delivered[91] != 8 || q_delivered[92] != 8) begin
      fail($sformatf(
           "full pool phase delivered %0d, %0d and %0d entries",
           q_delivered[90],
           q_delivered[91],
           q_delivered[92]
           ));
    end
    tenant_cfg[24].slot_quota = 10'd100;
    tenant_limit[24] = 100;
    $display("[%0d] phase 5 done", cycle);
  endtask

  task automatic phase_error();
    $display("[%0d] phase 6: read error isolation", cycle);
    arb_cfg.burst = 3'd1;
    read_latency_max = 120;
    make_sq(80, 128, 64'h0800_0000, 22, PRIO_MEDIUM);
    make_sq(81, 128, 64'h0810_0000, 23, PRIO_MEDIUM);
    poison[64'h0800_0000+64*13] = 1'b1;
    ring(80, 40);
    ring(81, 40);
    wait_settled("phase 6", 20000);
    $display("[%0d] SQ 80 delivered %0d, dropped %0d of %0d granted", cycle, q_delivered[80],
             q_stop_total[80], q_granted[80]);
    if (q_delivered[80] != 12) begin
      fail($sformatf("SQ 80 delivered %0d entries before the error, expected 12", q_delivered[80]));
    end
    if (q_delivered[80] + q_stop_total[80] != q_granted[80]) begin
      fail("SQ 80 stop counts do not cover its grants");
    end
    if (expected[80].size() == 0 || expected[80][0].index != 13 - 1) begin
      fail("the first dropped burst of SQ 80 is not the one with the error");
    end
    expected[80].delete();
    q_drop_open[80] = 0;
    if (fetch_error_events[80] != 1) begin
      fail($sformatf("%0d SQ_FETCH_ERROR events for SQ 80", fetch_error_events[80]));
    end
    if (q_delivered[81] != 40 || q_stop_total[81] != 0 || fetch_error_events[81] != 0) begin
      fail("SQ 81 was disturbed by the error on SQ 80");
    end
    read_latency_max = 60;
    $display("[%0d] phase 6 done", cycle);
  endtask

  task automatic phase_host();
    int reads;
    int tag;
    int beats_queued;
    int waited;
    int last_done;
    longint last_progress;
    $display("[%0d] phase 7: host data reads and writes", cycle);
    io_cfg.read_cap = 20'd4096;
    tenant_cfg[1].read_cap = 20'd1024;
    reads = 0;
    tag = 0;
    beats_queued = 0;
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          data_read_t request;
          request.tenant = $urandom_range(0, 3);
          request.len = $urandom_range(0, 15);
          request.addr = 64'h0900_0000 + 64'h1000 * i + 64 * $urandom_range(0, 48);
          request.ctag = tag++;
          hrd_valid = 1'b1;
          hrd.addr = request.addr;
          hrd.len = AXI_LEN_W'(request.len);
          hrd.tenant = tenant_t'(request.tenant);
          hrd.ctag = CTAG_W'(request.ctag);
          data_reads[request.addr] = request;
          hrd_by_tag[request.ctag] = request;
          hrd_beat_next[request.ctag] = 0;
          waited = 0;
          do begin
            step(1);
            waited++;
          end while (!hrd_ready_seen && waited < 2000);
          hrd_valid = 1'b0;
          if (!hrd_ready_seen) begin
            fail($sformatf("data read %0d not accepted within 2000 cycles", i));
            break;
          end
          step($urandom_range(0, 3));
          reads++;
        end
      end
      begin
        for (int i = 0; i < 300; i++) begin
          write_t item;
          item.is_cqe = $urandom_range(0, 1);
          item.slot   = $urandom_range(0, NS - 1);
          if (item.is_cqe) begin
            item.addr = 64'h0a00_0000 + 16 * $urandom_range(0, 255);
            item.len = 0;
            item.cqe = {$urandom(), $urandom(), $urandom(), $urandom()};
            cqe_wr_valid = 1'b1;
            cqe_wr.addr = item.addr;
            cqe_wr.cqe = item.cqe;
            cqe_wr.slot = slot_t'(item.slot);
            writes.push_back(item);
            do step(1); while (!cqe_ready_seen);
            cqe_wr_valid = 1'b0;
          end else begin
            item.len = $urandom_range(0, 7);
            item.addr = 64'h0b00_0000 + 64'h1000 * i + 64 * $urandom_range(0, 56);
            item.first_beat = beats_queued;
            for (int b = 0; b <= item.len; b++) begin
              beats_last.push_back(b == item.len);
              beats_sent.push_back({
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom(),
                                   $urandom()
                                   });
            end
            beats_queued += item.len + 1;
            hwr_valid = 1'b1;
            hwr.addr  = item.addr;
            hwr.len   = AXI_LEN_W'(item.len);
            hwr.slot  = slot_t'(item.slot);
            writes.push_back(item);
            issues_expected.push_back(item.slot);
            do step(1); while (!hwr_ready_seen);
            hwr_valid = 1'b0;
          end
          step($urandom_range(0, 2));
        end
      end
    join

    // Stop waiting once nothing has finished for 5000 cycles
    last_done = hrd_done + writes_done;
    last_progress = cycle;
    while ((hrd_done < 200 || writes_done < 300) && cycle - last_progress < 5000) begin
      step(1);
      if (hrd_done + writes_done != last_done) begin
        last_done = hrd_done + writes_done;
        last_progress = cycle;
      end
    end
    step(50);
    if (hrd_done != 200 || writes_done != 300) begin
      fail($sformatf("host phase finished %0d reads and %0d writes", hrd_done, writes_done));
    end
    if (data_flight_global != 0) begin
      fail("data read bytes still counted in flight");
    end
    $display("[%0d] phase 7 done, %0d reads and %0d writes", cycle, hrd_done, writes_done);
  endtask

  // Handshake sampling for the procedural drivers
  bit hrd_ready_seen;
  bit cqe_ready_seen;
  bit hwr_ready_seen;
  always @(posedge clk) begin
    hrd_ready_seen <= hrd_valid && hrd_ready;
    cqe_ready_seen <= cqe_wr_valid && cqe_wr_ready;
    hwr_ready_seen <= hwr_valid && hwr_ready;
  end

  // Stream write beats in request order
  int beat_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index = 0;
    end else if (hwr_beat_valid && hwr_beat_ready) begin
      beat_index++;
    end
  end

  always_comb begin
    int total;
    total = beats_sent.size();
    hwr_beat_valid = rst_n && beat_index < total;
    hwr_beat = '0;
    if (beat_index < total) begin
      hwr_beat.data = beats_sent[beat_index];
      hwr_beat.strb = '1;
      hwr_beat.last = beats_last[beat_index];
    end
  end

  // Test sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    ctrl_en = 1'b1;
    arb_cfg = '0;
    arb_cfg.burst = 3'd3;
    io_cfg = '0;
    io_cfg.read_cap = 20'd40960;
    for (int t = 0; t < NT; t++) begin
      tenant_cfg[t].slot_quota = 10'd100;
      tenant_cfg[t].credit_cap = '0;
      tenant_cfg[t].read_cap = 20'd40960;
      tenant_limit[t] = 100;
    end
    for (int q = 0; q < NQ; q++) begin
      q_exists[q] = 1'b0;
      q_size[q] = 2;
      q_prio[q] = PRIO_URGENT;
      q_ten[q] = 0;
      keep_full[q] = 1'b0;
    end
    fused_held = '0;
    hrd_valid = 1'b0;
    hrd = '0;
    hwr_valid = 1'b0;
    hwr = '0;
    cqe_wr_valid = 1'b0;
    cqe_wr = '0;
    $display("tb_fetch: start");
    rst_n = 1'b0;
    step(5);
    rst_n = 1'b1;
    step(5);

    phase_order();
    phase_wrr();
    phase_urgent();
    phase_quota();
    phase_pool_full();
    phase_error();
    phase_host();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #4_000_000;
    $error("timeout");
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
