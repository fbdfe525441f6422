// PRP walker unit testbench

module tb_walk;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int unsigned PAGE = HOST_PAGE_BYTES;
  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  ns_cfg_t ns_cfg[CFG.num_ns];
  logic ctx_valid;
  cmd_ctx_t ctx;
  logic seg_req_valid;
  logic seg_req_ready;
  seg_req_t seg_req;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic ar_valid;
  logic ar_ready;
  axi_ar_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;

  fxn_walk #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar(ar),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r(r)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Host memory: list entries and beats that answer with an error
  logic [63:0] host_mem[logic [63:0]];
  bit error_beat[logic [63:0]];
  logic [63:0] next_free_page;

  // Lines that hold list entries of a command, and lines answered late
  bit list_line[logic [63:0]];
  int unsigned slow_line[logic [63:0]];
  int unsigned line_reads[logic [63:0]];

  function automatic logic [63:0] new_page();
    next_free_page += 64'(PAGE) * 64'($urandom_range(1, 3));
    return next_free_page;
  endfunction

  function automatic logic [63:0] read_entry(input logic [63:0] addr);
    if (host_mem.exists(addr)) begin
      return host_mem[addr];
    end
    return 64'hDEAD_0000_0000_0000 | addr;
  endfunction

  // Commands by slot
  typedef struct {
    logic [63:0] prp1;
    logic [63:0] prp2;
    logic [63:0] mptr;
    int unsigned data_bytes;
  } command_t;

  command_t commands[int];

  // Expected answers in request order
  typedef struct {
    tag_t tag;
    logic [63:0] addr;
    int unsigned length;
    logic last;
    logic err;
    status_t status;
  } expect_t;

  expect_t expected[$];
  int unsigned segs_checked;
  int unsigned errors_seen;
  int unsigned mismatches;

  function automatic status_t prp_offset_status();
    return make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1);
  endfunction

  function automatic status_t xfer_error_status();
    return make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
  endfunction

  // Model: host address of list entry index, following the chain entries from PRP2. With check
  // set, a chain entry whose line fails or whose offset is not zero ends the walk with its status.
  function automatic bit list_entry(input command_t cmd, input int unsigned index, input bit check,
                                    output logic [63:0] entry_addr, output status_t status);
    logic [63:0] list_page;
    logic [63:0] value;
    int unsigned start_slot;
    int unsigned first_index;
    int unsigned total;
    int unsigned avail;
    int unsigned cap;

    total = (cmd.prp1[11:0] + cmd.data_bytes - 1) / PAGE;
    list_page   = {cmd.prp2[63:12], 12'h000};
    start_slot  = cmd.prp2[11:3];
    first_index = 0;
    forever begin
      avail = 512 - start_slot;
      cap = ((total - first_index) > avail) ? avail - 1 : total - first_index;
      if (index < first_index + cap) begin
        entry_addr = list_page + 64'(8 * (start_slot + index - first_index));
        return 1'b1;
      end
      entry_addr = list_page + 64'(8 * 511);
      if (check && error_beat.exists({entry_addr[63:6], 6'h00})) begin
        status = xfer_error_status();
        return 1'b0;
      end
      value = read_entry(entry_addr);
      if (check && value[11:0] != 0) begin
        status = prp_offset_status();
        return 1'b0;
      end
      list_page  = {value[63:12], 12'h000};
      start_slot = 0;
      first_index += cap;
    end
  endfunction

  // Model: find the page of list entry index, walking from PRP2
  function automatic bit model_entry(input command_t cmd, input int unsigned index,
                                     output logic [63:0] page, output status_t status);
    logic [63:0] entry_addr;
    logic [63:0] value;

    if (cmd.prp2[2:0] != 0) begin
      status = prp_offset_status();
      return 1'b0;
    end
    if (!list_entry(cmd, index, 1'b1, entry_addr, status)) return 1'b0;
    if (error_beat.exists({entry_addr[63:6], 6'h00})) begin
      status = xfer_error_status();
      return 1'b0;
    end
    value = read_entry(entry_addr);
    if (value[11:0] != 0) begin
      status = prp_offset_status();
      return 1'b0;
    end
    page = value;
    return 1'b1;
  endfunction

  function automatic logic [63:0] entry_address(input command_t cmd, input int unsigned index);
    logic [63:0] entry_addr;
    status_t unused_status;
    void'(list_entry(cmd, index, 1'b0, entry_addr, unused_status));
    return entry_addr;
  endfunction

  function automatic logic [63:0] entry_line(input command_t cmd, input int unsigned index);
    logic [63:0] addr;
    addr = entry_address(cmd, index);
    return {addr[63:6], 6'h00};
  endfunction

  // Give every data entry of a command's list a new page, keeping the list where it is
  function automatic void refill_list(input command_t cmd);
    int unsigned total;
    total = (cmd.prp1[11:0] + cmd.data_bytes - 1) / PAGE;
    for (int unsigned i = 0; i < total; i++) begin
      host_mem[entry_address(cmd, i)] = new_page();
    end
  endfunction

  // Model: the segments that answer one request
  function automatic void model_request(input seg_req_t req);
    command_t cmd;
    expect_t item;
    logic [63:0] pos;
    logic [63:0] stop;
    logic [63:0] page_end;
    logic [63:0] page;
    int unsigned page_index;
    int unsigned total;
    status_t status;
    bit ok;

    cmd = commands[int'(req.slot)];
    item.tag = req.tag;
    item.err = 1'b0;
    item.status = '0;

    if (req.is_meta) begin
      pos  = cmd.mptr + 64'(req.offset);
      stop = pos + 64'(req.length);
      while (pos < stop) begin
        page_end = {pos[63:12], 12'h000} + 64'(PAGE);
        if (page_end > stop) page_end = stop;
        item.addr   = pos;
        item.length = int'(page_end - pos);
        item.last   = (page_end == stop);
        expected.push_back(item);
        pos = page_end;
      end
      return;
    end

    total = (cmd.prp1[11:0] + cmd.data_bytes - 1) / PAGE;
    pos   = 64'(cmd.prp1[11:0]) + 64'(req.offset);
    stop  = pos + 64'(req.length);
    while (pos < stop) begin
      page_index = int'(pos / PAGE);
      page_end   = 64'(page_index + 1) * PAGE;
      if (page_end > stop) page_end = stop;
      ok = 1'b1;
      if (page_index == 0) begin
        page = cmd.prp1;
      end else if (total == 1) begin
        page = cmd.prp2;
        if (cmd.prp2[11:0] != 0) begin
          ok = 1'b0;
          status = prp_offset_status();
        end
      end else begin
        ok = model_entry(cmd, page_index - 1, page, status);
      end
      if (!ok) begin
        item.addr = '0;
        item.length = 0;
        item.last = 1'b1;
        item.err = 1'b1;
        item.status = status;
        expected.push_back(item);
        return;
      end
      item.addr   = {page[63:12], pos[11:0]};
      item.length = int'(page_end - pos);
      item.last   = (page_end == stop);
      expected.push_back(item);
      pos = page_end;
    end
  endfunction

  // Build a command buffer in host memory
  function automatic command_t build_command(input int unsigned first_offset,
                                             input int unsigned data_bytes,
                                             input int unsigned list_offset);
    command_t cmd;
    logic [63:0] list_page;
    int unsigned total;
    int unsigned slot_index;
    int unsigned remaining;

    cmd.prp1 = new_page() | 64'(first_offset);
    cmd.mptr = new_page() | 64'($urandom_range(0, 511) * 8);
    cmd.data_bytes = data_bytes;
    total = (first_offset + data_bytes - 1) / PAGE;
    if (total == 0) begin
      cmd.prp2 = 64'h0;
    end else if (total == 1) begin
      cmd.prp2 = new_page();
    end else begin
      list_page  = new_page();
      cmd.prp2   = list_page | 64'(list_offset);
      slot_index = list_offset / 8;
      remaining  = total;
      while (remaining > 0) begin
        list_line[list_page+64'(64*(slot_index/8))] = 1'b1;
        if (slot_index == 511 && remaining > 1) begin
          host_mem[list_page+64'(8*511)] = new_page();
          list_page = host_mem[list_page+64'(8*511)];
          slot_index = 0;
        end else begin
          host_mem[list_page+64'(8*slot_index)] = new_page();
          slot_index++;
          remaining--;
        end
      end
    end
    return cmd;
  endfunction

  // Context broadcast
  task automatic broadcast(input int slot, input command_t cmd);
    commands[slot] = cmd;
    @(posedge clk);
    ctx <= '0;
    ctx.slot <= slot_t'(slot);
    ctx.prp1 <= cmd.prp1;
    ctx.prp2 <= cmd.prp2;
    ctx.mptr <= cmd.mptr;
    ctx.data_bytes <= cmd.data_bytes;
    ctx_valid <= 1'b1;
    @(posedge clk);
    ctx_valid <= 1'b0;
  endtask

  // Request driver
  seg_req_t request_queue[$];
  int unsigned requests_sent;
  int unsigned gap_percent;

  task automatic queue_request(input int slot, input bit is_meta, input int unsigned offset,
                               input int unsigned length);
    seg_req_t req;
    req.tag = tag_t'($urandom);
    req.slot = slot_t'(slot);
    req.is_meta = is_meta;
    req.offset = offset;
    req.length = length;
    request_queue.push_back(req);
  endtask

  // Queue the one-block pieces of pages first to last, each as its metadata and then its data
  task automatic queue_blocks(input int slot, input int unsigned first_page, input int unsigned last_page);
    for (int unsigned block = first_page * 8; block < (last_page + 1) * 8; block++) begin
      queue_request(slot, 1'b1, block * 8, 8);
      queue_request(slot, 1'b0, block * 512, 512);
    end
  endtask

  // Queue a command split into pieces in buffer order
  task automatic queue_pieces(input int slot, input int unsigned piece_bytes);
    int unsigned offset;
    int unsigned length;
    offset = 0;
    while (offset < commands[slot].data_bytes) begin
      length = commands[slot].data_bytes - offset;
      if (length > piece_bytes) length = piece_bytes;
      queue_request(slot, 1'b0, offset, length);
      offset += length;
    end
  endtask

  initial begin
    seg_req_valid = 1'b0;
    seg_req = '0;
    requests_sent = 0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (seg_req_valid && seg_req_ready) begin
        model_request(seg_req);
        requests_sent++;
        seg_req_valid <= 1'b0;
      end
      if ((!seg_req_valid || seg_req_ready) && request_queue.size() > 0 && $urandom_range(
              0, 99
          ) >= gap_percent) begin
        seg_req <= request_queue.pop_front();
        seg_req_valid <= 1'b1;
      end
    end
  end

  // Segment checker with random backpressure
  int unsigned stall_percent;

  initial begin
    seg_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (seg_valid && seg_ready) begin
        check_seg(seg);
      end
      seg_ready <= ($urandom_range(0, 99) >= stall_percent);
    end
  end

  task automatic check_seg(input seg_t got);
    expect_t want;
    if (expected.size() == 0) begin
      $error("unexpected segment tag %0h addr %h", got.tag, got.addr);
      mismatches++;
      return;
    end
    want = expected.pop_front();
    segs_checked++;
    if (want.err) errors_seen++;
    if (got.tag != want.tag || got.err != want.err || got.last != want.last ||
        (want.err && got.status != want.status) ||
        (!want.err && (got.addr != want.addr || int'(got.length) != want.length))) begin
      $error(
          "segment mismatch: got tag %0h addr %h len %0d last %0b err %0b status %h, want tag %0h addr %h len %0d last %0b err %0b status %h",
          got.tag, got.addr, got.length, got.last, got.err, got.status, want.tag, want.addr,
          want.length, want.last, want.err, want.status);
      mismatches++;
    end
  endtask

  // Host memory responder: random latency, beats of different IDs out of order
  typedef struct {
    axi_ar_t req;
    longint  due;
  } pending_t;

  pending_t pending[$];
  longint cycle;
  bit id_busy[int];
  int unsigned list_reads;
  int unsigned ar_ready_percent;

  initial begin
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    cycle = 0;
    list_reads = 0;
    ar_ready_percent = 80;
    forever begin
      @(posedge clk);
      cycle++;
      r_valid <= 1'b0;
      if (ar_valid && ar_ready) begin
        pending_t item;
        if (id_busy.exists(int'(ar.id)) && id_busy[int'(ar.id)]) begin
          $error("read ID %0d reused while outstanding", ar.id);
          mismatches++;
        end
        if (ar.len != 0 || ar.addr[5:0] != 0) begin
          $error("list read must be one aligned beat: addr %h len %0d", ar.addr, ar.len);
          mismatches++;
        end
        if (!list_line.exists(ar.addr)) begin
          $error("list read of line %h, which holds no entry of a command's list", ar.addr);
          mismatches++;
        end
        id_busy[int'(ar.id)] = 1'b1;
        item.req = ar;
        item.due = cycle + longint'($urandom_range(2, 60));
        if (slow_line.exists(ar.addr)) item.due = cycle + longint'(slow_line[ar.addr]);
        line_reads[ar.addr] = line_reads.exists(ar.addr) ? line_reads[ar.addr] + 1 : 1;
        pending.push_back(item);
        list_reads++;
      end
      ar_ready <= ($urandom_range(0, 99) < ar_ready_percent);
      if (pending.size() > 0) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        if (pending[pick].due <= cycle) begin
          axi_r_t beat;
          beat.id   = pending[pick].req.id;
          beat.last = 1'b1;
          beat.resp = error_beat.exists(pending[pick].req.addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          for (int i = 0; i < 8; i++) begin
            beat.data[i*64+:64] = read_entry(pending[pick].req.addr + 64'(8 * i));
          end
          r <= beat;
          r_valid <= 1'b1;
          id_busy[int'(beat.id)] = 1'b0;
          pending.delete(pick);
        end
      end
    end
  end

  // Wait until every queued request has been answered
  task automatic drain(input string name);
    longint start;
    start = cycle;
    while (request_queue.size() > 0 || seg_req_valid || expected.size() > 0 ||
           pending.size() > 0) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        $error("%s: timed out with %0d segments outstanding", name, expected.size());
        mismatches++;
        finish_test();
      end
    end
    repeat (20) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d segments missing", name, expected.size());
      mismatches++;
    end
    $display("[%0t] %s done: %0d requests, %0d segments, %0d errors, %0d list reads", $time, name,
             requests_sent, segs_checked, errors_seen, list_reads);
  endtask

  // Wait until every queued request has been answered, with list reads still allowed out
  task automatic wait_answers(input string name);
    longint start;
    start = cycle;
    while (request_queue.size() > 0 || seg_req_valid || expected.size() > 0) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        $error("%s: timed out with %0d segments outstanding", name, expected.size());
        mismatches++;
        finish_test();
      end
    end
    $display("[%0t] %s answered: %0d requests, %0d segments, %0d list reads", $time, name,
             requests_sent, segs_checked, list_reads);
  endtask

  function automatic bit read_pending(input logic [63:0] addr);
    foreach (pending[i]) begin
      if (pending[i].req.addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check how often a list line has been read
  task automatic expect_reads(input string name, input logic [63:0] line, input int unsigned count);
    int unsigned seen;
    seen = line_reads.exists(line) ? line_reads[line] : 0;
    if (seen != count) begin
      $error("%s: line %h read %0d times, want %0d", name, line, seen, count);
      mismatches++;
    end
  endtask

  // Check that a late list read is still out
  task automatic expect_pending(input string name, input logic [63:0] line);
    if (!read_pending(line)) begin
      $error("%s: the early read of line %h is not still out", name, line);
      mismatches++;
    end
  endtask

  task automatic finish_test();
    if (mismatches == 0 && segs_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d mismatches)", mismatches);
    end
    $finish;
  endtask

  // Random piece size as the data mover would ask for
  function automatic int unsigned piece_size();
    case ($urandom_range(
        0, 3
    ))
      0: return 512 * $urandom_range(1, 8);
      1: return 4096 * $urandom_range(1, 4);
      2: return 65536;
      default: return 520 * $urandom_range(1, 16);
    endcase
  endfunction

  // Test sequence
  initial begin
    command_t cmd;
    command_t other;
    logic [63:0] line;
    int unsigned offset;
    int unsigned length;
    int slot;

    ctx_valid = 1'b0;
    ctx = '0;
    for (int i = 0; i < CFG.num_ns; i++) ns_cfg[i] = '0;
    segs_checked = 0;
    errors_seen = 0;
    mismatches = 0;
    gap_percent = 30;
    stall_percent = 25;
    next_free_page = 64'h0000_0010_0000_0000 | (64'($urandom) << 16);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("[%0t] PRP1 only", $time);
    broadcast(1, build_command(12'h200, 2048, 0));
    queue_request(1, 1'b0, 0, 2048);
    queue_request(1, 1'b0, 512, 1024);
    broadcast(2, build_command(12'h000, 4096, 0));
    queue_pieces(2, 512);
    drain("prp1 only");

    $display("[%0t] PRP1 and PRP2", $time);
    broadcast(3, build_command(12'h804, 4096, 0));
    queue_request(3, 1'b0, 0, 4096);
    queue_pieces(3, 1000);
    broadcast(4, build_command(12'h000, 8192, 0));
    queue_request(4, 1'b0, 0, 8192);
    queue_request(4, 1'b0, 4096, 4096);
    drain("prp1 and prp2");

    $display("[%0t] one list page", $time);
    broadcast(5, build_command(12'h100, 64 * 1024, 0));
    queue_request(5, 1'b0, 0, 64 * 1024);
    queue_pieces(5, 16 * 1024);
    queue_request(5, 1'b0, 40 * 1024, 8 * 1024);
    queue_request(5, 1'b0, 5000, 3000);
    broadcast(6, build_command(12'h000, 128 * 1024, 12'h7C0));
    queue_pieces(6, 32 * 1024);
    queue_request(6, 1'b0, 100 * 1024, 24 * 1024);
    drain("one list page");

    $display("[%0t] several list pages", $time);
    broadcast(7, build_command(12'h000, 3 * 1024 * 1024, 12'hFD8));
    queue_pieces(7, 64 * 1024);
    broadcast(8, build_command(12'h040, 2 * 1024 * 1024 + 8192, 12'h000));
    queue_pieces(8, 60 * 1024);
    drain("several list pages in order");
    queue_request(7, 1'b0, 2 * 1024 * 1024 + 12288, 40960);
    queue_request(7, 1'b0, 4096, 8192);
    queue_request(7, 1'b0, 3 * 1024 * 1024 - 4096, 4096);
    queue_request(8, 1'b0, 2 * 1024 * 1024 - 8192, 16384);
    queue_request(7, 1'b0, 2 * 1024 * 1024 - 1000, 2000);
    drain("several list pages, pieces starting mid-list");

    $display("[%0t] metadata", $time);
    broadcast(9, build_command(12'h000, 64 * 1024, 0));
    queue_request(9, 1'b1, 0, 1024);
    queue_request(9, 1'b1, 1024, 7000);
    queue_request(9, 1'b1, 8024, 64);
    queue_request(9, 1'b0, 0, 8192);
    queue_request(9, 1'b1, 8088, 4096);
    drain("metadata");

    $display("[%0t] PRP Offset Invalid", $time);
    cmd = build_command(12'h000, 8192, 0);
    cmd.prp2 = cmd.prp2 | 64'h10;
    broadcast(10, cmd);
    queue_request(10, 1'b0, 0, 8192);
    queue_request(10, 1'b0, 0, 4096);
    cmd = build_command(12'h000, 32768, 0);
    cmd.prp2 = cmd.prp2 | 64'h4;
    broadcast(11, cmd);
    queue_request(11, 1'b0, 0, 32768);
    queue_request(11, 1'b0, 0, 2048);
    cmd = build_command(12'h000, 65536, 0);
    host_mem[{cmd.prp2[63:12], 12'h000}+64'(8*5)] |= 64'h800;
    broadcast(12, cmd);
    queue_pieces(12, 16384);
    cmd = build_command(12'h000, 3 * 1024 * 1024, 12'hFE0);
    host_mem[{cmd.prp2[63:12], 12'h000}+64'(8*511)] |= 64'h8;
    broadcast(13, cmd);
    queue_request(13, 1'b0, 0, 65536);
    queue_request(13, 1'b0, 1024 * 1024, 65536);
    drain("prp offset invalid");

    $display("[%0t] list read errors", $time);
    cmd = build_command(12'h000, 256 * 1024, 12'h000);
    error_beat[{cmd.prp2[63:12], 12'h000}+64'(64*3)] = 1'b1;
    broadcast(14, cmd);
    queue_pieces(14, 65536);
    cmd = build_command(12'h000, 3 * 1024 * 1024, 12'hFC0);
    error_beat[{cmd.prp2[63:12], 12'h000}+64'(64*63)] = 1'b1;
    broadcast(15, cmd);
    queue_request(15, 1'b0, 0, 65536);
    queue_request(15, 1'b0, 65536 * 20, 65536);
    drain("list read errors");

    $display("[%0t] early list reads", $time);
    gap_percent = 0;
    cmd = build_command(12'h000, 48 * PAGE, 12'h000);
    broadcast(16, cmd);
    for (int list_line_index = 0; list_line_index < 6; list_line_index++) begin
      int unsigned first_page;
      int unsigned last_page;
      first_page = (list_line_index == 0) ? 0 : list_line_index * 8 + 1;
      last_page = (list_line_index == 5) ? 47 : list_line_index * 8 + 8;
      queue_blocks(16, first_page, last_page);
      drain($sformatf("early list reads, line %0d", list_line_index));
      expect_reads("early list reads", entry_line(cmd, list_line_index * 8), 1);
      if (list_line_index < 5) begin
        expect_reads("early list reads", entry_line(cmd, list_line_index * 8 + 8), 1);
      end
    end

    $display("[%0t] early read dropped for another command", $time);
    cmd = build_command(12'h000, 24 * PAGE, 12'h000);
    broadcast(17, cmd);
    other = build_command(12'h000, 16 * PAGE, 12'h000);
    broadcast(18, other);
    line = entry_line(cmd, 8);
    slow_line[line] = 400;
    queue_blocks(17, 0, 4);
    queue_request(18, 1'b0, 0, 16 * PAGE);
    queue_request(18, 1'b1, 0, 1024);
    wait_answers("early read dropped for another command");
    expect_pending("early read dropped for another command", line);
    slow_line.delete(line);
    queue_blocks(17, 5, 12);
    drain("early read dropped, command resumed");
    expect_reads("early read dropped, command resumed", line, 2);

    $display("[%0t] chain entry read early", $time);
    cmd = build_command(12'h000, 40 * PAGE, 12'hF80);
    broadcast(19, cmd);
    queue_blocks(19, 0, 4);
    queue_request(19, 1'b0, 16 * PAGE, 2 * PAGE);
    drain("chain entry read early");
    expect_reads("chain entry read early", entry_line(cmd, 8), 1);
    queue_blocks(19, 18, 39);
    drain("chained page after the hop");

    $display("[%0t] errors in lines read early", $time);
    cmd = build_command(12'h000, 24 * PAGE, 12'h000);
    error_beat[entry_line(cmd, 8)] = 1'b1;
    host_mem[entry_address(cmd, 17)] |= 64'h200;
    broadcast(20, cmd);
    queue_blocks(20, 0, 8);
    queue_blocks(20, 9, 10);
    queue_blocks(20, 17, 18);
    drain("errors in lines read early");
    expect_reads("errors in lines read early", entry_line(cmd, 8), 1);
    expect_reads("errors in lines read early", entry_line(cmd, 16), 1);

    $display("[%0t] failed request while a line is read early", $time);
    cmd = build_command(12'h000, 24 * PAGE, 12'h000);
    broadcast(21, cmd);
    other = build_command(12'h000, 32768, 0);
    other.prp2 = other.prp2 | 64'h4;
    broadcast(22, other);
    line = entry_line(cmd, 8);
    slow_line[line] = 400;
    queue_blocks(21, 0, 3);
    queue_request(22, 1'b0, 0, 32768);
    queue_request(22, 1'b0, 0, 4096);
    wait_answers("failed request while a line is read early");
    expect_pending("failed request while a line is read early", line);
    slow_line.delete(line);
    queue_blocks(21, 4, 10);
    drain("failed request, command resumed");

    $display("[%0t] new command in a slot with a line read early", $time);
    cmd = build_command(12'h000, 24 * PAGE, 12'h000);
    broadcast(23, cmd);
    queue_blocks(23, 0, 3);
    drain("new command, first command");
    line = entry_line(cmd, 8);
    expect_reads("new command, first command", line, 1);
    refill_list(cmd);
    broadcast(23, cmd);
    queue_blocks(23, 9, 10);
    drain("new command, same list place");
    expect_reads("new command, same list place", line, 2);
    gap_percent = 30;

    $display("[%0t] random commands", $time);
    gap_percent   = 10;
    stall_percent = 15;
    for (int round = 0; round < 12; round++) begin
      int slots[$];
      for (int n = 0; n < 8; n++) begin
        int unsigned first;
        int unsigned bytes;
        slot  = 32 + round * 8 + n;
        first = $urandom_range(0, 1023) * 4;
        case ($urandom_range(
            0, 3
        ))
          0: bytes = $urandom_range(1, 8) * 512;
          1: bytes = $urandom_range(1, 64) * 4096;
          2: bytes = $urandom_range(1, 256) * 520;
          default: bytes = $urandom_range(400, 1100) * 4096;
        endcase
        broadcast(slot, build_command(first, bytes, $urandom_range(0, 511) * 8));
        slots.push_back(slot);
      end
      // Interleave pieces of the eight commands, each command in buffer order
      begin
        int unsigned next_offset[int];
        int unsigned piece[int];
        foreach (slots[i]) begin
          next_offset[slots[i]] = 0;
          piece[slots[i]] = piece_size();
        end
        while (slots.size() > 0) begin
          int pick;
          pick   = $urandom_range(0, slots.size() - 1);
          slot   = slots[pick];
          offset = next_offset[slot];
          length = commands[slot].data_bytes - offset;
          if (length > piece[slot]) length = piece[slot];
          queue_request(slot, 1'b0, offset, length);
          if ($urandom_range(0, 3) == 0) begin
            queue_request(slot, 1'b1, offset / 8, length / 8 + 8);
          end
          if ($urandom_range(0, 7) == 0) begin
            int unsigned start;
            start = $urandom_range(0, commands[slot].data_bytes - 1);
            queue_request(slot, 1'b0, start, $urandom_range(
                          1,
                          commands[slot].data_bytes - start > 65536 ? 65536 :
                                         commands[slot].data_bytes - start
                          ));
          end
          next_offset[slot] = offset + length;
          if (next_offset[slot] >= commands[slot].data_bytes) slots.delete(pick);
        end
      end
      drain($sformatf("random round %0d", round));
    end

    finish_test();
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
