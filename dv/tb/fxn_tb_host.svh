// PCIe-side driver, firmware model and host driver

  bit lite_busy;
  int lite_gap_max = 3;
  bit admin_serve = 1;
  bit consumer_enable = 1;
  int admin_served;
  int unsigned admin_slots[$];
  int doorbell_writes;

  // Read plusargs into the models
  task automatic apply_plusargs();
    /*verilator no_inline_task*/
    int value;
    if ($value$plusargs("host_latency=%d", value)) begin
      env.host_read_latency = value;
      env.host_write_latency = value;
    end
    if ($value$plusargs("host_read_jitter=%d", value)) env.host_read_jitter = value;
    if ($value$plusargs("media_read_latency=%d", value)) env.media_read_latency = value;
    if ($value$plusargs("media_write_latency=%d", value)) env.media_write_latency = value;
    if ($value$plusargs("host_ready=%d", value)) env.host_ready_percent = value;
    if ($value$plusargs("media_ready=%d", value)) env.media_ready_percent = value;
    if ($value$plusargs("verbosity=%d", value)) env.verbosity = value;
    if ($value$plusargs("media_shortage=%d", value)) env.media_shortage_bytes = value;
    if ($value$plusargs("media_drain_delay=%d", value)) env.media_drain_delay = value;
    if ($value$plusargs("media_drain_keep_reads=%d", value)) env.media_drain_keep_reads = value;
    if ($test$plusargs("random_init")) $display("random initial state requested");
  endtask

  // Firmware window words that exist
  function automatic bit fw_word_mapped(int unsigned offset);
    if (offset <= 'h24) return 1;
    if (offset >= 'h100 && offset <= 'h118) return 1;
    if (offset >= 'h200 && offset <= 'h20C) return 1;
    if (offset >= 'h240 && offset <= 'h27C) return 1;
    if (offset >= 'h280 && offset <= 'h294) return 1;
    if (offset >= 'h4000 && offset < 'h6000) return 1;
    if (offset >= 'h1000 && offset < 'h1800) return (offset % 64) <= 'h2C;
    if (offset >= 'h1800 && offset < 'h1800 + 16 * TenantCount) return 1;
    if (offset >= 'h2000 && offset < 'h2000 + 4 * VectorCount) return 1;
    return 0;
  endfunction

  function automatic bit [1:0] expected_lite_response(int unsigned address, bit [2:0] prot);
    address = address & ~32'd3;
    if (address < 'h4000) return RespOkay;
    if (address < 'h1_0000) return RespDecerr;
    if (prot[1]) return RespSlverr;
    return fw_word_mapped(address - FwBase) ? RespOkay : RespSlverr;
  endfunction

  task automatic lite_lock();
    /*verilator no_inline_task*/
    while (lite_busy) @(posedge clk);
    lite_busy = 1;
  endtask

  // Transfers waiting for the AXI-Lite driver process
  // Callers only queue a request and wait for its ticket, so the handshake code exists once.
  // The Verilator build copies the body of a module task into every call site but keeps class
  // methods apart, and a thousand copies of the handshake made that build take over half an hour.
  typedef struct {
    bit write;
    int unsigned address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [2:0] prot;
    int unsigned gap;
  } lite_request_t;

  class fxn_tb_lite_queue;
    static lite_request_t requests[$];
    static longint unsigned posted;
    static longint unsigned retired;
    static bit [31:0] results[longint unsigned];

    // Queue one transfer and wait for its end
    static task transfer(lite_request_t request, output bit [31:0] read_data);
      longint unsigned ticket = posted;
      requests.push_back(request);
      posted++;
      wait (retired > ticket);
      read_data = results[ticket];
      results.delete(ticket);
    endtask
  endclass

  // Write one word and check the response
  task automatic lite_write(int unsigned address, bit [31:0] data, bit [3:0] strobe = 4'hF,
                            bit [2:0] prot = 3'b000);
    /*verilator no_inline_task*/
    bit [31:0] unused;
    fxn_tb_lite_queue::transfer('{1, address, data, strobe, prot, $urandom_range(0, lite_gap_max)},
                                unused);
  endtask

  // Read one word and check the response
  task automatic lite_read(int unsigned address, output bit [31:0] data, input bit [2:0] prot = 3'b000);
    /*verilator no_inline_task*/
    fxn_tb_lite_queue::transfer('{0, address, 0, 0, prot, $urandom_range(0, lite_gap_max)}, data);
  endtask

  // Drive one write and check the response
  task automatic lite_drive_write(lite_request_t request);
    /*verilator no_inline_task*/
    bit address_done = 0;
    bit data_done = 0;
    bit [1:0] expected = expected_lite_response(request.address, request.prot);
    lite_awvalid = 1;
    s_axil_awaddr <= request.address[16:0];
    s_axil_awprot <= request.prot;
    lite_wvalid = 1;
    s_axil_wdata <= request.data;
    s_axil_wstrb <= request.strobe;
    lite_bready = 1;
    forever begin
      lite_wait_edge();
      if (lite_aw_fire) begin
        address_done = 1;
        lite_awvalid = 0;
      end
      if (lite_w_fire) begin
        data_done = 1;
        lite_wvalid = 0;
      end
      if (lite_b_fire) begin
        if (!(address_done && data_done)) env.fail("AXI-Lite write response before the write was taken");
        if (lite_bresp != expected)
          env.fail($sformatf("AXI-Lite write %05h: response %0d, expected %0d", request.address,
                             lite_bresp, expected));
        lite_bready = 0;
        break;
      end
    end
  endtask

  // Drive one read and check the response
  task automatic lite_drive_read(lite_request_t request, output bit [31:0] data);
    /*verilator no_inline_task*/
    bit [1:0] expected = expected_lite_response(request.address, request.prot);
    lite_arvalid = 1;
    s_axil_araddr <= request.address[16:0];
    s_axil_arprot <= request.prot;
    lite_rready = 1;
    forever begin
      lite_wait_edge();
      if (lite_ar_fire) lite_arvalid = 0;
      if (lite_r_fire) begin
        data = lite_rdata;
        if (lite_rresp != expected)
          env.fail($sformatf("AXI-Lite read %05h: response %0d, expected %0d", request.address,
                             lite_rresp, expected));
        if (expected != RespOkay && data != 0)
          env.fail($sformatf("AXI-Lite read %05h with error response returned %08h, expected 0",
                             request.address, data));
        lite_rready = 0;
        break;
      end
    end
  endtask

  // Run queued transfers in order, each after its random gap
  longint unsigned lite_started;
  initial begin
    forever begin
      lite_request_t request;
      bit [31:0] data;
      wait (fxn_tb_lite_queue::posted != lite_started);
      request = fxn_tb_lite_queue::requests.pop_front();
      lite_started++;
      lite_lock();
      repeat (request.gap) @(posedge clk);
      data = 0;
      if (request.write) lite_drive_write(request);
      else lite_drive_read(request, data);
      fxn_tb_lite_queue::results[fxn_tb_lite_queue::retired] = data;
      lite_busy = 0;
      fxn_tb_lite_queue::retired++;
    end
  end

  task automatic lite_expect(int unsigned address, bit [31:0] expected, bit [31:0] mask = '1);
    /*verilator no_inline_task*/
    bit [31:0] data;
    lite_read(address, data);
    if ((data & mask) != (expected & mask))
      env.fail($sformatf("register %05h reads %08h, expected %08h (mask %08h)", address, data,
                         expected, mask));
  endtask

  // Pop every queued event
  task automatic fw_poll_events();
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] word;
    lite_read(FwEvtStatus, status);
    for (int i = 0; i < status[4:0]; i++) begin
      fw_event_t event_record;
      lite_read(FwEvtPop, word);
      if (!word[31]) begin
        env.fail($sformatf("EVT_POP returned no event while EVT_STATUS counted %0d", status[4:0]));
        break;
      end
      event_record.code = word[23:16];
      event_record.argument = word[15:0];
      env.events.push_back(event_record);
      env.note($sformatf("event %02h argument %04h", word[23:16], word[15:0]));
    end
  endtask

  // Wait for one event and remove it
  task automatic expect_event(int unsigned code, int unsigned argument, int timeout = 4000);
    /*verilator no_inline_task*/
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit) begin
      foreach (env.events[i]) begin
        if (env.events[i].code == code && env.events[i].argument == argument) begin
          env.events.delete(i);
          return;
        end
      end
      fw_poll_events();
      repeat (8) @(posedge clk);
    end
    env.fail($sformatf("event %02h with argument %04h never raised", code, argument));
  endtask

  task automatic expect_no_event(int unsigned code);
    /*verilator no_inline_task*/
    fw_poll_events();
    foreach (env.events[i])
    if (env.events[i].code == code)
      env.fail($sformatf("unexpected event %02h argument %04h", code, env.events[i].argument));
  endtask

  // Run one queue operation
  task automatic qcmd(int unsigned op, int unsigned qid, int unsigned size, addr_t base,
                      bit [31:0] attr, int unsigned expected_status);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int polls = 0;
    lite_write(FwQcmdQid, qid);
    lite_write(FwQcmdSize, size);
    lite_write(FwQcmdBase, base[31:0]);
    lite_write(FwQcmdBase + 4, base[63:32]);
    lite_write(FwQcmdAttr, attr);
    lite_write(FwQcmdOp, op);
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 2000);
    if (status[31]) env.fail($sformatf("queue operation %0d on queue %0d never ended", op, qid));
    if (status[3:0] != expected_status || status[10:8] != op)
      env.fail($sformatf("queue operation %0d on queue %0d: QCMD_STATUS %08h, expected status %0d",
                         op, qid, status, expected_status));
    expect_event(EvQcmdDone, {4'(expected_status), 1'b0, 3'(op), 8'(qid)});
  endtask

  task automatic create_cq(int unsigned qid, int unsigned entries, int unsigned vector = 0,
                           bit interrupts = 1, int unsigned expected_status = QstDone);
    /*verilator no_inline_task*/
    fxn_tb_cq cq = env.cqs[qid % QueueCount];
    addr_t base = env.alloc_pages((entries * 16 + PageBytes - 1) / PageBytes);
    qcmd(QopCreateCq, qid, entries - 1, base, {8'(vector), 5'b0, interrupts, 18'b0},
         expected_status);
    if (expected_status == QstDone) begin
      cq.exists = 1;
      cq.base = base;
      cq.entries = entries;
      cq.expected_index = 0;
      cq.phase = 1;
      cq.head = 0;
      cq.head_rung = 0;
      cq.vector = vector;
      cq.interrupts = interrupts;
      cq.hold = 0;
    end
  endtask

  task automatic create_sq(int unsigned qid, int unsigned entries, int unsigned cqid,
                           int unsigned tenant = 0, int unsigned prio = 0,
                           int unsigned expected_status = QstDone);
    /*verilator no_inline_task*/
    fxn_tb_sq sq = env.sqs[qid % QueueCount];
    addr_t base = env.alloc_pages((entries * 64 + PageBytes - 1) / PageBytes);
    qcmd(QopCreateSq, qid, entries - 1, base, {14'b0, 2'(prio), 3'b0, 5'(tenant), 8'(cqid)},
         expected_status);
    if (expected_status == QstDone) begin
      sq.exists = 1;
      sq.base = base;
      sq.entries = entries;
      sq.tail = 0;
      sq.head = 0;
      sq.submitted = 0;
      sq.head_count = 0;
      sq.tail_rung = 0;
      sq.cq = cqid;
      sq.tenant = tenant;
      sq.prio = prio;
    end
  endtask

  task automatic delete_sq(int unsigned qid, int unsigned expected_status = QstDone);
    /*verilator no_inline_task*/
    qcmd(QopDeleteSq, qid, 0, 0, 0, expected_status);
    if (expected_status == QstDone) env.sqs[qid].exists = 0;
  endtask

  task automatic delete_cq(int unsigned qid, int unsigned expected_status = QstDone);
    /*verilator no_inline_task*/
    qcmd(QopDeleteCq, qid, 0, 0, 0, expected_status);
    if (expected_status == QstDone) env.cqs[qid].exists = 0;
  endtask

  // Program one namespace entry
  task automatic set_namespace(int unsigned index, bit lba4k, int unsigned md_bytes, bit extended,
                               int unsigned tenant, longint unsigned nsze, bit dulbe = 0,
                               bit [31:0] pattern = 32'hDEAD_BEEF, bit valid = 1,
                               int unsigned pi_type = 0);
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[index];
    int unsigned base = FwNamespace + 64 * index;
    space.valid = valid;
    space.extended = extended;
    space.lba4k = lba4k;
    space.pi_type = pi_type;
    space.dulbe = dulbe;
    space.tenant = tenant;
    space.md_bytes = md_bytes;
    space.nsze = nsze;
    space.read_pattern = pattern;
    write_namespace(index);
  endtask

  // Write every word of a namespace entry from the model, the valid word last
  task automatic write_namespace(int unsigned index);
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[index];
    int unsigned base = FwNamespace + 64 * index;
    lite_write(base + 'h04, space.nsze[31:0]);
    lite_write(base + 'h08, {16'b0, space.nsze[47:32]});
    lite_write(base + 'h0C, space.word_atomic());
    lite_write(base + 'h10, space.word_buckets());
    lite_write(base + 'h14, space.read_pattern);
    lite_write(base + 'h24, 32'(space.awupf));
    lite_write(base + 'h28, space.word_copy());
    lite_write(base + 'h2C, 32'(space.mcl));
    lite_write(base + 'h00, space.word0());
  endtask

  // Set the atomicity and lock fields of a namespace and program it again
  task automatic set_atomicity(int unsigned index, int unsigned granule_shift, int unsigned awun,
                               bit boundary_en = 0, bit mam = 0, int unsigned nabo = 0,
                               int unsigned acwu = 0);
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[index];
    space.granule_shift = granule_shift;
    space.awun = awun;
    space.awupf = awun;
    space.boundary_en = boundary_en;
    space.mam = mam;
    space.nabo = nabo;
    space.acwu = acwu;
    write_namespace(index);
  endtask

  // Move a namespace to other lock buckets
  task automatic set_buckets(int unsigned index, int unsigned bucket_base, int unsigned bucket_shift);
    /*verilator no_inline_task*/
    env.namespaces[index].bucket_base = bucket_base;
    env.namespaces[index].bucket_shift = bucket_shift;
    write_namespace(index);
  endtask

  // Set the protection information format of a namespace and program it again
  task automatic set_protection(int unsigned index, int unsigned pi_type, bit guard32 = 0);
    /*verilator no_inline_task*/
    env.namespaces[index].pi_type = pi_type;
    env.namespaces[index].guard32 = guard32;
    write_namespace(index);
  endtask

  task automatic set_tenant(int unsigned tenant, int unsigned slot_quota, int unsigned credit_cap = 512,
                            int unsigned read_cap = 40960);
    /*verilator no_inline_task*/
    env.slot_quota[tenant] = slot_quota;
    lite_write(FwTenant + 16 * tenant, slot_quota);
    lite_write(FwTenant + 16 * tenant + 4, credit_cap);
    lite_write(FwTenant + 16 * tenant + 8, read_cap);
  endtask

  // Program one MSI-X table entry
  task automatic set_vector(int unsigned vector, addr_t address, bit [31:0] data, bit masked = 0);
    /*verilator no_inline_task*/
    int unsigned base = RegMsixTable + 16 * vector;
    env.msix_address[vector] = address;
    env.msix_data[vector] = data;
    if (!masked) env.msix_masked[vector] = 0;
    lite_write(base, address[31:0]);
    lite_write(base + 4, address[63:32]);
    lite_write(base + 8, data);
    lite_write(base + 12, {31'b0, masked});
    if (masked) env.msix_masked[vector] = 1;
  endtask

  task automatic mask_vector(int unsigned vector, bit masked);
    /*verilator no_inline_task*/
    if (!masked) env.msix_masked[vector] = 0;
    lite_write(RegMsixTable + 16 * vector + 12, {31'b0, masked});
    if (masked) env.msix_masked[vector] = 1;
  endtask

  // Bring the controller up with its admin pair
  task automatic host_enable(int unsigned sq_entries = 32, int unsigned cq_entries = 32,
                             bit weighted = 0);
    /*verilator no_inline_task*/
    fxn_tb_sq sq = env.sqs[0];
    fxn_tb_cq cq = env.cqs[0];
    bit [31:0] status;
    int polls = 0;
    sq.base = env.alloc_pages(1);
    cq.base = env.alloc_pages(1);
    lite_write(RegAqa, {4'b0, 12'(cq_entries - 1), 4'b0, 12'(sq_entries - 1)});
    lite_write(RegAsq, sq.base[31:0]);
    lite_write(RegAsq + 4, sq.base[63:32]);
    lite_write(RegAcq, cq.base[31:0]);
    lite_write(RegAcq + 4, cq.base[63:32]);
    sq.exists = 1;
    sq.entries = sq_entries;
    sq.tail = 0;
    sq.head = 0;
    sq.submitted = 0;
    sq.head_count = 0;
    sq.tail_rung = 0;
    sq.cq = 0;
    sq.tenant = 0;
    cq.exists = 1;
    cq.entries = cq_entries;
    cq.expected_index = 0;
    cq.phase = 1;
    cq.head = 0;
    cq.head_rung = 0;
    cq.vector = 0;
    cq.interrupts = 1;
    cq.hold = 0;
    env.discard_completions = 0;
    lite_write(RegCc, {8'b0, 4'd4, 4'd6, 2'b00, weighted ? 3'b001 : 3'b000, 4'd0, 3'd0, 3'd0, 1'b1});
    do begin
      lite_read(RegCsts, status);
      polls++;
    end while (!status[0] && polls < 500);
    if (!status[0]) env.fail("CSTS.RDY did not set after CC.EN");
    env.note("controller ready");
  endtask

  // Namespace 1, tenant 0 and one I/O queue pair
  task automatic basic_setup(bit lba4k = 0, int unsigned md_bytes = 0, bit extended = 0,
                             int unsigned sq_entries = 64);
    /*verilator no_inline_task*/
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_namespace(0, lba4k, md_bytes, extended, 0, 4096);
    create_cq(1, 64, 1, 1);
    create_sq(1, sq_entries, 1, 0);
  endtask

  // Set the arbitration burst and weights
  task automatic set_arbitration(int unsigned burst, int unsigned low_weight,
                                 int unsigned medium_weight, int unsigned high_weight);
    /*verilator no_inline_task*/
    env.fetch_limit = (burst >= 3) ? 8 : 1 << burst;
    lite_write(FwArb, {8'(high_weight), 8'(medium_weight), 8'(low_weight), 5'b0, 3'(burst)});
  endtask

  // Ring doorbells
  task automatic ring_sq(int unsigned qid);
    /*verilator no_inline_task*/
    doorbell_writes++;
    env.sqs[qid].tail_rung = env.sqs[qid].tail;
    lite_write(RegDoorbell + 8 * qid, env.sqs[qid].tail);
  endtask

  task automatic ring_cq(int unsigned qid, int unsigned head);
    /*verilator no_inline_task*/
    env.cqs[qid].head = head;
    env.cqs[qid].head_rung = head;
    doorbell_writes++;
    lite_write(RegDoorbell + 8 * qid + 4, head);
  endtask

  // Free CQ entries as completions arrive
  task automatic cq_consumer();
    /*verilator no_inline_task*/
    forever begin
      repeat (12) @(posedge clk);
      if (!consumer_enable) continue;
      for (int q = 0; q < QueueCount; q++) begin
        fxn_tb_cq cq = env.cqs[q];
        if (cq.exists && !cq.hold && cq.expected_index != cq.head_rung)
          ring_cq(q, cq.expected_index);
      end
    end
  endtask

  // Serve admin commands from the mailbox
  task automatic fw_admin_server();
    /*verilator no_inline_task*/
    forever begin
      bit [31:0] status;
      bit [31:0] sqe[16];
      repeat (40) @(posedge clk);
      if (!admin_serve || !env.sqs[0].exists) continue;
      lite_read(FwAdmStatus, status);
      if (!status[31]) continue;
      for (int i = 0; i < 16; i++) lite_read(FwAdmSqe + 4 * i, sqe[i]);
      lite_write(FwAdmPop, 0);
      check_admin_sqe(sqe);
      fw_admin_data(sqe);
      lite_write(FwAdmCplDw0, env.admin_dw0.exists(sqe[0][7:0]) ? env.admin_dw0[sqe[0][7:0]] : 0);
      lite_write(FwAdmCplPost, {7'b0, status[24:16], 1'b0,
                                env.admin_status.exists(sqe[0][7:0]) ?
                                    15'(env.admin_status[sqe[0][7:0]]) : 15'h0});
      admin_served++;
      admin_slots.push_back(status[24:16]);
    end
  endtask

  function automatic void check_admin_sqe(bit [31:0] sqe[16]);
    string key = env.command_key(0, sqe[0][31:16]);
    if (!env.outstanding.exists(key)) begin
      env.fail($sformatf("mailbox holds admin CID %0d that was never submitted", sqe[0][31:16]));
      return;
    end
    foreach (sqe[i])
    if (sqe[i] != env.outstanding[key].dw[i])
      env.fail($sformatf("mailbox SQE CID %0d dword %0d is %08h, expected %08h", sqe[0][31:16], i,
                         sqe[i], env.outstanding[key].dw[i]));
  endfunction

  // Build a PRP list for pages after the first
  function automatic addr_t build_prp_list(addr_t pages[$], int unsigned list_offset,
                                           ref addr_t list_pages[$]);
    /*verilator no_inline_task*/
    addr_t list = env.alloc_pages(1) + list_offset;
    addr_t position = list;
    int index = 1;
    while (index < pages.size()) begin
      int unsigned room = (PageBytes - (position & (PageBytes - 1))) / 8;
      int unsigned left = pages.size() - index;
      list_pages.push_back(position);
      if (left > room) begin
        addr_t next = env.alloc_pages(1);
        for (int unsigned i = 0; i < room - 1; i++) env.host_write_qword(position + 8 * i, pages[index++]);
        env.host_write_qword(position + 8 * (room - 1), next);
        position = next;
      end else begin
        for (int unsigned i = 0; i < left; i++) env.host_write_qword(position + 8 * i, pages[index++]);
      end
    end
    return list;
  endfunction

  // Make a Read, Write or Flush with its host buffer
  function automatic fxn_tb_cmd make_io(int unsigned sqid, bit [7:0] opcode, bit [31:0] nsid,
                                        longint unsigned slba, int unsigned nlb,
                                        int unsigned first_offset = 0, int unsigned list_offset = 0,
                                        bit [3:0] prinfo = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = (nsid >= 1 && nsid <= NamespaceCount) ? env.namespaces[nsid-1] : null;
    int unsigned block = (space != null) ? space.block_bytes() : 512;
    int unsigned md;
    bit extended = (space != null) ? space.extended : 0;
    longint unsigned length;
    longint unsigned page_count;
    addr_t pages[$];
    addr_t list_pages[$];
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.prinfo = prinfo;
    md = (space != null) ? env.host_md_bytes(space, cmd) : 0;
    cmd.block_bytes = block;
    cmd.md_bytes = md;
    cmd.extended = extended;
    length = longint'(nlb + 1) * (block + (extended ? md : 0));
    page_count = (first_offset + length + PageBytes - 1) / PageBytes;
    if (opcode == OpFlush) return cmd;
    for (int i = 0; i < page_count; i++) pages.push_back(env.alloc_pages(1));
    cmd.prp1 = pages[0] + first_offset;
    if (page_count == 2) cmd.prp2 = pages[1];
    else if (page_count > 2) cmd.prp2 = build_prp_list(pages, list_offset, list_pages);
    cmd.pages = pages;
    cmd.list_pages = list_pages;

    // Fill the buffer
    for (longint unsigned offset = 0; offset < page_count * PageBytes; offset += 4)
    env.host_write_dword(pages[offset/PageBytes] + offset % PageBytes, $urandom);
    if (md > 0 && !extended) begin
      longint unsigned md_length = longint'(nlb + 1) * md;
      cmd.mptr = env.alloc_pages((md_length + 64 + PageBytes - 1) / PageBytes) + 4 * $urandom_range(
          0, 15);
      for (longint unsigned offset = 0; offset < md_length; offset += 4)
      env.host_write_dword(cmd.mptr + offset, $urandom);
    end
    return cmd;
  endfunction

  // Place a command in its SQ
  task automatic submit(fxn_tb_cmd cmd, bit ring = 1, bit keep_cid = 0);
    /*verilator no_inline_task*/
    fxn_tb_sq sq = env.sqs[cmd.sqid];
    longint unsigned limit = env.cycle + 200000;
    while ((sq.tail + 1) % sq.entries == sq.head && env.cycle < limit) @(posedge clk);
    if (!keep_cid) begin
      cmd.cid = sq.next_cid;
      sq.next_cid++;
    end
    cmd.sq_index = sq.tail;
    cmd.sq_position = sq.submitted;
    sq.submitted++;
    cmd.dw[0] = {cmd.cid, cmd.psdt, 4'b0, cmd.fuse, cmd.opcode};
    cmd.dw[1] = cmd.nsid;
    cmd.dw[2] = cmd.cdw2;
    cmd.dw[3] = cmd.cdw3;
    cmd.dw[4] = cmd.mptr[31:0];
    cmd.dw[5] = cmd.mptr[63:32];
    cmd.dw[6] = cmd.prp1[31:0];
    cmd.dw[7] = cmd.prp1[63:32];
    cmd.dw[8] = cmd.prp2[31:0];
    cmd.dw[9] = cmd.prp2[63:32];
    cmd.dw[10] = cmd.slba[31:0];
    cmd.dw[11] = cmd.slba[63:32];
    cmd.dw[12] = {cmd.limited_retry, cmd.fua, cmd.prinfo, 10'b0, 16'(cmd.nlb)};
    cmd.dw[14] = cmd.cdw14;
    cmd.dw[15] = cmd.cdw15;
    if (cmd.detail != null) cmd.detail.encode(cmd);
    for (int i = 0; i < 16; i++) env.host_write_dword(sq.base + 64 * sq.tail + 4 * i, cmd.dw[i]);
    env.predict(cmd);
    env.add_command(cmd);
    sq.last_cmd = cmd;
    sq.tail = (sq.tail + 1) % sq.entries;
    if (ring) ring_sq(cmd.sqid);
  endtask

  // Submit and allow only the given status
  task automatic submit_expect(fxn_tb_cmd cmd, bit [14:0] status, bit ring = 1);
    /*verilator no_inline_task*/
    submit(cmd, ring);
    if (!cmd.allows(status) || cmd.allowed.size() != 1)
      env.fail($sformatf("model predicts %s for %s, the test expects %s", cmd.allowed_text(),
                         cmd.describe(), status_name(status)));
  endtask

  // Wait until every command has completed
  task automatic wait_idle(int timeout = 100000);
    /*verilator no_inline_task*/
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit) begin
      bit left = 0;
      foreach (env.outstanding[key])
      if (!env.outstanding[key].may_vanish) begin
        left = 1;
        break;
      end
      if (!left) return;
      @(posedge clk);
    end
    foreach (env.outstanding[key])
    if (!env.outstanding[key].may_vanish)
      env.fail($sformatf("%s never completed", env.outstanding[key].describe()));
  endtask

  task automatic drain();
    /*verilator no_inline_task*/
    wait_idle((budget > env.cycle + 100) ? int'(budget - env.cycle - 100) : 100);
  endtask

  task automatic final_checks();
    /*verilator no_inline_task*/
    env.check_atomicity();
    if (env.cqe_log.size() == 0 && test_name != "lite_responses" && test_name != "reset_traffic")
      env.fail("no CQE was seen in the whole test");
    $display("%0d commands completed, %0d MSI-X messages, %0d admin commands served",
             env.completions, env.msix_log.size(), admin_served);
    $display("%0d bytes of host memory and media checked", env.bytes_checked);
    foreach (env.status_count[status])
    $display("%6d completions with %s", env.status_count[status], status_name(status));
  endtask

  // Drop the expectations for commands a reset or disable ends
  function automatic void forget_outstanding();
    foreach (env.outstanding[key]) begin
      env.remove_owner(env.allowed_writes, env.outstanding[key].id);
      env.remove_owner(env.allowed_reads, env.outstanding[key].id);
    end
    env.outstanding.delete();
  endfunction
