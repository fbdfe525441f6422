// SGL walker unit testbench

module tb_walk_sgl;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int unsigned TIMEOUT_CYCLES = 3_000_000;
  localparam int unsigned MAX_LATENCY = 40;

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

  // Host memory holds descriptors by 16-byte address, and lines that answer with an error
  logic [127:0] host_desc[logic [63:0]];
  bit bad_line[logic [63:0]];
  logic [63:0] next_free;

  function automatic logic [63:0] new_area(input int unsigned bytes);
    logic [63:0] base;
    next_free = (next_free + 64'd63) & ~64'd63;
    next_free += 64'($urandom_range(1, 8)) * 64'd4096;
    base = next_free;
    next_free += 64'(bytes);
    return base;
  endfunction

  function automatic logic [127:0] make_desc(input logic [3:0] kind, input logic [63:0] addr,
                                             input int unsigned length);
    return {kind, 4'h0, 24'h0, 32'(length), addr};
  endfunction

  // One list, built as a flat descriptor sequence and then laid out in segments
  typedef struct {
    logic [127:0] sgl1;
    logic [63:0]  mptr;
  } list_t;

  typedef struct {
    bit     is_read;
    logic [1:0] psdt;
    list_t  data;
    list_t  meta;
  } command_t;

  command_t commands[int];

  // Lay out descriptors: SGL1 (or the descriptor at MPTR), then segments of 1 to 20 entries
  function automatic list_t lay_out(input logic [127:0] flat[$], input bit at_mptr);
    list_t list;
    int unsigned index;
    logic [63:0] place;
    logic [127:0] entry_list[$];
    int unsigned count;
    int unsigned left;

    list.mptr = '0;
    if (flat.size() == 1 && $urandom_range(0, 1) == 0) begin
      list.sgl1 = flat[0];
    end else begin
      // Chain segments back to front
      left = flat.size();
      place = '0;
      entry_list = {};
      count = 0;
      begin
        logic [127:0] pointer;
        bit first_chunk;
        first_chunk = 1'b1;
        pointer = '0;
        while (left > 0) begin
          int unsigned take;
          logic [63:0] seg_addr;
          take = ($urandom_range(0, 3) == 0) ? $urandom_range(6, 20) : $urandom_range(1, 5);
          if (take > left) take = left;
          // Place some segments 8 bytes past a 16-byte boundary, as qword alignment allows
          seg_addr = (new_area((take + 2) * 16) & ~64'hF) + ($urandom_range(0, 2) == 0 ? 64'd8 : 64'd0);
          for (int i = 0; i < take; i++) begin
            host_desc[seg_addr + 64'(16 * i)] = flat[left - take + i];
          end
          if (!first_chunk) begin
            host_desc[seg_addr + 64'(16 * take)] = pointer;
            pointer = make_desc(SGL_TYPE_SEGMENT, seg_addr, (take + 1) * 16);
          end else begin
            pointer = make_desc(SGL_TYPE_LAST, seg_addr, take * 16);
          end
          first_chunk = 1'b0;
          left -= take;
        end
        list.sgl1 = pointer;
      end
    end
    if (at_mptr) begin
      list.mptr = (new_area(32) & ~64'hF) + ($urandom_range(0, 2) == 0 ? 64'd8 : 64'd0);
      host_desc[list.mptr] = list.sgl1;
    end
    return list;
  endfunction

  // Random descriptors describing at least the given bytes
  function automatic void random_flat(input int unsigned bytes, input bit allow_bucket,
                                      ref logic [127:0] flat[$]);
    int unsigned covered;
    covered = 0;
    flat = {};
    while (covered < bytes) begin
      int unsigned length;
      int unsigned pick;
      pick = $urandom_range(0, 9);
      if (pick < 3) length = 8;
      else if (pick < 5) length = $urandom_range(1, 100);
      else if (pick < 8) length = $urandom_range(100, 5000);
      else if (pick == 8) length = 0;
      else length = $urandom_range(4096, 20000);
      if (allow_bucket && $urandom_range(0, 5) == 0) begin
        flat.push_back(make_desc(SGL_TYPE_BUCKET, 64'h0, length));
      end else begin
        flat.push_back(make_desc(SGL_TYPE_DATA, new_area(length + 64) + 64'($urandom_range(0, 63)),
                                 length));
      end
      covered += length;
    end
    if ($urandom_range(0, 2) == 0) begin
      flat.push_back(make_desc(SGL_TYPE_DATA, new_area(64), $urandom_range(1, 64)));
    end
  endfunction

  // Reference walk of one request, from the interface specification
  typedef struct {
    logic [63:0] addr;
    int unsigned length;
    bit bucket;
  } run_t;

  function automatic status_t sgl_status(input logic [7:0] code, input bit dnr);
    return make_status(SCT_GENERIC, code, dnr);
  endfunction

  function automatic void model_walk(input command_t cmd, input bit is_meta, input int unsigned offset,
                                     input int unsigned length, ref run_t runs[$],
                                     ref status_t status);
    list_t list;
    logic [63:0] next_addr;
    int unsigned seg_left;
    int level;  // 0 first, 1 middle, 2 last
    bit in_sqe;
    int unsigned pos;
    int unsigned stop;
    list = is_meta ? cmd.meta : cmd.data;
    runs = {};
    status = STATUS_SUCCESS;
    in_sqe = !is_meta;
    next_addr = list.mptr;
    seg_left = 1;
    level = 0;
    pos = 0;
    stop = offset + length;
    while (pos < stop) begin
      logic [127:0] desc;
      logic [3:0] kind;
      logic [3:0] sub;
      logic [63:0] addr;
      int unsigned dlen;
      bit last;
      bit pointer;
      if (seg_left == 0) begin
        status = sgl_status(is_meta ? SC_SGL_MD_LEN : SC_SGL_DATA_LEN, 1'b1);
        return;
      end
      if (in_sqe) begin
        desc = list.sgl1;
      end else begin
        if (bad_line.exists({next_addr[63:6], 6'b0}) ||
            bad_line.exists({next_addr[63:6] + ((next_addr[5:0] > 6'd48) ? 58'd1 : 58'd0), 6'b0})) begin
          status = sgl_status(SC_DATA_XFER_ERROR, 1'b0);
          return;
        end
        desc = host_desc.exists(next_addr) ? host_desc[next_addr] : {8'hF0, 120'h0};
      end
      kind = desc[127:124];
      sub = desc[123:120];
      addr = desc[63:0];
      dlen = desc[95:64];
      last = (seg_left == 1);
      pointer = (kind == SGL_TYPE_SEGMENT || kind == SGL_TYPE_LAST);
      if (kind > 3 || sub > 1) begin
        status = sgl_status(SC_SGL_TYPE, 1'b1);
        return;
      end
      if (sub == 1) begin
        status = sgl_status(SC_SGL_OFFSET, 1'b1);
        return;
      end
      if (kind == SGL_TYPE_BUCKET && !cmd.is_read) begin
        status = sgl_status(SC_SGL_TYPE, 1'b1);
        return;
      end
      if (pointer && !last) begin
        status = sgl_status(SC_INVALID_SGL_NUM, 1'b1);
        return;
      end
      if (pointer && (level == 2 || dlen == 0 || dlen % 16 != 0 || addr[2:0] != 0)) begin
        status = sgl_status(SC_INVALID_SGL_SEG, 1'b1);
        return;
      end
      if (!pointer && last && level == 1) begin
        status = sgl_status(SC_INVALID_SGL_SEG, 1'b1);
        return;
      end
      in_sqe = 1'b0;
      if (pointer) begin
        next_addr = addr;
        seg_left = dlen / 16;
        level = (kind == SGL_TYPE_SEGMENT) ? 1 : 2;
        continue;
      end
      next_addr += 16;
      seg_left -= 1;
      // Keep the part of this descriptor inside the request
      if (pos + dlen > offset && dlen != 0) begin
        int unsigned first;
        int unsigned end_pos;
        run_t run;
        first = (pos < offset) ? offset - pos : 0;
        end_pos = (pos + dlen > stop) ? stop - pos : dlen;
        run.addr = addr + 64'(first);
        run.length = end_pos - first;
        run.bucket = (kind == SGL_TYPE_BUCKET);
        runs.push_back(run);
      end
      pos += dlen;
    end
  endfunction

  // Requests and their expected answers, in request order
  typedef struct {
    seg_req_t req;
    run_t runs[$];
    status_t status;
  } expect_t;

  expect_t expected[$];
  seg_req_t to_send[$];
  int mismatches;
  int answered;
  int segments;
  int errors_seen;
  int line_reads;
  int page_reads[logic [51:0]];
  typedef struct {
    logic [63:0] addr;
    int unsigned lines;
    logic [AXI_ID_W-1:0] id;
    int unsigned issued;
    int unsigned done;
  } read_t;
  read_t read_log[$];

  task automatic broadcast(input int slot, input command_t cmd);
    @(posedge clk);
    ctx <= '0;
    ctx.slot <= slot_t'(slot);
    ctx.opcode <= cmd.is_read ? 8'h02 : 8'h01;
    ctx.psdt <= cmd.psdt;
    ctx.prp1 <= cmd.data.sgl1[63:0];
    ctx.prp2 <= cmd.data.sgl1[127:64];
    ctx.mptr <= (cmd.psdt == PSDT_SGL_META) ? cmd.meta.mptr : 64'h0;
    ctx_valid <= 1'b1;
    @(posedge clk);
    ctx_valid <= 1'b0;
    commands[slot] = cmd;
  endtask

  task automatic queue_request(input int slot, input bit is_meta, input int unsigned offset,
                               input int unsigned length);
    expect_t item;
    item.req.tag = tag_t'(slot);
    item.req.slot = slot_t'(slot);
    item.req.is_meta = is_meta;
    item.req.offset = bytes_t'(offset);
    item.req.length = bytes_t'(length);
    model_walk(commands[slot], is_meta, offset, length, item.runs, item.status);
    expected.push_back(item);
    to_send.push_back(item.req);
  endtask

  // Drive requests with gaps
  initial begin
    seg_req_valid = 1'b0;
    seg_req = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (seg_req_valid && seg_req_ready) begin
        seg_req_valid <= 1'b0;
      end
      if ((!seg_req_valid || seg_req_ready) && to_send.size() != 0 && $urandom_range(0, 3) != 0) begin
        seg_req <= to_send.pop_front();
        seg_req_valid <= 1'b1;
      end
    end
  end

  // Host: reads of 1 to 64 whole lines within a page, one per ID, answered after a random delay
  // with the memory as it was when the read arrived, IDs interleaved
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [63:0] addr;
    int unsigned due;
    int beats_left;
    int log_index;
    logic [511:0] data[$];
    bit bad[$];
  } pending_t;

  pending_t pending[$];
  int unsigned cycle;
  int unsigned min_latency;
  int unsigned max_latency;

  // Build a line qword by qword, since descriptors may start 8 bytes into a 16-byte slot
  function automatic logic [511:0] line_data(input logic [63:0] addr);
    logic [511:0] line;
    for (int q = 0; q < 8; q++) begin
      logic [63:0] qword_addr;
      qword_addr = addr + 64'(8 * q);
      if (host_desc.exists(qword_addr)) begin
        line[q*64+:64] = host_desc[qword_addr][63:0];
      end else if (host_desc.exists(qword_addr - 64'd8)) begin
        line[q*64+:64] = host_desc[qword_addr-64'd8][127:64];
      end else begin
        line[q*64+:64] = qword_addr[3] ? {4'hF, 4'h0, 56'h0} : qword_addr;
      end
    end
    return line;
  endfunction

  initial begin
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      r_valid <= 1'b0;
      if (ar_valid && ar_ready) begin
        pending_t item;
        item.id = ar.id;
        item.addr = ar.addr;
        item.beats_left = int'(ar.len) + 1;
        item.due = cycle + $urandom_range(min_latency, max_latency);
        item.log_index = read_log.size();
        item.data = {};
        item.bad = {};
        for (int line = 0; line <= int'(ar.len); line++) begin
          item.data.push_back(line_data(ar.addr + 64'(64 * line)));
          item.bad.push_back(bad_line.exists(ar.addr + 64'(64 * line)));
        end
        if (ar.len > 63) fail($sformatf("descriptor read of %0d lines", ar.len + 1));
        if (ar.addr[5:0] != 0) fail($sformatf("descriptor read at %h is not line aligned", ar.addr));
        if (7'(ar.addr[11:6]) + 7'(ar.len) > 7'd63) fail("descriptor read crosses a 4 KiB page");
        foreach (pending[i]) begin
          if (pending[i].id == ar.id) fail($sformatf("second descriptor read on ID %0d", ar.id));
        end
        pending.push_back(item);
        line_reads++;
        read_log.push_back('{ar.addr, int'(ar.len) + 1, ar.id, cycle, 0});
        if (!page_reads.exists(ar.addr[63:12])) page_reads[ar.addr[63:12]] = 0;
        page_reads[ar.addr[63:12]]++;
      end
      ar_ready <= ($urandom_range(0, 4) != 0);
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          r_valid <= 1'b1;
          r.id <= pending[i].id;
          r.data <= pending[i].data.pop_front();
          r.resp <= pending[i].bad.pop_front() ? 2'b10 : 2'b00;
          r.last <= (pending[i].beats_left == 1);
          // Send the beats of one read in order, maybe between beats of others
          pending[i].beats_left--;
          pending[i].addr += 64;
          if (pending[i].beats_left == 0) begin
            read_log[pending[i].log_index].done = cycle;
            pending.delete(i);
          end
          break;
        end
      end
    end
  end

  // Check answers against the model, byte range by byte range
  int unsigned run_index;
  int unsigned run_used;

  task automatic fail(input string text);
    mismatches++;
    $display("[%0t] MISMATCH %s", $time, text);
  endtask

  task automatic check_seg(input seg_t got);
    expect_t item;
    if (expected.size() == 0) begin
      fail("segment without a request");
      return;
    end
    item = expected[0];
    segments++;
    if (got.tag != item.req.tag) fail($sformatf("tag %0d, expected %0d", got.tag, item.req.tag));
    if (got.err) begin
      errors_seen++;
      if (item.status == STATUS_SUCCESS) begin
        fail($sformatf("slot %0d meta %0d: error %h where the model walks cleanly", item.req.slot,
                       item.req.is_meta, got.status));
      end else if (got.status != item.status) begin
        fail($sformatf("slot %0d meta %0d: status %h, expected %h", item.req.slot, item.req.is_meta,
                       got.status, item.status));
      end
      if (!got.last) fail("error segment not last");
    end else begin
      run_t run;
      if (run_index >= item.runs.size()) begin
        fail($sformatf("slot %0d: segment past the model's runs", item.req.slot));
        return;
      end
      run = item.runs[run_index];
      if (got.length == 0) fail("empty segment");
      if (got.bucket != run.bucket) fail($sformatf("slot %0d: bucket %0d, expected %0d", item.req.slot,
                                                  got.bucket, run.bucket));
      if (!run.bucket && got.addr !== run.addr + 64'(run_used)) begin
        fail($sformatf("slot %0d: address %h, expected %h", item.req.slot, got.addr,
                       run.addr + 64'(run_used)));
      end
      if (!run.bucket && (got.addr[11:0] + 13'(got.length)) > 13'd4096) fail("segment crosses a page");
      if (run_used + got.length > run.length) fail("segment longer than its descriptor part");
      if (!got.sgl) fail("segment not marked SGL");
      run_used += got.length;
      if (run_used == run.length) begin
        run_index++;
        run_used = 0;
      end
      if (got.last != (run_index == item.runs.size() && item.status == STATUS_SUCCESS)) begin
        fail($sformatf("slot %0d: last %0d at run %0d of %0d", item.req.slot, got.last, run_index,
                       item.runs.size()));
      end
    end
    if (got.last) begin
      if (!got.err && item.status != STATUS_SUCCESS) begin
        fail($sformatf("slot %0d: clean answer, expected status %h", item.req.slot, item.status));
      end
      void'(expected.pop_front());
      run_index = 0;
      run_used = 0;
      answered++;
    end
  endtask

  // Answers taken at random, or none while the output is held
  bit hold_output;
  int unsigned error_cycles[$];

  initial begin
    seg_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (seg_valid && seg_ready) begin
        if (seg.err) error_cycles.push_back(cycle);
        check_seg(seg);
      end
      seg_ready <= !hold_output && ($urandom_range(0, 5) != 0);
    end
  end

  task automatic drain(input string name);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || to_send.size() != 0) && waited < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("%s: %0d answers missing", name, expected.size()));
      expected = {};
      to_send = {};
    end
    $display("[%0t] %s done: %0d answers, %0d segments, %0d errors, %0d line reads", $time, name,
             answered, segments, errors_seen, line_reads);
  endtask

  // Command with a data list and, for PSDT 10b, a metadata list
  function automatic command_t random_command(input int unsigned data_bytes, input int unsigned meta_bytes,
                                              input bit is_read);
    command_t cmd;
    logic [127:0] flat[$];
    cmd.is_read = is_read;
    cmd.psdt = ($urandom_range(0, 1) == 0) ? PSDT_SGL : PSDT_SGL_META;
    random_flat(data_bytes, is_read, flat);
    cmd.data = lay_out(flat, 1'b0);
    if (cmd.psdt == PSDT_SGL_META) begin
      random_flat(meta_bytes, is_read, flat);
      cmd.meta = lay_out(flat, 1'b1);
    end
    return cmd;
  endfunction

  // Requests of one command in pieces, data then metadata of each
  task automatic queue_pieces(input int slot, input int unsigned data_bytes, input int unsigned meta_bytes,
                              input int unsigned pieces);
    int unsigned data_done;
    int unsigned meta_done;
    data_done = 0;
    meta_done = 0;
    for (int piece = 0; piece < pieces; piece++) begin
      int unsigned data_part;
      int unsigned meta_part;
      data_part = (piece == pieces - 1) ? data_bytes - data_done : data_bytes / pieces;
      meta_part = (piece == pieces - 1) ? meta_bytes - meta_done : meta_bytes / pieces;
      if (data_part != 0) queue_request(slot, 1'b0, data_done, data_part);
      if (meta_part != 0 && commands[slot].psdt == PSDT_SGL_META) begin
        queue_request(slot, 1'b1, meta_done, meta_part);
      end
      data_done += data_part;
      meta_done += meta_part;
    end
  endtask

  // List of one segment at a given place, reached from SGL1 or from MPTR
  function automatic list_t one_segment(input logic [127:0] flat[$], input logic [63:0] where,
                                        input bit at_mptr);
    list_t list;
    foreach (flat[i]) host_desc[where+64'(16*i)] = flat[i];
    list.sgl1 = make_desc(SGL_TYPE_LAST, where, 16 * flat.size());
    list.mptr = '0;
    if (at_mptr) begin
      list.mptr = new_area(32) & ~64'hF;
      host_desc[list.mptr] = list.sgl1;
    end
    return list;
  endfunction

  // Segment in a page of its own, at its start or 8 bytes in
  function automatic logic [63:0] segment_page(input bit skew);
    return ((new_area(8192) + 64'hFFF) & ~64'hFFF) + (skew ? 64'd8 : 64'd0);
  endfunction

  // Page-aligned 4 KiB Data Blocks, or 8-byte ones for metadata
  function automatic void block_flat(input int unsigned count, input int unsigned length,
                                     ref logic [127:0] flat[$]);
    logic [63:0] base;
    flat = {};
    base = (new_area(4096 * (count + 1)) + 64'hFFF) & ~64'hFFF;
    for (int i = 0; i < count; i++) begin
      logic [63:0] addr;
      addr = (length >= 4096) ? base + 64'(4096 * i) : new_area(64) + 64'($urandom_range(0, 7) * 8);
      flat.push_back(make_desc(SGL_TYPE_DATA, addr, length));
    end
  endfunction

  // A segment walked once in order is read in one burst per page it touches
  function automatic int unsigned bursts_of(input logic [63:0] where, input int unsigned count);
    logic [63:0] first_page;
    logic [63:0] last_page;
    first_page = where >> 12;
    last_page  = (where + 64'(16 * count) - 64'd1) >> 12;
    return int'(last_page - first_page) + 1;
  endfunction

  function automatic int reads_in(input logic [63:0] where);
    return page_reads.exists(where[63:12]) ? page_reads[where[63:12]] : 0;
  endfunction

  // Check that a list's segment was read once per burst
  task automatic check_bursts(input string name, input logic [63:0] where, input int unsigned count,
                              input int earlier);
    int got;
    int want;
    got  = reads_in(where) - earlier;
    want = int'(bursts_of(where, count));
    $display("[%0t] %s: %0d descriptor reads of its segment, %0d bursts", $time, name, got, want);
    if (got != want) fail($sformatf("%s: %0d descriptor reads, expected %0d", name, got, want));
  endtask

  // Compare the reads of one page since a point in the read log with the expected ones
  read_t want[$];

  function automatic void want_read(input logic [63:0] addr, input int unsigned lines);
    read_t item;
    item.addr  = addr;
    item.lines = lines;
    want.push_back(item);
  endfunction

  task automatic expect_reads(input string name, input logic [63:0] page, input int from);
    read_t found[$];
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].addr[63:12] == page[63:12]) found.push_back(read_log[i]);
    end
    $display("[%0t] %s: %0d descriptor reads in page %h, %0d expected", $time, name, found.size(),
             page[63:12], want.size());
    if (found.size() != want.size()) begin
      fail($sformatf("%s: %0d descriptor reads in page %h, expected %0d", name, found.size(),
                     page[63:12], want.size()));
      want = {};
      return;
    end
    foreach (found[i]) begin
      if (found[i].addr != want[i].addr || found[i].lines != want[i].lines) begin
        fail($sformatf("%s: read %0d of %0d lines at %h, expected %0d lines at %h", name, i,
                       found[i].lines, found[i].addr, want[i].lines, want[i].addr));
      end
    end
    want = {};
  endtask

  // A segment walked once from its first descriptor is read from each line the walk needs to the
  // segment or page end. A read that ends at a page end is followed at once by one of the next
  // page, up to the segment end or to the line before the first line of the read before.
  task automatic expect_walk_reads(input string name, input logic [63:0] where,
                                   input int unsigned count, input int from);
    logic [63:0] last_line;
    logic [63:0] low;
    logic [63:0] high;
    read_t planned[$];
    last_line = (where + 64'(16 * count) - 64'd1) >> 6;
    low = where >> 6;
    planned = {};
    while (low <= last_line) begin
      high = ((low | 64'd63) < last_line) ? (low | 64'd63) : last_line;
      planned.push_back('{low << 6, int'(high - low) + 1, '0, 0, 0});
      if (high[5:0] == 6'd63 && high < last_line && low[5:0] != 6'd0) begin
        logic [63:0] early_high;
        early_high = high + 64'(low[5:0]);
        if (early_high > last_line) early_high = last_line;
        planned.push_back('{(high + 64'd1) << 6, int'(early_high - high), '0, 0, 0});
        high = early_high;
      end
      low = high + 64'd1;
    end
    for (logic [63:0] page = (where >> 12); page <= (last_line >> 6); page++) begin
      foreach (planned[i]) begin
        if (planned[i].addr[63:12] == page) want_read(planned[i].addr, planned[i].lines);
      end
      expect_reads(name, page << 12, from);
    end
  endtask

  // Command with one data list of 256 Data Blocks of 512 bytes in one segment at a given place
  function automatic command_t edge_list(input logic [63:0] where, input bit is_read);
    command_t cmd;
    logic [127:0] flat[$];
    flat = {};
    for (int d = 0; d < 256; d++) flat.push_back(make_desc(SGL_TYPE_DATA, new_area(512), 512));
    cmd.is_read = is_read;
    cmd.psdt = PSDT_SGL;
    cmd.data = one_segment(flat, where, 1'b0);
    cmd.meta = cmd.data;
    return cmd;
  endfunction

  task automatic edge_command(input int slot, input int unsigned offset, input bit is_read,
                              output logic [63:0] where);
    where = ((new_area(3 * 4096) + 64'hFFF) & ~64'hFFF) + 64'(offset);
    broadcast(slot, edge_list(where, is_read));
  endtask

  // Index of the first read of a page since a point in the read log, or -1
  function automatic int read_of(input logic [63:0] page, input int from);
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].addr[63:12] == page[63:12]) return i;
    end
    return -1;
  endfunction

  // Wait for a read of a page to be issued, up to a limit
  task automatic wait_read(input logic [63:0] page, input int from, input int unsigned limit,
                           output int found);
    found = -1;
    for (int unsigned waited = 0; waited < limit && found < 0; waited++) begin
      @(posedge clk);
      for (int i = from; i < read_log.size(); i++) begin
        if (read_log[i].addr[63:12] == page[63:12]) found = i;
      end
    end
  endtask

  // Command with one data list of 4 KiB Data Blocks in one segment at a page start or 8 bytes in
  task automatic page_command(input int slot, input int unsigned count, input bit skew,
                              output logic [63:0] at);
    command_t cmd;
    logic [127:0] flat[$];
    at = segment_page(skew);
    cmd.is_read = 1'b1;
    cmd.psdt = PSDT_SGL;
    block_flat(count, 4096, flat);
    cmd.data = one_segment(flat, at, 1'b0);
    cmd.meta = cmd.data;
    broadcast(slot, cmd);
  endtask

  // Command whose data list, and metadata list for PSDT 10b, are segments of 32 blocks
  typedef struct {
    int slot;
    bit with_meta;
    logic [63:0] data_at;
    logic [63:0] meta_at;
    int data_before;
    int meta_before;
  } held_list_t;

  task automatic block_command(input int slot, input bit with_meta, input bit skew,
                               output held_list_t held);
    command_t cmd;
    logic [127:0] flat[$];
    held.slot = slot;
    held.with_meta = with_meta;
    held.data_at = segment_page(skew);
    held.meta_at = segment_page(!skew);
    cmd.is_read = 1'b1;
    cmd.psdt = with_meta ? PSDT_SGL_META : PSDT_SGL;
    block_flat(32, 4096, flat);
    cmd.data = one_segment(flat, held.data_at, 1'b0);
    cmd.meta = cmd.data;
    if (with_meta) begin
      block_flat(32, 8, flat);
      cmd.meta = one_segment(flat, held.meta_at, 1'b1);
    end
    broadcast(slot, cmd);
    held.data_before = reads_in(held.data_at);
    held.meta_before = reads_in(held.meta_at);
  endtask

  // Break one descriptor of a list in one of the ways the checks name
  function automatic void corrupt(input int slot, input int kind);
    command_t cmd;
    logic [63:0] addr;
    logic [63:0] keys[$];
    cmd = commands[slot];
    case (kind)
      0: cmd.data.sgl1[127:120] = 8'h40;
      1: cmd.data.sgl1[123:120] = SGL_SUBTYPE_OFFSET;
      2: cmd.data.sgl1[95:64] = 32'h1;
      3: cmd.data.sgl1 = make_desc(SGL_TYPE_BUCKET, 64'h0, 1 << 20);
      4: cmd.data.sgl1 = make_desc(SGL_TYPE_DATA, new_area(64), 16);
      5: cmd.data.sgl1[3:0] = 4'h4;
      default: begin
        if (cmd.data.sgl1[127:124] == SGL_TYPE_SEGMENT || cmd.data.sgl1[127:124] == SGL_TYPE_LAST) begin
          addr = cmd.data.sgl1[63:0];
          if (kind == 6) bad_line[{addr[63:6], 6'b0}] = 1'b1;
          else if (kind == 7) host_desc[addr] = make_desc(SGL_TYPE_LAST, new_area(64) & ~64'hF, 32);
          else if (host_desc.exists(addr)) host_desc[addr][127:124] = 4'h7;
        end
      end
    endcase
    commands[slot] = cmd;
  endfunction

  initial begin
    int slot;
    if (!$value$plusargs("seed=%d", slot)) slot = 1;
    void'($urandom(slot));
    rst_n = 1'b0;
    ctx_valid = 1'b0;
    ctx = '0;
    mismatches = 0;
    min_latency = 2;
    max_latency = MAX_LATENCY;
    hold_output = 1'b0;
    next_free = 64'h1_0000_0000;
    for (int i = 0; i < CFG.num_ns; i++) ns_cfg[i] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("[%0t] one Data Block in SGL1, whole and in pieces", $time);
    for (int i = 0; i < 8; i++) begin
      command_t cmd;
      cmd.is_read = (i % 2 == 0);
      cmd.psdt = PSDT_SGL;
      cmd.data.sgl1 = make_desc(SGL_TYPE_DATA, new_area(20000) + 64'(i * 7), 4096 * (i + 1));
      cmd.data.mptr = '0;
      cmd.meta = cmd.data;
      broadcast(i, cmd);
      queue_pieces(i, 4096 * (i + 1), 0, (i % 3) + 1);
    end
    drain("SGL1 data block");

    $display("[%0t] chained segments, 8-byte blocks, bit buckets, metadata SGL", $time);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 24; i++) begin
        int slot_index;
        int unsigned data_bytes;
        slot_index = 32 + round * 24 + i;
        data_bytes = 512 * $urandom_range(1, 64);
        broadcast(slot_index, random_command(data_bytes, data_bytes / 64, $urandom_range(0, 1)));
        queue_pieces(slot_index, data_bytes, data_bytes / 64, $urandom_range(1, 4));
      end
      drain($sformatf("random lists, round %0d", round));
    end

    $display("[%0t] a later piece asked first restarts from SGL1", $time);
    for (int i = 0; i < 8; i++) begin
      broadcast(300 + i, random_command(8192, 128, 1'b1));
      queue_request(300 + i, 1'b0, 4096, 4096);
      queue_request(300 + i, 1'b0, 0, 4096);
      queue_request(300 + i, 1'b0, 2048, 100);
    end
    drain("restart");

    // Segments that start at byte 38h of the line before a pointer at byte 78h, so that both
    // straddle a line boundary and the segment lies outside the lines read for the pointer
    $display("[%0t] segment in the line before the pointer's lines", $time);
    for (int i = 0; i < 12; i++) begin
      command_t cmd;
      logic [63:0] page;
      int unsigned count;
      int unsigned meta_bytes;
      int slot_index;
      slot_index = 420 + i;
      page = (new_area(8192) + 64'hFFF) & ~64'hFFF;
      cmd.is_read = 1'b1;
      if (i % 3 == 1) begin
        // Data list: SGL1 is a Segment of one Last Segment descriptor at 78h
        host_desc[page+64'h38] = make_desc(SGL_TYPE_DATA, new_area(600) + 64'(i * 8), 512);
        host_desc[page+64'h78] = make_desc(SGL_TYPE_LAST, page + 64'h38, 16);
        cmd.psdt = PSDT_SGL;
        cmd.data.sgl1 = make_desc(SGL_TYPE_SEGMENT, page + 64'h78, 16);
        cmd.data.mptr = '0;
        cmd.meta = cmd.data;
        broadcast(slot_index, cmd);
        queue_pieces(slot_index, 512, 0, 1);
      end else begin
        // Metadata list: MPTR holds a Last Segment descriptor at 78h
        count = (i % 3 == 2) ? 2 : 1;
        meta_bytes = 0;
        for (int d = 0; d < count; d++) begin
          int unsigned length;
          length = (count == 1) ? 8 : 56;
          host_desc[page+64'h38+64'(16*d)] = make_desc(
              SGL_TYPE_DATA, new_area(length + 64) + 64'($urandom_range(0, 63)), length);
          meta_bytes += length;
        end
        host_desc[page+64'h78] = make_desc(SGL_TYPE_LAST, page + 64'h38, 16 * count);
        cmd.psdt = PSDT_SGL_META;
        cmd.data.sgl1 = make_desc(SGL_TYPE_DATA, new_area(8192), 64 * meta_bytes);
        cmd.data.mptr = '0;
        cmd.meta.sgl1 = host_desc[page+64'h78];
        cmd.meta.mptr = page + 64'h78;
        broadcast(slot_index, cmd);
        queue_pieces(slot_index, 64 * meta_bytes, meta_bytes, count);
      end
    end
    drain("line before");

    $display("[%0t] descriptor errors in check order", $time);
    for (int i = 0; i < 40; i++) begin
      int slot_index;
      slot_index = 350 + i;
      broadcast(slot_index, random_command(4096, 64, i % 3 != 0));
      corrupt(slot_index, i % 9);
      broadcast(slot_index, commands[slot_index]);
      queue_pieces(slot_index, 4096, 64, 2);
    end
    drain("errors");

    $display("[%0t] lists shorter than the transfer", $time);
    for (int i = 0; i < 8; i++) begin
      command_t cmd;
      cmd = random_command(2048, 64, 1'b1);
      broadcast(400 + i, cmd);
      queue_pieces(400 + i, 8192 * 4, 64 * 16, 3);
    end
    drain("short lists");

    $display("[%0t] pieces of four lists in turn, one context each", $time);
    begin
      held_list_t lists[3];
      for (int i = 0; i < 3; i++) block_command(440 + i, i == 0, i == 2, lists[i]);
      for (int piece = 0; piece < 32; piece++) begin
        for (int i = 0; i < 3; i++) begin
          queue_request(lists[i].slot, 1'b0, 4096 * piece, 4096);
          if (lists[i].with_meta) queue_request(lists[i].slot, 1'b1, 8 * piece, 8);
        end
      end
      drain("four lists");
      for (int i = 0; i < 3; i++) begin
        string name;
        name = $sformatf("slot %0d", lists[i].slot);
        check_bursts({name, " data"}, lists[i].data_at, 32, lists[i].data_before);
        if (lists[i].with_meta) begin
          check_bursts({name, " metadata"}, lists[i].meta_at, 32, lists[i].meta_before);
        end
      end
    end

    $display("[%0t] pieces of six lists in turn, more than the contexts", $time);
    begin
      held_list_t lists[3];
      for (int i = 0; i < 3; i++) block_command(443 + i, 1'b1, i == 1, lists[i]);
      for (int piece = 0; piece < 16; piece++) begin
        for (int i = 0; i < 3; i++) begin
          queue_request(lists[i].slot, 1'b1, 16 * piece, 16);
          queue_request(lists[i].slot, 1'b0, 8192 * piece, 8192);
        end
      end
      drain("six lists");
    end

    $display("[%0t] pieces asked for one at a time go on in their parked contexts", $time);
    begin
      held_list_t lists[2];
      command_t cmd;
      logic [127:0] flat[$];
      int earlier;
      block_command(446, 1'b0, 1'b1, lists[0]);
      block_command(447, 1'b1, 1'b0, lists[1]);
      for (int piece = 0; piece < 16; piece++) begin
        queue_request(446, 1'b0, 4096 * piece, 4096);
        drain($sformatf("slot 446 piece %0d", piece));
        queue_request(447, 1'b1, 8 * piece, 8);
        drain($sformatf("slot 447 piece %0d", piece));
      end
      check_bursts("slot 446 data, first half", lists[0].data_at, 16, lists[0].data_before);
      check_bursts("slot 447 metadata, first half", lists[1].meta_at, 16, lists[1].meta_before);

      // Give slot 446 a new command whose list lies where the old one did, and ask first for
      // the piece at which the old list stopped
      $display("[%0t] a new command in the slot ends the parked list", $time);
      earlier = reads_in(lists[0].data_at);
      block_flat(32, 4096, flat);
      cmd.is_read = 1'b0;
      cmd.psdt = PSDT_SGL;
      cmd.data = one_segment(flat, lists[0].data_at, 1'b0);
      cmd.meta = cmd.data;
      broadcast(446, cmd);
      queue_request(446, 1'b0, 4096 * 16, 4096);
      queue_request(446, 1'b0, 4096 * 17, 4096 * 15);
      drain("slot 446 after a new command");
      if (reads_in(lists[0].data_at) == earlier) fail("slot 446: new list walked without a read");
    end

    $display("[%0t] a descriptor that crosses a page, with an error on either side", $time);
    for (int i = 0; i < 8; i++) begin
      command_t cmd;
      logic [127:0] flat[$];
      logic [63:0] page;
      int slot_index;
      slot_index = 460 + i;
      page = (new_area(3 * 4096) + 64'hFFF) & ~64'hFFF;
      flat = {};
      for (int d = 0; d < 256; d++) flat.push_back(make_desc(SGL_TYPE_DATA, new_area(512), 512));
      cmd.is_read = 1'b1;
      cmd.psdt = PSDT_SGL;
      cmd.data = one_segment(flat, page + 64'hFF8, 1'b0);
      cmd.meta = cmd.data;
      // Fail the lower half's line, the upper half's line, or the line that the next page's burst
      // writes to the lower half's entry
      case (i % 4)
        0: bad_line[page+64'hFC0] = 1'b1;
        1: bad_line[page+64'h1000] = 1'b1;
        2: bad_line[page+64'h1FC0] = 1'b1;
        default: ;
      endcase
      broadcast(slot_index, cmd);
      if (i < 4) queue_pieces(slot_index, 512 * 256, 0, 16);
      else queue_request(slot_index, 1'b0, 0, 512 * 8);
    end
    drain("page crossing");

    $display("[%0t] one-line bursts taken at once", $time);
    for (int i = 0; i < 24; i++) begin
      command_t cmd;
      logic [127:0] flat[$];
      logic [63:0] page;
      int unsigned length;
      length = 1024 + 64 * i;
      page = (new_area(8192) + 64'hFFF) & ~64'hFFF;
      flat = {make_desc(SGL_TYPE_DATA, new_area(4096) + 64'(8 * i), length)};
      cmd.is_read = (i % 2 == 0);
      cmd.psdt = PSDT_SGL;
      cmd.data = one_segment(flat, page + 64'h50, 1'b0);
      cmd.meta = cmd.data;
      broadcast(470 + i, cmd);
      queue_pieces(470 + i, length, 0, 1);
    end
    drain("one-line bursts");

    // Evict the list by walking four others one after another, each into the context used
    // least recently. With the segment 8 bytes into its page, descriptor 15 crosses the last
    // line of the four-line read, so the next read starts at the line after it.
    for (int skew = 0; skew < 2; skew++) begin
      logic [63:0] at;
      logic [63:0] page;
      logic [63:0] other_at;
      int base;
      int from;
      base = 500 + 5 * skew;
      $display("[%0t] a list retaken from the cursor table reads four lines first, skew %0d", $time,
               skew);
      page_command(base, 64, skew, at);
      page = at & ~64'h3F;
      for (int i = 1; i < 5; i++) page_command(base + i, 64, 1'b0, other_at);
      from = read_log.size();
      queue_request(base, 1'b0, 0, 4096);
      drain("retake, first piece");
      want_read(page, skew ? 17 : 16);
      expect_reads("first piece after a cursor miss", page, from);

      for (int i = 1; i < 5; i++) begin
        queue_request(base + i, 1'b0, 0, 4096);
        drain($sformatf("retake, slot %0d", base + i));
      end
      from = read_log.size();
      queue_request(base, 1'b0, 4096, 59 * 4096);
      drain("retake, second piece");
      want_read(page, 4);
      want_read(page + 64'h100, skew ? 13 : 12);
      expect_reads("piece retaken from the cursor table", page, from);

      for (int i = 1; i < 5; i++) begin
        queue_request(base + i, 1'b0, 4096, 4096);
        drain($sformatf("retake, slot %0d", base + i));
      end
      from = read_log.size();
      queue_request(base, 1'b0, 60 * 4096, 4 * 4096);
      drain("retake at the segment end");
      want_read(page + 64'h3C0, skew ? 2 : 1);
      expect_reads("piece retaken at the segment end", page, from);

      from = read_log.size();
      queue_request(base, 1'b0, 0, 4096);
      drain("restart");
      want_read(page, 4);
      expect_reads("piece restarted from SGL1", page, from);
    end

    $display("[%0t] segments of 64 lines and more", $time);
    begin
      logic [63:0] where[4];
      int unsigned count[4];
      int from;
      from = read_log.size();
      for (int i = 0; i < 4; i++) begin
        command_t cmd;
        logic [127:0] flat[$];
        count[i] = (i < 2) ? 512 : 300;
        where[i] = ((new_area(4 * 4096) + 64'hFFF) & ~64'hFFF) + ((i % 2 == 0) ? 64'h0 : 64'h408);
        if (i == 2) where[i] += 64'h400;
        block_flat(count[i], 64, flat);
        cmd.is_read = 1'b1;
        cmd.psdt = PSDT_SGL;
        cmd.data = one_segment(flat, where[i], 1'b0);
        cmd.meta = cmd.data;
        broadcast(200 + i, cmd);
        queue_pieces(200 + i, 64 * count[i], 0, 4);
      end
      drain("long segments");
      for (int i = 0; i < 4; i++) begin
        expect_walk_reads($sformatf("slot %0d", 200 + i), where[i], count[i], from);
      end
    end

    // Hold the output so that the walk stops in the first page, which a context that reads only
    // what the walk needs would not leave
    $display("[%0t] next page read at once when a burst ends at a page end", $time);
    begin
      int unsigned offsets[3] = '{'hF00, 'hFC0, 'hFC8};
      for (int i = 0; i < 3; i++) begin
        logic [63:0] where;
        int from;
        int found;
        string name;
        name = $sformatf("segment at %0h", offsets[i]);
        edge_command(8 + i, offsets[i], i != 1, where);
        from = read_log.size();
        hold_output = 1'b1;
        queue_pieces(8 + i, 512 * 256, 0, 2);
        wait_read((where | 64'hFFF) + 64'd1, from, 4000, found);
        if (found < 0) fail($sformatf("%s: no read of the next page while the output is held", name));
        hold_output = 1'b0;
        drain(name);
        expect_walk_reads(name, where, 256, from);
      end
    end

    // Slow the host so that the next page's read is still in flight when the walk ends
    min_latency = 300;
    max_latency = 300;

    $display("[%0t] a failure with the next page's read in flight or answered with an error", $time);
    for (int i = 0; i < 2; i++) begin
      logic [63:0] where;
      logic [63:0] next_page;
      int from;
      int errors_from;
      int early;
      string name;
      name = (i == 0) ? "Segment descriptor in the first page" : "error response on the next page";
      where = ((new_area(3 * 4096) + 64'hFFF) & ~64'hFFF) + 64'hF00;
      next_page = (where | 64'hFFF) + 64'd1;
      commands[11 + i] = edge_list(where, 1'b1);
      if (i == 0) host_desc[where+64'h50] = make_desc(SGL_TYPE_SEGMENT, new_area(64) & ~64'hF, 32);
      else bad_line[next_page+64'h80] = 1'b1;
      broadcast(11 + i, commands[11 + i]);
      from = read_log.size();
      errors_from = error_cycles.size();
      queue_pieces(11 + i, 512 * 256, 0, 2);
      drain(name);
      early = read_of(next_page, from);
      if (early < 0) begin
        fail($sformatf("%s: no read of the next page", name));
      end else if (error_cycles.size() <= errors_from) begin
        fail($sformatf("%s: no request failed", name));
      end else if (i == 0 && read_log[early].done <= error_cycles[errors_from]) begin
        fail($sformatf("%s: the next page's read ended at cycle %0d, before the failure at %0d", name,
                       read_log[early].done, error_cycles[errors_from]));
      end
    end

    $display("[%0t] a piece that ends with the next page's read in flight", $time);
    for (int i = 0; i < 3; i++) begin
      logic [63:0] where;
      logic [63:0] next_page;
      int from;
      int early;
      string name;
      name = (i == 0) ? "go on" : (i == 1) ? "walk again from SGL1" : "new command in the slot";
      edge_command(14 + i, 'hF00, 1'b1, where);
      next_page = (where | 64'hFFF) + 64'd1;
      from = read_log.size();
      queue_request(14 + i, 1'b0, 0, 4096);
      drain({name, ", first piece"});
      early = read_of(next_page, from);
      if (early < 0 || read_log[early].done != 0) begin
        fail($sformatf("%s: the next page's read is not in flight when the first piece ends", name));
      end
      case (i)
        0: queue_request(14 + i, 1'b0, 4096, 512 * 256 - 4096);
        1: queue_request(14 + i, 1'b0, 0, 4096);
        default: begin
          // Place the new list over the lines of the dropped read, so that a walk that took them
          // would answer from the old list
          broadcast(14 + i, edge_list(next_page, 1'b1));
          queue_pieces(14 + i, 512 * 256, 0, 2);
        end
      endcase
      drain(name);

      // Expect a walk from SGL1 to read the first page again and then four lines of the next, and
      // the new list to be read in one burst of its own
      want_read(where, 4);
      if (i == 1) want_read(where, 4);
      expect_reads(name, where, from);
      want_read(next_page, 60);
      if (i == 1) want_read(next_page, 4);
      if (i == 2) want_read(next_page, 64);
      expect_reads(name, next_page, from);
    end
    min_latency = 2;
    max_latency = MAX_LATENCY;

    if (mismatches == 0 && errors_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d mismatches, %0d errors seen)", mismatches, errors_seen);
    end
    $finish;
  end

  initial begin
    #(2 * TIMEOUT_CYCLES * 20);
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
