// Completion unit testbench

module tb_cpl;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int unsigned NUM_CQ_USED = 4;
  localparam int unsigned TIMEOUT_CYCLES = 200_000;

  logic clk;
  logic rst_n;
  logic ctrl_en;
  vec_cfg_t vec_cfg[CFG.num_qp];
  io_cfg_t io_cfg;
  logic ctx_valid;
  cmd_ctx_t ctx;
  logic dec_cpl_valid;
  logic dec_cpl_ready;
  cpl_req_t dec_cpl;
  logic trk_cpl_valid;
  logic trk_cpl_ready;
  cpl_req_t trk_cpl;
  logic adm_cpl_valid;
  logic adm_cpl_ready;
  cpl_req_t adm_cpl;
  logic cq_req_valid;
  logic cq_req_ready;
  cq_req_t cq_req;
  logic cq_gnt_valid;
  cq_gnt_t cq_gnt;
  logic [CFG.num_qp-1:0] cq_full;
  logic cqe_wr_valid;
  logic cqe_wr_ready;
  cqe_wr_t cqe_wr;
  logic wr_issue_valid;
  slot_t wr_issue_slot;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;
  logic slot_free_valid;
  slot_free_t slot_free;
  logic sq_done_valid;
  qid_t sq_done_qid;
  logic msix_enable;
  logic msix_function_mask;
  logic [CFG.num_qp-1:0] msix_mask;
  logic msix_rd_valid;
  vec_t msix_rd_vector;
  msix_entry_t msix_rd_entry;
  logic [CFG.num_qp-1:0] msix_pending;
  logic msix_awvalid;
  logic msix_awready;
  addr_t msix_awaddr;
  logic msix_wvalid;
  logic msix_wready;
  logic [MSIX_DATA_W-1:0] msix_wdata;
  logic [MSIX_DATA_W/8-1:0] msix_wstrb;
  logic msix_bvalid;
  logic msix_bready;
  logic [1:0] msix_bresp;
  logic evt_valid;
  logic evt_ready;
  event_t evt;

  fxn_cpl #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .vec_cfg(vec_cfg),
      .io_cfg(io_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .dec_cpl_valid(dec_cpl_valid),
      .dec_cpl_ready(dec_cpl_ready),
      .dec_cpl(dec_cpl),
      .trk_cpl_valid(trk_cpl_valid),
      .trk_cpl_ready(trk_cpl_ready),
      .trk_cpl(trk_cpl),
      .adm_cpl_valid(adm_cpl_valid),
      .adm_cpl_ready(adm_cpl_ready),
      .adm_cpl(adm_cpl),
      .cq_req_valid(cq_req_valid),
      .cq_req_ready(cq_req_ready),
      .cq_req(cq_req),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .cq_full(cq_full),
      .cqe_wr_valid(cqe_wr_valid),
      .cqe_wr_ready(cqe_wr_ready),
      .cqe_wr(cqe_wr),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot(wr_issue_slot),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp(wr_rsp),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .sq_done_valid(sq_done_valid),
      .sq_done_qid(sq_done_qid),
      .msix_enable(msix_enable),
      .msix_function_mask(msix_function_mask),
      .msix_mask(msix_mask),
      .msix_rd_valid(msix_rd_valid),
      .msix_rd_vector(msix_rd_vector),
      .msix_rd_entry(msix_rd_entry),
      .msix_pending(msix_pending),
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
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycle;
  int unsigned mismatches;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    $error("%s", text);
    mismatches++;
  endtask

  // Queue context model
  typedef struct {
    int unsigned size;
    int unsigned head;
    int unsigned tail;
    bit phase;
    logic [63:0] base;
    vec_t vector;
    bit irq_en;
    int unsigned written;
  } cq_model_t;

  cq_model_t cqs[int];
  cq_gnt_t gnt_queue[$];
  int unsigned refused;
  longint gnt_due[$];
  int unsigned consume_delay;

  function automatic bit model_full(input int cq);
    return ((cqs[cq].tail + 1) % cqs[cq].size) == cqs[cq].head;
  endfunction

  initial begin
    cq_req_ready = 1'b0;
    cq_gnt_valid = 1'b0;
    cq_gnt = '0;
    cq_full = '0;
    forever begin
      @(posedge clk);
      cq_gnt_valid <= 1'b0;
      // Reserve at the handshake, answer a few cycles later in order
      if (cq_req_valid && cq_req_ready) begin
        cq_gnt_t gnt;
        int cq;
        cq = int'(cq_req.cqid);
        gnt = '0;
        gnt.cqid = cq_req.cqid;
        gnt.sqid = cq_req.sqid;
        if (!cqs.exists(cq)) begin
          fail($sformatf("reservation for unknown CQ %0d", cq));
        end else if (model_full(cq)) begin
          gnt.ok = 1'b0;
          refused++;
        end else begin
          gnt.ok = 1'b1;
          gnt.addr = cqs[cq].base + 64'(16 * cqs[cq].tail);
          gnt.phase = cqs[cq].phase;
          gnt.sq_head = qidx_t'(16'h100 + cq_req.sqid);
          gnt.vector = cqs[cq].vector;
          gnt.irq_en = cqs[cq].irq_en;
          cqs[cq].tail = (cqs[cq].tail + 1) % cqs[cq].size;
          if (cqs[cq].tail == 0) cqs[cq].phase = !cqs[cq].phase;
        end
        gnt_queue.push_back(gnt);
        gnt_due.push_back(cycle + longint'($urandom_range(1, 3)));
      end
      if (gnt_queue.size() > 0 && gnt_due[0] <= cycle) begin
        cq_gnt <= gnt_queue.pop_front();
        void'(gnt_due.pop_front());
        cq_gnt_valid <= 1'b1;
      end
      cq_req_ready <= ($urandom_range(0, 99) >= 20);
      foreach (cqs[c]) cq_full[c] <= model_full(c);
    end
  end

  // Host consumes written CQEs and rings the head doorbell
  initial begin
    forever begin
      @(posedge clk);
      foreach (cqs[c]) begin
        if (cqs[c].written > 0 && $urandom_range(0, 99) < 100 / (consume_delay + 1)) begin
          cqs[c].written--;
          cqs[c].head = (cqs[c].head + 1) % cqs[c].size;
        end
      end
    end
  end

  // Commands in flight, by slot
  typedef struct {
    qid_t sqid;
    qid_t cqid;
    logic [15:0] cid;
    tenant_t tenant;
    int unsigned writes_left;
    int unsigned writes_out;
    bit write_error;
    bit requested;
    status_t status;
    logic [31:0] dw0;
    bit cqe_seen;
    bit cqe_answered;
    bit cqe_error;
    bit expect_cqe;
    int unsigned next_cq_index;
  } command_t;

  command_t commands[int];
  int unsigned completed;
  int unsigned cqes_written;
  int unsigned next_cid;

  // Host writes: one in-order response queue for data writes and CQEs
  typedef struct {
    bit is_cqe;
    slot_t slot;
    bit err;
    longint due;
  } host_write_t;

  host_write_t host_writes[$];
  int unsigned cqe_error_percent;
  int unsigned data_error_percent;
  int expected_cq_index[int];

  initial begin
    cqe_wr_ready = 1'b0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    forever begin
      @(posedge clk);
      wr_rsp_valid <= 1'b0;
      if (cqe_wr_valid && cqe_wr_ready) begin
        check_cqe(cqe_wr);
      end
      if (host_writes.size() > 0 && host_writes[0].due <= cycle) begin
        host_write_t item;
        item = host_writes.pop_front();
        wr_rsp.is_cqe <= item.is_cqe;
        wr_rsp.slot <= item.slot;
        wr_rsp.err <= item.err;
        wr_rsp_valid <= 1'b1;
        if (!item.is_cqe) begin
          commands[int'(item.slot)].writes_out--;
          if (item.err) commands[int'(item.slot)].write_error = 1'b1;
        end else begin
          commands[int'(item.slot)].cqe_answered = 1'b1;
          commands[int'(item.slot)].cqe_error = item.err;
        end
      end
      cqe_wr_ready <= ($urandom_range(0, 99) >= 25);
    end
  end

  task automatic check_cqe(input cqe_wr_t wr);
    int slot;
    int cq;
    host_write_t item;
    status_t want_status;
    logic [63:0] want_addr;
    bit want_phase;
    slot = int'(wr.slot);
    if (!commands.exists(slot) || !commands[slot].requested || commands[slot].cqe_seen) begin
      fail($sformatf("CQE for slot %0d that has no completion", slot));
      return;
    end
    cq = int'(commands[slot].cqid);
    if (commands[slot].writes_out != 0 || commands[slot].writes_left != 0) begin
      fail($sformatf("CQE for slot %0d before its data writes were answered", slot));
    end
    if (!commands[slot].expect_cqe) begin
      fail($sformatf("CQE for slot %0d while the controller is disabled", slot));
    end
    want_status = commands[slot].status;
    if (commands[slot].write_error && want_status == STATUS_SUCCESS) begin
      want_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
    end
    want_addr  = cqs[cq].base + 64'(16 * (expected_cq_index[cq] % cqs[cq].size));
    want_phase = ((expected_cq_index[cq] / cqs[cq].size) % 2) == 0;
    if (wr.addr != want_addr) begin
      fail($sformatf("CQ %0d: CQE at %h, expected entry at %h", cq, wr.addr, want_addr));
    end
    if (wr.cqe[31:0] != commands[slot].dw0 || wr.cqe[63:32] != 0 ||
        wr.cqe[79:64] != 16'h100 + 16'(commands[slot].sqid) ||
        wr.cqe[95:80] != 16'(commands[slot].sqid) || wr.cqe[111:96] != commands[slot].cid ||
        wr.cqe[112] != want_phase || wr.cqe[127:113] != want_status) begin
      fail($sformatf(
           "slot %0d: CQE %h, expected dw0 %h sqid %0d cid %h phase %0b status %h",
           slot,
           wr.cqe,
           commands[slot].dw0,
           commands[slot].sqid,
           commands[slot].cid,
           want_phase,
           want_status
           ));
    end
    expected_cq_index[cq]++;
    commands[slot].cqe_seen = 1'b1;
    cqs[cq].written++;
    cqes_written++;
    item.is_cqe = 1'b1;
    item.slot = wr.slot;
    item.err = ($urandom_range(0, 99) < cqe_error_percent);
    item.due = cycle + longint'($urandom_range(5, 40));
    host_writes.push_back(item);
  endtask

  // Slot release checks
  int unsigned sq_done_count[int];
  int unsigned cq_errors_expected;
  int unsigned cq_errors_seen;
  int unsigned msix_errors_seen;

  initial begin
    forever begin
      @(posedge clk);
      if (slot_free_valid) begin
        int slot;
        slot = int'(slot_free.slot);
        if (!commands.exists(slot) || !commands[slot].requested) begin
          fail($sformatf("slot %0d freed without a completion", slot));
        end else begin
          if (commands[slot].expect_cqe && !commands[slot].cqe_answered) begin
            fail($sformatf("slot %0d freed before its CQE response", slot));
          end
          if (slot_free.tenant != commands[slot].tenant || slot_free.sqid != commands[slot].sqid) begin
            fail($sformatf(
                 "slot %0d freed with tenant %0d sqid %0d", slot, slot_free.tenant, slot_free.sqid
                 ));
          end
          if (!sq_done_valid || sq_done_qid != commands[slot].sqid) begin
            fail($sformatf("slot %0d freed without sq_done of SQ %0d", slot, commands[slot].sqid));
          end
          if (commands[slot].cqe_error) cq_errors_expected++;
          commands.delete(slot);
          completed++;
        end
      end else if (sq_done_valid) begin
        fail("sq_done without a slot release");
      end
    end
  end

  // Firmware events
  initial begin
    evt_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (evt_valid && evt_ready) begin
        if (evt.code == EVT_CQ_WRITE_ERROR) begin
          cq_errors_seen++;
        end else if (evt.code == EVT_MSIX_WRITE_ERROR) begin
          msix_errors_seen++;
        end else begin
          fail($sformatf("unexpected event %h", evt.code));
        end
      end
    end
  end

  // MSI-X table and message target
  int unsigned messages[int];
  longint last_message[int];
  longint last_enabled;
  longint last_enabled_before_final;
  bit awvalid_before;
  longint last_post[int];
  int unsigned posts[int];
  bit msix_error_next;
  vec_t table_vector;

  initial begin
    msix_rd_entry = '0;
    msix_awready = 1'b0;
    msix_wready = 1'b0;
    msix_bvalid = 1'b0;
    msix_bresp = AXI_RESP_OKAY;
    forever begin
      @(posedge clk);
      if (msix_rd_valid) begin
        msix_rd_entry.addr <= 64'hFEE0_0000 + 64'(16 * msix_rd_vector);
        msix_rd_entry.data <= 32'hA000 + 32'(msix_rd_vector);
      end
      // A message may start only in the few cycles a pick takes after the controller stops
      if (msix_awvalid && !awvalid_before && !ctrl_en && cycle > last_enabled + 4) begin
        fail("message started while the controller is disabled");
      end
      awvalid_before = msix_awvalid && !msix_awready;
      if (ctrl_en) last_enabled = cycle;
      if (msix_awvalid && msix_awready) begin
        int v;
        v = int'((msix_awaddr - 64'hFEE0_0000) / 16);
        messages[v] = messages.exists(v) ? messages[v] + 1 : 1;
        last_message[v] = cycle;
        if (msix_mask[v] || msix_function_mask || !msix_enable) begin
          fail($sformatf("message on masked vector %0d", v));
        end
      end
      if (msix_wvalid && msix_wready && (msix_wstrb != 4'hF || msix_wdata[31:16] != 16'h0000)) begin
        fail("message data or strobes wrong");
      end
      if (msix_bvalid && msix_bready) begin
        msix_bvalid <= 1'b0;
      end
      if (msix_bready && !msix_bvalid) begin
        msix_bvalid <= 1'b1;
        msix_bresp  <= msix_error_next ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      msix_awready <= ($urandom_range(0, 99) >= 30);
      msix_wready  <= ($urandom_range(0, 99) >= 30);
    end
  end

  // Note CQE responses that carry an interrupt
  initial begin
    forever begin
      @(posedge clk);
      if (wr_rsp_valid && wr_rsp.is_cqe && !wr_rsp.err) begin
        int cq;
        cq = int'(commands[int'(wr_rsp.slot)].cqid);
        if (cqs[cq].irq_en) begin
          int v;
          v = int'(cqs[cq].vector);
          posts[v] = posts.exists(v) ? posts[v] + 1 : 1;
          last_post[v] = cycle;
        end
      end
    end
  end

  // Stimulus
  task automatic new_command(input int slot, input int cq, input int unsigned writes);
    command_t cmd;
    cmd = '{default: '0};
    cmd.sqid = qid_t'(cq + 10);
    cmd.cqid = qid_t'(cq);
    cmd.cid = 16'(next_cid);
    next_cid++;
    cmd.tenant = tenant_t'($urandom);
    cmd.writes_left = writes;
    cmd.expect_cqe = ctrl_en;
    commands[slot] = cmd;
    @(posedge clk);
    ctx <= '0;
    ctx.slot <= slot_t'(slot);
    ctx.sqid <= cmd.sqid;
    ctx.cqid <= cmd.cqid;
    ctx.cid <= cmd.cid;
    ctx.tenant <= cmd.tenant;
    ctx_valid <= 1'b1;
    @(posedge clk);
    ctx_valid <= 1'b0;
  endtask

  // Issue data writes of started commands, then their completion requests
  int active_slots[$];

  initial begin
    wr_issue_valid = 1'b0;
    wr_issue_slot  = '0;
    forever begin
      @(posedge clk);
      wr_issue_valid <= 1'b0;
      if (active_slots.size() > 0 && $urandom_range(0, 1)) begin
        int pick;
        int slot;
        pick = $urandom_range(0, active_slots.size() - 1);
        slot = active_slots[pick];
        if (commands.exists(slot) && commands[slot].writes_left > 0) begin
          host_write_t item;
          wr_issue_valid <= 1'b1;
          wr_issue_slot  <= slot_t'(slot);
          commands[slot].writes_left--;
          commands[slot].writes_out++;
          item.is_cqe = 1'b0;
          item.slot = slot_t'(slot);
          item.err = ($urandom_range(0, 99) < data_error_percent);
          item.due = cycle + longint'($urandom_range(5, 60));
          host_writes.push_back(item);
        end
      end
    end
  end

  cpl_req_t source_queue[3][$];

  task automatic request_completion(input int slot);
    cpl_req_t req;
    req.slot = slot_t'(slot);
    req.dw0  = $urandom;
    case ($urandom_range(
        0, 3
    ))
      0: req.status = make_status(SCT_MEDIA, SC_UNRECOVERED_READ, 1'b0);
      default: req.status = STATUS_SUCCESS;
    endcase
    commands[slot].status = req.status;
    commands[slot].dw0 = req.dw0;
    commands[slot].requested = 1'b1;
    source_queue[$urandom_range(0, 2)].push_back(req);
  endtask

  // Three sources with their own valid/ready handshakes
  initial begin
    dec_cpl_valid = 1'b0;
    trk_cpl_valid = 1'b0;
    adm_cpl_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (dec_cpl_valid && dec_cpl_ready) dec_cpl_valid <= 1'b0;
      if (trk_cpl_valid && trk_cpl_ready) trk_cpl_valid <= 1'b0;
      if (adm_cpl_valid && adm_cpl_ready) adm_cpl_valid <= 1'b0;
      if ((!dec_cpl_valid || dec_cpl_ready) && source_queue[0].size() > 0) begin
        dec_cpl <= source_queue[0].pop_front();
        dec_cpl_valid <= 1'b1;
      end
      if ((!trk_cpl_valid || trk_cpl_ready) && source_queue[1].size() > 0) begin
        trk_cpl <= source_queue[1].pop_front();
        trk_cpl_valid <= 1'b1;
      end
      if ((!adm_cpl_valid || adm_cpl_ready) && source_queue[2].size() > 0) begin
        adm_cpl <= source_queue[2].pop_front();
        adm_cpl_valid <= 1'b1;
      end
    end
  end

  // Run a batch of commands through to their slot release
  task automatic run_batch(input string name, input int count, input int unsigned max_writes);
    longint start;
    int unsigned done_before;
    int slot_base;
    done_before = completed;
    slot_base   = $urandom_range(0, CFG.num_slot - count);
    for (int i = 0; i < count; i++) begin
      new_command(slot_base + i, $urandom_range(1, NUM_CQ_USED), $urandom_range(0, max_writes));
      active_slots.push_back(slot_base + i);
    end
    // Ask for completions once the writes are issued, often before their responses
    start = cycle;
    while (completed - done_before < count) begin
      @(posedge clk);
      foreach (active_slots[i]) begin
        int slot;
        slot = active_slots[i];
        if (commands.exists(
                slot
            ) && !commands[slot].requested && commands[slot].writes_left == 0 && $urandom_range(
                0, 3
            ) == 0) begin
          request_completion(slot);
        end
      end
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf("%s: timed out, %0d of %0d released", name, completed - done_before, count));
        finish_test();
      end
    end
    active_slots.delete();
    repeat (50) @(posedge clk);
    $display("[%0t] %s done: %0d released, %0d CQEs written", $time, name, completed, cqes_written);
  endtask

  task automatic finish_test();
    if (mismatches == 0 && completed > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d mismatches)", mismatches);
    end
    $finish;
  endtask

  task automatic add_cq(input int cq, input int unsigned size, input int vector, input bit irq_en);
    cqs[cq] = '{
        size: size,
        head: 0,
        tail: 0,
        phase: 1'b1,
        base: 64'h0000_0040_0000_0000 + 64'(cq) * 64'h10000,
        vector: vec_t'(vector),
        irq_en: irq_en,
        written: 0
    };
    expected_cq_index[cq] = 0;
  endtask

  task automatic post_and_wait(input int slot, input int cq);
    new_command(slot, cq, 0);
    request_completion(slot);
    while (commands.exists(slot)) @(posedge clk);
  endtask

  initial begin
    int baseline;
    cycle = 0;
    refused = 0;
    mismatches = 0;
    completed = 0;
    cqes_written = 0;
    next_cid = 16'h4000;
    ctrl_en = 1'b1;
    ctx_valid = 1'b0;
    ctx = '0;
    io_cfg = '0;
    io_cfg.coal_tick = 20'd100;
    for (int v = 0; v < CFG.num_qp; v++) vec_cfg[v] = '0;
    msix_enable = 1'b1;
    msix_function_mask = 1'b0;
    msix_mask = '0;
    msix_error_next = 1'b0;
    consume_delay = 1;
    cqe_error_percent = 0;
    data_error_percent = 0;
    add_cq(1, 4, 0, 1'b1);
    add_cq(2, 3, 1, 1'b1);
    add_cq(3, 16, 2, 1'b0);
    add_cq(4, 2, 3, 1'b1);
    vec_cfg[1].threshold = 8'd2;
    vec_cfg[1].time_units = 8'd4;
    vec_cfg[3].coal_disable = 1'b1;
    vec_cfg[3].threshold = 8'd5;
    vec_cfg[3].time_units = 8'd9;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    $display("[%0t] completions with writes outstanding", $time);
    run_batch("small batch", 8, 3);
    run_batch("write waits", 40, 6);

    $display("[%0t] full CQs, parking and wrap", $time);
    consume_delay = 20;
    run_batch("slow host", 60, 2);
    consume_delay = 0;
    run_batch("fast host", 80, 2);

    $display("[%0t] data write errors", $time);
    data_error_percent = 20;
    run_batch("data errors", 40, 4);
    data_error_percent = 0;

    $display("[%0t] coalescing", $time);
    repeat (1000) @(posedge clk);
    messages.delete();
    for (int i = 0; i < 6; i++) post_and_wait(300 + i, 2);
    // Wait out the random AW ready of the message sink, which can hold the last message for
    // more than the few cycles between the slot release and the check
    for (int i = 0; i < 40 && !(messages.exists(1) && messages[1] == 2); i++) @(posedge clk);
    repeat (5) @(posedge clk);
    if (!messages.exists(1) || messages[1] != 2) begin
      fail($sformatf(
           "vector 1: %0d messages after six CQEs with threshold 2",
           messages.exists(
               1
           ) ? messages[1] : 0
           ));
    end
    post_and_wait(310, 2);
    repeat (300) @(posedge clk);
    if (messages[1] != 2) fail("vector 1: message before the coalescing time");
    repeat (300) @(posedge clk);
    if (messages[1] != 3) fail("vector 1: no message after the coalescing time");
    for (int i = 0; i < 3; i++) post_and_wait(320 + i, 4);
    repeat (20) @(posedge clk);
    if (!messages.exists(3) || messages[3] != 3) begin
      fail("vector 3: coalescing disable must send a message per CQE");
    end
    baseline = messages.exists(0) ? messages[0] : 0;
    post_and_wait(330, 1);
    repeat (20) @(posedge clk);
    if (messages[0] != baseline + 1) fail("vector 0: no message for the CQE");
    post_and_wait(331, 3);
    repeat (20) @(posedge clk);
    if (messages.exists(2)) fail("vector 2: message for a CQ with interrupts disabled");
    $display("[%0t] coalescing checked", $time);

    $display("[%0t] masks and pending bits", $time);
    msix_mask[0] = 1'b1;
    post_and_wait(340, 1);
    repeat (20) @(posedge clk);
    if (!msix_pending[0]) fail("vector 0: pending bit not set while masked");
    if (messages[0] != baseline + 1) fail("vector 0: message while masked");
    post_and_wait(341, 1);
    repeat (20) @(posedge clk);
    msix_mask[0] = 1'b0;
    repeat (20) @(posedge clk);
    if (msix_pending[0]) fail("vector 0: pending bit stays after unmask");
    if (messages[0] != baseline + 2) begin
      fail($sformatf(
           "vector 0: one merged message expected on unmask, %0d after %0d", messages[0], baseline
           ));
    end
    msix_function_mask = 1'b1;
    post_and_wait(342, 1);
    repeat (20) @(posedge clk);
    if (!msix_pending[0] || messages[0] != baseline + 2) fail("function mask not honoured");
    msix_function_mask = 1'b0;
    repeat (20) @(posedge clk);
    if (messages[0] != baseline + 3) fail("vector 0: no message after the function mask clears");

    $display("[%0t] write errors", $time);
    msix_error_next = 1'b1;
    post_and_wait(350, 1);
    repeat (30) @(posedge clk);
    msix_error_next = 1'b0;
    if (msix_errors_seen != 1) fail("MSI-X write error event missing");
    cqe_error_percent = 100;
    baseline = messages[0];
    post_and_wait(351, 1);
    repeat (30) @(posedge clk);
    if (cq_errors_seen != 1) fail("CQ write error event missing");
    if (messages[0] != baseline) fail("message sent for a failed CQE write");
    cqe_error_percent = 10;
    run_batch("random CQE write errors", 40, 2);
    cqe_error_percent = 0;
    if (cq_errors_seen != cq_errors_expected) begin
      fail($sformatf("%0d CQ write error events, expected %0d", cq_errors_seen, cq_errors_expected
           ));
    end

    $display("[%0t] controller disabled", $time);
    baseline = cqes_written;
    ctrl_en  = 1'b0;
    run_batch("disabled", 20, 3);
    if (cqes_written != baseline) fail("CQE written while the controller is disabled");
    ctrl_en = 1'b1;

    $display("[%0t] disable with parked completions", $time);
    consume_delay = 100000;
    baseline = completed;
    for (int i = 0; i < 8; i++) begin
      new_command(400 + i, 4, 0);
      request_completion(400 + i);
    end
    repeat (200) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      if (commands.exists(400 + i) && !commands[400+i].cqe_seen) commands[400+i].expect_cqe = 0;
    end
    ctrl_en = 1'b0;
    last_enabled_before_final = cycle;
    repeat (400) @(posedge clk);
    if (completed - baseline != 8)
      fail($sformatf("%0d of 8 slots released after disable", completed - baseline));
    ctrl_en = 1'b1;
    consume_delay = 0;

    repeat (100) @(posedge clk);
    // Skip vectors whose last CQE came before a disable, which drops the coalescing state
    foreach (posts[v]) begin
      if (posts[v] > 0 && cqs.exists(
              1
          ) && last_post[v] > last_enabled_before_final && (!last_message.exists(
              v
          ) || last_message[v] < last_post[v])) begin
        fail($sformatf("vector %0d: last CQE not covered by a message", v));
      end
    end
    $display(
        "[%0t] all phases done: %0d released, %0d CQEs, %0d refused reservations, %0d mismatches",
        $time, completed, cqes_written, refused, mismatches);
    finish_test();
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
