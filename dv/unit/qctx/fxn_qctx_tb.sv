// Queue context unit test

`timescale 1ns / 1ps

module fxn_qctx_tb;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_QP = CFG.num_qp;
  localparam int RANDOM_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic db_valid = 1'b0;
  logic db_ready;
  doorbell_t db = '0;
  logic qcmd_valid = 1'b0;
  logic qcmd_ready;
  qcmd_t qcmd = '0;
  logic qcmd_rsp_valid;
  qcmd_rsp_t qcmd_rsp;
  logic ctrl_en = 1'b0;
  logic ctrl_clear = 1'b0;
  logic ctrl_clear_done;
  logic [NUM_QP-1:0] sq_ready;
  tenant_t sq_tenant[NUM_QP];
  prio_e sq_prio[NUM_QP];
  logic [NUM_QP-1:0] sq_deleting;
  logic fetch_req_valid = 1'b0;
  logic fetch_req_ready;
  fetch_req_t fetch_req = '0;
  logic fetch_gnt_valid;
  fetch_gnt_t fetch_gnt;
  logic sq_stop_valid = 1'b0;
  qid_t sq_stop_qid = '0;
  logic [BURST_W-1:0] sq_stop_count = '0;
  logic cq_req_valid = 1'b0;
  logic cq_req_ready;
  cq_req_t cq_req = '0;
  logic cq_gnt_valid;
  cq_gnt_t cq_gnt;
  logic [NUM_QP-1:0] cq_full;
  logic sq_done_valid = 1'b0;
  qid_t sq_done_qid = '0;
  logic evt_valid;
  logic evt_ready = 1'b0;
  event_t evt;

  fxn_qctx #(
      .CFG(CFG)
  ) dut (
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
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req(fetch_req),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .sq_stop_valid(sq_stop_valid),
      .sq_stop_qid(sq_stop_qid),
      .sq_stop_count(sq_stop_count),
      .sq_head_valid(sq_head_valid),
      .sq_head_qid(sq_head_qid),
      .sq_head_index(sq_head_index),
      .cq_req_valid(cq_req_valid),
      .cq_req_ready(cq_req_ready),
      .cq_req(cq_req),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .cq_full(cq_full),
      .sq_done_valid(sq_done_valid),
      .sq_done_qid(sq_done_qid),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  always #1 clk = !clk;

  // Stand in for the fetch unit, whose bursts land at once
  logic sq_head_valid = 1'b0;
  qid_t sq_head_qid;
  qidx_t sq_head_index;

  always @(posedge clk) begin
    sq_head_valid <= rst_n && fetch_gnt_valid && (fetch_gnt.count != '0);
    sq_head_qid <= fetch_gnt.qid;
    sq_head_index <= fetch_gnt.next_index;
  end

  // Reference model of the queue contexts
  bit m_sq_exists[NUM_QP];
  bit m_sq_deleting[NUM_QP];
  // The CQE head of an SQ is known once a burst of it has been fetched
  bit m_sq_head_known[NUM_QP];
  bit m_sq_stopped[NUM_QP];
  int m_sq_size[NUM_QP];
  longint unsigned m_sq_base[NUM_QP];
  int m_sq_head[NUM_QP];
  int m_sq_tail[NUM_QP];
  int m_sq_cqid[NUM_QP];
  int m_sq_tenant[NUM_QP];
  int m_sq_prio[NUM_QP];
  int m_outstanding[NUM_QP];
  int m_done_budget[NUM_QP];
  bit m_deleted_event_due[NUM_QP];
  bit m_cq_exists[NUM_QP];
  int m_cq_size[NUM_QP];
  longint unsigned m_cq_base[NUM_QP];
  int m_cq_head[NUM_QP];
  int m_cq_tail[NUM_QP];
  bit m_cq_phase[NUM_QP];
  int m_cq_vector[NUM_QP];
  bit m_cq_irq_en[NUM_QP];

  fetch_gnt_t expected_fetch[$];
  bit expected_fetch_open[$];
  cq_gnt_t expected_cq[$];
  bit expected_cq_head_exact[$];
  event_t expected_events[$];
  int errors = 0;
  int fetch_grants_checked = 0;
  int cq_grants_checked = 0;
  int events_checked = 0;
  int fetch_quiet = 0;

  function automatic int min3(input int a, input int b, input int c);
    int m = a;
    if (b < m) m = b;
    if (c < m) m = c;
    return m;
  endfunction

  function automatic void expect_event(input event_code_e code, input int arg);
    event_t e;
    e.code = code;
    e.arg  = 16'(arg);
    expected_events.push_back(e);
  endfunction

  function automatic bit sq_open(input int q);
    return q < NUM_QP && m_sq_exists[q] && !m_sq_deleting[q];
  endfunction

  function automatic bit cq_head_in_range(input int q, input int value);
    int head = m_cq_head[q];
    int tail = m_cq_tail[q];
    if (head <= tail) return value >= head && value <= tail;
    return value >= head || value <= tail;
  endfunction

  function automatic void model_doorbell(input doorbell_t d);
    int q = int'(d.qid);
    int v = int'(d.value);
    int index = 2 * q + int'(d.is_cq);
    if (!d.is_cq) begin
      if (!sq_open(q)) expect_event(EVT_DB_INVALID_REG, index);
      else if (v > m_sq_size[q]) expect_event(EVT_DB_INVALID_VALUE, index);
      else m_sq_tail[q] = v;
    end else begin
      if (q >= NUM_QP || !m_cq_exists[q]) expect_event(EVT_DB_INVALID_REG, index);
      else if (v > m_cq_size[q] || !cq_head_in_range(q, v))
        expect_event(EVT_DB_INVALID_VALUE, index);
      else m_cq_head[q] = v;
    end
  endfunction

  function automatic void model_fetch(input fetch_req_t r);
    fetch_gnt_t g = '0;
    int q = int'(r.qid);
    int entries, avail, count;
    bit open = q < NUM_QP && sq_open(q) && !m_sq_stopped[q] && ctrl_en;
    g.qid = r.qid;
    if (open) begin
      entries = m_sq_size[q] + 1;
      avail = (m_sq_tail[q] >= m_sq_head[q]) ? m_sq_tail[q] - m_sq_head[q] : entries - m_sq_head[q];
      count = min3(int'(r.max_count), avail, 64 - (m_sq_head[q] % 64));
      g.addr = m_sq_base[q] + 64 * m_sq_head[q];
      g.count = BURST_W'(count);
      g.first_index = 16'(m_sq_head[q]);
      m_sq_head[q] = (m_sq_head[q] + count) % entries;
      g.next_index = 16'(m_sq_head[q]);
      if (count > 0) m_sq_head_known[q] = 1;
      g.to_tail = (m_sq_head[q] == m_sq_tail[q]);
      g.tenant = tenant_t'(m_sq_tenant[q]);
      g.cqid = qid_t'(m_sq_cqid[q]);
      m_outstanding[q] += count;
    end
    expected_fetch.push_back(g);
    expected_fetch_open.push_back(open);
  endfunction

  function automatic void model_cq_reserve(input cq_req_t r);
    cq_gnt_t g = '0;
    int q = int'(r.cqid);
    int entries;
    g.cqid = r.cqid;
    g.sqid = r.sqid;
    if (q < NUM_QP && m_cq_exists[q]) begin
      entries = m_cq_size[q] + 1;
      g.ok = ((m_cq_tail[q] + 1) % entries) != m_cq_head[q];
      g.addr = m_cq_base[q] + 16 * m_cq_tail[q];
      g.phase = m_cq_phase[q];
      g.sq_head = 16'(m_sq_head[r.sqid]);
      g.vector = vec_t'(m_cq_vector[q]);
      g.irq_en = m_cq_irq_en[q];
      if (g.ok) begin
        m_cq_tail[q] = (m_cq_tail[q] + 1) % entries;
        if (m_cq_tail[q] == 0) m_cq_phase[q] = !m_cq_phase[q];
      end
    end
    expected_cq.push_back(g);
    expected_cq_head_exact.push_back(!(fetch_req_valid && fetch_req_ready) && fetch_quiet > 8 &&
                                     r.sqid < NUM_QP && m_sq_head_known[r.sqid]);
  endfunction

  function automatic qcmd_status_e model_qcmd(input qcmd_t c);
    int q = int'(c.qid);
    if (q >= NUM_QP) return QST_INVALID_QID;
    if (!ctrl_en && q != 0) return QST_NOT_READY;
    case (c.op)
      QCMD_CREATE_SQ: begin
        if (m_sq_exists[q]) return QST_QUEUE_EXISTS;
        if (c.cqid >= NUM_QP || !m_cq_exists[c.cqid]) return QST_INVALID_CQ;
        if (c.size == 0) return QST_INVALID_SIZE;
        if (c.base[11:0] != 0) return QST_INVALID_BASE;
        m_sq_exists[q] = 1;
        m_sq_deleting[q] = 0;
        m_sq_stopped[q] = 0;
        m_sq_size[q] = c.size;
        m_sq_base[q] = c.base;
        m_sq_head[q] = 0;
        m_sq_head_known[q] = 0;
        m_sq_tail[q] = 0;
        m_sq_cqid[q] = c.cqid;
        m_sq_tenant[q] = c.tenant;
        m_sq_prio[q] = c.prio;
      end
      QCMD_CREATE_CQ: begin
        if (m_cq_exists[q]) return QST_QUEUE_EXISTS;
        if (c.size == 0) return QST_INVALID_SIZE;
        if (c.base[11:0] != 0) return QST_INVALID_BASE;
        m_cq_exists[q] = 1;
        m_cq_size[q]   = c.size;
        m_cq_base[q]   = c.base;
        m_cq_head[q]   = 0;
        m_cq_tail[q]   = 0;
        m_cq_phase[q]  = 1;
        m_cq_vector[q] = c.vector;
        m_cq_irq_en[q] = c.irq_en;
      end
      QCMD_DELETE_SQ: begin
        if (!m_sq_exists[q]) return QST_QUEUE_ABSENT;
        m_sq_deleting[q] = 1;
        if (m_outstanding[q] == 0) begin
          expect_event(EVT_SQ_DELETED, q);
        end else begin
          m_deleted_event_due[q] = 1;
        end
      end
      QCMD_DELETE_CQ: begin
        if (!m_cq_exists[q]) return QST_QUEUE_ABSENT;
        for (int s = 0; s < NUM_QP; s++) begin
          if (m_sq_exists[s] && m_sq_cqid[s] == q) return QST_CQ_IN_USE;
        end
        m_cq_exists[q] = 0;
      end
      default: ;
    endcase
    return QST_OK;
  endfunction

  function automatic void model_remove(input int q, input int count);
    m_outstanding[q] -= count;
    if (m_outstanding[q] < 0) begin
      $error("testbench: more commands finished than fetched on SQ %0d", q);
      errors++;
    end
    if (m_deleted_event_due[q] && m_outstanding[q] == 0) begin
      m_deleted_event_due[q] = 0;
      expect_event(EVT_SQ_DELETED, q);
    end
  endfunction

  function automatic void model_clear();
    for (int q = 0; q < NUM_QP; q++) begin
      m_sq_exists[q]   = 0;
      m_sq_deleting[q] = 0;
      m_sq_stopped[q]  = 0;
      m_cq_exists[q]   = 0;
      m_outstanding[q] = 0;
      m_done_budget[q] = 0;
    end
  endfunction

  // Apply every handshake to the model in acceptance order
  qcmd_status_e pending_status;
  qcmd_t pending_command;
  bit command_open = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      fetch_quiet <= (fetch_req_valid && fetch_req_ready) ? 0 : fetch_quiet + 1;
      if (db_valid && db_ready) model_doorbell(db);
      if (fetch_req_valid && fetch_req_ready) model_fetch(fetch_req);
      if (cq_req_valid && cq_req_ready) model_cq_reserve(cq_req);
      if (sq_stop_valid && sq_stop_qid < NUM_QP) begin
        m_sq_stopped[sq_stop_qid] = 1;
        model_remove(int'(sq_stop_qid), int'(sq_stop_count));
      end
      if (sq_done_valid) begin
        model_remove(int'(sq_done_qid), 1);
      end
      if (qcmd_valid && qcmd_ready) begin
        pending_command = qcmd;
        pending_status = model_qcmd(qcmd);
        command_open = 1;
      end
    end
  end

  // Check grants and events against the model
  always @(posedge clk) begin
    if (rst_n && fetch_gnt_valid) begin
      fetch_gnt_t g;
      bit open;
      if (expected_fetch.size() == 0) begin
        $error("fetch grant without a request: qid %0d", fetch_gnt.qid);
        errors++;
      end else begin
        g = expected_fetch.pop_front();
        open = expected_fetch_open.pop_front();
        fetch_grants_checked++;
        if (fetch_gnt.qid != g.qid || fetch_gnt.count != g.count ||
            (open && (fetch_gnt.addr != g.addr || fetch_gnt.first_index != g.first_index ||
                      fetch_gnt.to_tail != g.to_tail || fetch_gnt.tenant != g.tenant ||
                      fetch_gnt.cqid != g.cqid || fetch_gnt.next_index != g.next_index))) begin
          $error(
              "fetch grant mismatch: got qid %0d count %0d addr %h first %0d to_tail %0d tenant %0d cqid %0d, expected qid %0d count %0d addr %h first %0d to_tail %0d tenant %0d cqid %0d",
              fetch_gnt.qid, fetch_gnt.count, fetch_gnt.addr, fetch_gnt.first_index,
              fetch_gnt.to_tail, fetch_gnt.tenant, fetch_gnt.cqid, g.qid, g.count, g.addr,
              g.first_index, g.to_tail, g.tenant, g.cqid);
          errors++;
        end
        if (g.qid < NUM_QP) m_done_budget[g.qid] += int'(fetch_gnt.count);
      end
    end
    if (rst_n && cq_gnt_valid) begin
      cq_gnt_t g;
      bit exact;
      if (expected_cq.size() == 0) begin
        $error("CQ grant without a request: cqid %0d", cq_gnt.cqid);
        errors++;
      end else begin
        g = expected_cq.pop_front();
        exact = expected_cq_head_exact.pop_front();
        cq_grants_checked++;
        if (cq_gnt.cqid != g.cqid || cq_gnt.sqid != g.sqid || cq_gnt.ok != g.ok ||
            (g.ok && (cq_gnt.addr != g.addr || cq_gnt.phase != g.phase ||
                      cq_gnt.vector != g.vector || cq_gnt.irq_en != g.irq_en ||
                      (exact && cq_gnt.sq_head != g.sq_head)))) begin
          $error(
              "CQ grant mismatch: got cqid %0d ok %0d addr %h phase %0d sq_head %0d vector %0d, expected cqid %0d ok %0d addr %h phase %0d sq_head %0d vector %0d",
              cq_gnt.cqid, cq_gnt.ok, cq_gnt.addr, cq_gnt.phase, cq_gnt.sq_head, cq_gnt.vector,
              g.cqid, g.ok, g.addr, g.phase, g.sq_head, g.vector);
          errors++;
        end
      end
    end
    if (rst_n && evt_valid && evt_ready) begin
      event_t e;
      if (expected_events.size() == 0) begin
        $error("unexpected event code %0h arg %0d", evt.code, evt.arg);
        errors++;
      end else begin
        e = expected_events.pop_front();
        events_checked++;
        if (e != evt) begin
          $error("event mismatch: got code %0h arg %0d, expected code %0h arg %0d", evt.code,
                 evt.arg, e.code, e.arg);
          errors++;
        end
      end
    end
    if (rst_n && qcmd_rsp_valid) begin
      if (!command_open) begin
        $error("queue command answer without a command");
        errors++;
      end else begin
        command_open = 0;
        if (qcmd_rsp.status != pending_status || qcmd_rsp.qid != pending_command.qid ||
            qcmd_rsp.op != pending_command.op) begin
          $error("queue command %0d on qid %0d: status %0d, expected %0d", pending_command.op,
                 pending_command.qid, qcmd_rsp.status, pending_status);
          errors++;
        end
        if (pending_command.op == QCMD_DELETE_SQ && pending_status == QST_OK) begin
          if (m_outstanding[pending_command.qid] != 0) begin
            $error("SQ %0d deleted with %0d commands outstanding", pending_command.qid,
                   m_outstanding[pending_command.qid]);
            errors++;
          end
          foreach (expected_events[i]) begin
            if (expected_events[i].code == EVT_SQ_DELETED) begin
              $error("SQ %0d answered before its SQ_DELETED event", pending_command.qid);
              errors++;
            end
          end
          m_sq_exists[pending_command.qid]   = 0;
          m_sq_deleting[pending_command.qid] = 0;
          m_sq_stopped[pending_command.qid]  = 0;
        end
      end
    end
  end

  // Drive the ports at the falling edge, so every handshake is settled before the rising edge
  task automatic wait_accept(ref logic ready);
    bit accepted;
    do begin
      #0.5;
      accepted = ready;
      @(negedge clk);
    end while (!accepted);
  endtask

  task automatic idle(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send_qcmd(input qcmd_op_e op, input int qid, input int size, input longint base,
                           input int cqid = 0, input int tenant = 0, input int prio = 0,
                           input int vector = 0, input bit irq_en = 1);
    qcmd_t c = '0;
    c.op = op;
    c.qid = qid_t'(qid);
    c.size = qidx_t'(size);
    c.base = base;
    c.cqid = qid_t'(cqid);
    c.tenant = tenant_t'(tenant);
    c.prio = prio_e'(prio);
    c.vector = vec_t'(vector);
    c.irq_en = irq_en;
    qcmd = c;
    qcmd_valid = 1'b1;
    wait_accept(qcmd_ready);
    qcmd_valid = 1'b0;
    wait_accept(qcmd_rsp_valid);
  endtask

  task automatic ring(input bit is_cq, input int qid, input int value);
    db.is_cq = is_cq;
    db.qid   = qid_t'(qid);
    db.value = qidx_t'(value);
    db_valid = 1'b1;
    wait_accept(db_ready);
    db_valid = 1'b0;
  endtask

  task automatic fetch(input int qid, input int max_count);
    fetch_req.qid = qid_t'(qid);
    fetch_req.max_count = BURST_W'(max_count);
    fetch_req_valid = 1'b1;
    wait_accept(fetch_req_ready);
    fetch_req_valid = 1'b0;
  endtask

  task automatic reserve(input int cqid, input int sqid);
    cq_req.cqid  = qid_t'(cqid);
    cq_req.sqid  = qid_t'(sqid);
    cq_req_valid = 1'b1;
    wait_accept(cq_req_ready);
    cq_req_valid = 1'b0;
  endtask

  task automatic finish_one(input int qid);
    m_done_budget[qid] -= 1;
    sq_done_qid   = qid_t'(qid);
    sq_done_valid = 1'b1;
    idle();
    sq_done_valid = 1'b0;
  endtask

  task automatic finish_commands(input int qid);
    idle(8);
    while (m_done_budget[qid] > 0) begin
      finish_one(qid);
      idle($urandom_range(2));
    end
  endtask

  task automatic stop_queue(input int qid, input int count);
    m_done_budget[qid] -= count;
    sq_stop_qid   = qid_t'(qid);
    sq_stop_count = BURST_W'(count);
    sq_stop_valid = 1'b1;
    idle();
    sq_stop_valid = 1'b0;
  endtask

  task automatic settle();
    idle(12);
    while (expected_fetch.size() != 0 || expected_cq.size() != 0 || expected_events.size() != 0)
      idle();
    idle(2);
  endtask

  task automatic check_flags(input string where);
    for (int q = 0; q < NUM_QP; q++) begin
      bit ready_expected = m_sq_exists[q] && !m_sq_deleting[q] && !m_sq_stopped[q] && ctrl_en &&
          (m_sq_head[q] != m_sq_tail[q]);
      bit full_expected = m_cq_exists[q] && ((m_cq_tail[q] + 1) % (m_cq_size[q] + 1)) == m_cq_head[q];
      if (sq_ready[q] != ready_expected) begin
        $error("%s: sq_ready[%0d] is %0d, expected %0d", where, q, sq_ready[q], ready_expected);
        errors++;
      end
      if (sq_deleting[q] != (m_sq_exists[q] && m_sq_deleting[q])) begin
        $error("%s: sq_deleting[%0d] is %0d", where, q, sq_deleting[q]);
        errors++;
      end
      if (cq_full[q] != full_expected) begin
        $error("%s: cq_full[%0d] is %0d, expected %0d", where, q, cq_full[q], full_expected);
        errors++;
      end
      if (m_sq_exists[q] && (sq_tenant[q] != m_sq_tenant[q] || sq_prio[q] != m_sq_prio[q])) begin
        $error("%s: SQ %0d attributes tenant %0d prio %0d", where, q, sq_tenant[q], sq_prio[q]);
        errors++;
      end
    end
  endtask

  // Accept events with random back-pressure
  always @(negedge clk) evt_ready = ($urandom_range(9) < 7);

  // Random traffic over a set of queues
  localparam int RANDOM_QUEUES = 6;
  int random_sq[RANDOM_QUEUES] = '{0, 4, 9, 63, 100, 128};

  task automatic random_doorbells(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      int pick = $urandom_range(99);
      int q = random_sq[$urandom_range(RANDOM_QUEUES-1)];
      if (pick < 25) begin
        int entries = m_sq_size[q] + 1;
        int used = (m_sq_tail[q] - m_sq_head[q] + entries) % entries;
        int room = entries - 1 - used;
        int step = (room > 0) ? $urandom_range(room) : 0;
        ring(1'b0, q, (m_sq_tail[q] + step) % entries);
      end else if (pick < 35) begin
        int entries = m_cq_size[q] + 1;
        int used = (m_cq_tail[q] - m_cq_head[q] + entries) % entries;
        int step = (used > 0) ? $urandom_range(used) : 0;
        ring(1'b1, q, (m_cq_head[q] + step) % entries);
      end else if (pick < 37) begin
        ring($urandom_range(1), $urandom_range(NUM_QP - 1), $urandom_range(300));
      end else begin
        idle();
      end
    end
  endtask

  task automatic random_fetches(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      int q = random_sq[$urandom_range(RANDOM_QUEUES-1)];
      // Stay within the slots a real fetch unit could hold
      if ($urandom_range(9) < 7 && m_outstanding[q] < CFG.num_slot / RANDOM_QUEUES) begin
        fetch(q, $urandom_range(8));
      end else begin
        idle();
      end
    end
  endtask

  task automatic random_reserves(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(9) < 5) begin
        reserve(random_sq[$urandom_range(RANDOM_QUEUES-1)], random_sq[$urandom_range(RANDOM_QUEUES-1
                )]);
      end else begin
        idle();
      end
    end
  endtask

  task automatic random_completions(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      int q = random_sq[$urandom_range(RANDOM_QUEUES-1)];
      if (m_done_budget[q] > 0 && $urandom_range(9) < 3) begin
        finish_one(q);
      end else begin
        idle();
      end
    end
  endtask

  initial begin
    int seed;
    int sent;
    $display("qctx test: reset");
    idle(4);
    rst_n = 1'b1;
    idle();

    $display("qctx test: admin queue pair and queue command checks");
    send_qcmd(QCMD_CREATE_SQ, 1, 15, 64'h1000, 0);
    send_qcmd(QCMD_CREATE_CQ, 0, 15, 64'h0000_0001_0000_0000, 0, 0, 0, 0, 1);
    send_qcmd(QCMD_CREATE_SQ, 0, 31, 64'h0000_0002_0000_0000, 0, 0, 0);
    ctrl_en = 1'b1;
    idle();
    send_qcmd(QCMD_CREATE_SQ, 200, 15, 64'h1000, 0);
    send_qcmd(QCMD_CREATE_SQ, 0, 15, 64'h1000, 0);
    send_qcmd(QCMD_CREATE_SQ, 1, 15, 64'h1000, 5);
    send_qcmd(QCMD_CREATE_CQ, 1, 0, 64'h1000);
    send_qcmd(QCMD_CREATE_CQ, 1, 7, 64'h1100);
    send_qcmd(QCMD_DELETE_SQ, 3, 0, 0);
    send_qcmd(QCMD_DELETE_CQ, 3, 0, 0);

    $display("qctx test: I/O queues");
    send_qcmd(QCMD_CREATE_CQ, 1, 7, 64'h0000_0003_0000_0000, 0, 0, 0, 5, 1);
    send_qcmd(QCMD_CREATE_CQ, 2, 99, 64'h0000_0004_0000_1000, 0, 0, 0, 2, 0);
    send_qcmd(QCMD_CREATE_SQ, 1, 99, 64'h0000_0005_0000_0000, 1, 3, 2);
    send_qcmd(QCMD_CREATE_SQ, 2, 199, 64'hFFFF_FFFF_FFFF_0000, 2, 7, 1);
    send_qcmd(QCMD_CREATE_SQ, 3, 1, 64'h0000_0006_0000_0000, 1, 31, 3);
    send_qcmd(QCMD_DELETE_CQ, 1, 0, 0);
    settle();
    check_flags("after create");

    $display("qctx test: doorbell validation");
    ring(1'b0, 5, 1);
    ring(1'b1, 5, 1);
    ring(1'b0, 1, 100);
    ring(1'b1, 1, 3);
    ring(1'b1, 1, 8);
    ring(1'b0, 200, 0);
    ring(1'b0, 1, 5);
    settle();
    check_flags("after doorbells");

    $display("qctx test: fetch grants at the tail, the 64-entry boundary and the queue end");
    fetch(1, 8);
    ring(1'b0, 1, 70);
    repeat (9) fetch(1, 8);
    ring(1'b0, 1, 3);
    repeat (6) fetch(1, 8);
    fetch(2, 8);
    ring(1'b0, 2, 199);
    for (int i = 0; i < 40; i++) fetch(2, 1 + (i % 8));
    fetch(3, 4);
    ring(1'b0, 3, 1);
    fetch(3, 4);
    ring(1'b0, 3, 0);
    fetch(3, 4);
    settle();
    check_flags("after fetches");

    $display("qctx test: CQ full and wrap with phase flip");
    for (int i = 0; i < 8; i++) reserve(1, 1);
    settle();
    check_flags("CQ full");
    ring(1'b1, 1, 3);
    settle();
    check_flags("CQ head moved");
    for (int i = 0; i < 4; i++) reserve(1, 2);
    ring(1'b1, 1, 7);
    ring(1'b1, 1, 2);
    ring(1'b1, 1, 7);
    for (int i = 0; i < 8; i++) reserve(1, 3);
    ring(1'b1, 1, 2);
    for (int i = 0; i < 3; i++) reserve(1, 1);
    settle();
    check_flags("CQ wrap");

    $display("qctx test: SQ delete waits for outstanding commands");
    fork
      send_qcmd(QCMD_DELETE_SQ, 1, 0, 0);
      begin
        idle(10);
        check_flags("delete pending");
        if (!sq_deleting[1] || sq_ready[1]) begin
          $error("SQ 1 not marked deleting");
          errors++;
        end
        ring(1'b0, 1, 50);
        fetch(1, 8);
        idle(20);
        if (!command_open) begin
          $error("SQ delete answered with %0d commands outstanding", m_outstanding[1]);
          errors++;
        end
        stop_queue(1, 2);
        finish_commands(1);
      end
    join
    send_qcmd(QCMD_DELETE_CQ, 1, 0, 0);
    fork
      send_qcmd(QCMD_DELETE_SQ, 3, 0, 0);
      finish_commands(3);
    join
    settle();
    send_qcmd(QCMD_DELETE_CQ, 1, 0, 0);
    ring(1'b0, 1, 0);
    ring(1'b1, 1, 0);
    fetch(1, 8);
    settle();
    check_flags("after delete");

    $display("qctx test: fetch error stops the SQ");
    ring(1'b0, 2, 20);
    fetch(2, 8);
    settle();
    stop_queue(2, 3);
    fetch(2, 8);
    ring(1'b0, 2, 30);
    settle();
    check_flags("after stop");
    fork
      send_qcmd(QCMD_DELETE_SQ, 2, 0, 0);
      finish_commands(2);
    join
    settle();

    $display("qctx test: random traffic for %0d cycles", RANDOM_CYCLES);
    for (int i = 1; i < RANDOM_QUEUES; i++) begin
      send_qcmd(QCMD_CREATE_CQ, random_sq[i], 3 + $urandom_range(300), 64'h0000_0010_0000_0000 * i,
                0, 0, 0, i, i % 2);
      send_qcmd(QCMD_CREATE_SQ, random_sq[i], 1 + $urandom_range(300), 64'h0000_0020_0000_0000 * i,
                random_sq[RANDOM_QUEUES-i], i, i % 4);
    end
    fork
      random_doorbells(RANDOM_CYCLES);
      random_fetches(RANDOM_CYCLES);
      random_reserves(RANDOM_CYCLES);
      random_completions(RANDOM_CYCLES);
    join
    settle();
    check_flags("after random traffic");

    $display("qctx test: controller clear");
    ctrl_en = 1'b0;
    idle();
    fetch(0, 8);
    foreach (random_sq[i]) begin
      finish_commands(random_sq[i]);
    end
    settle();
    ctrl_clear = 1'b1;
    idle();
    ctrl_clear = 1'b0;
    sent = 0;
    while (!ctrl_clear_done && sent < 1000) begin
      #0.5;
      if (ctrl_clear_done) break;
      idle();
      sent++;
    end
    if (sent >= 1000) begin
      $error("controller clear never finished");
      errors++;
    end
    model_clear();
    ring(1'b0, 0, 1);
    ring(1'b1, 0, 0);
    send_qcmd(QCMD_CREATE_SQ, 4, 15, 64'h1000, 0);
    settle();
    check_flags("after clear");

    $display("qctx test: %0d fetch grants, %0d CQ grants, %0d events checked",
             fetch_grants_checked, cq_grants_checked, events_checked);
    if (errors == 0 && fetch_grants_checked > 1000 && cq_grants_checked > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("qctx test: timeout");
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
