// Host memory model

module fxn_tb_host_mem
  import fxn_tb_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic [    5:0] awid,
    input  logic [   63:0] awaddr,
    input  logic [    7:0] awlen,
    input  logic [    2:0] awsize,
    input  logic [    1:0] awburst,
    input  logic           awvalid,
    output logic           awready,
    input  logic [  511:0] wdata,
    input  logic [   63:0] wstrb,
    input  logic           wlast,
    input  logic           wvalid,
    output logic           wready,
    output logic [    5:0] bid,
    output logic [    1:0] bresp,
    output logic           bvalid,
    input  logic           bready,
    input  logic [    5:0] arid,
    input  logic [   63:0] araddr,
    input  logic [    7:0] arlen,
    input  logic [    2:0] arsize,
    input  logic [    1:0] arburst,
    input  logic           arvalid,
    output logic           arready,
    output logic [    5:0] rid,
    output logic [  511:0] rdata,
    output logic [    1:0] rresp,
    output logic           rlast,
    output logic           rvalid,
    input  logic           rready
);

  // Environment of the instance, which a bench of several instances sets for each one
  fxn_tb_env env = fxn_tb_pkg::env;

  localparam int IdCount = 64;

  // Outstanding reads, one queue per ID
  addr_t read_addr[IdCount][$];
  int read_len[IdCount][$];
  longint unsigned read_ready_at[IdCount][$];
  bit [63:0] read_error_beats[IdCount][$];
  int read_fetch_key[IdCount][$];
  int read_beat[IdCount];
  int current_id;
  int reads_open;

  // Outstanding writes in issue order
  addr_t write_addr[$];
  int write_len[$];
  int write_owner[$];
  int write_pending_owners[$][$];
  int write_beats_seen;
  bit write_error;
  bit [511:0] write_data[$];
  bit [63:0] write_strobe[$];
  addr_t response_addr[$];
  int response_len[$];
  bit [1:0] response_code[$];
  longint unsigned response_ready_at[$];
  int response_pending[$][$];
  int response_owner[$];
  bit [511:0] response_data[$][$];
  bit [63:0] response_strobe[$][$];

  // Counters for the data port figures
  longint unsigned read_beats;
  longint unsigned write_beats;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic bit is_cq_address(addr_t address, output int cqid, output int unsigned index);
    for (int q = 0; q < QueueCount; q++) begin
      fxn_tb_cq cq = env.cqs[q];
      if (cq.exists && address >= cq.base && address < cq.base + 16 * cq.entries) begin
        cqid = q;
        index = (address - cq.base) / 16;
        return 1;
      end
    end
    return 0;
  endfunction

  // Any CQ overlapping an address span
  function automatic bit touches_cq(addr_t first, addr_t last_excl);
    for (int q = 0; q < QueueCount; q++) begin
      fxn_tb_cq cq = env.cqs[q];
      if (cq.exists && first < cq.base + 16 * cq.entries && cq.base < last_excl) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_sq_address(addr_t address);
    for (int q = 0; q < QueueCount; q++) begin
      fxn_tb_sq sq = env.sqs[q];
      if (sq.exists && address >= sq.base && address < sq.base + 64 * sq.entries) return 1;
    end
    return 0;
  endfunction

  // SQ entry that an address falls in, as the key of the fetch counts, or -1
  function automatic int sq_entry_key(addr_t address);
    for (int q = 0; q < QueueCount; q++) begin
      fxn_tb_sq sq = env.sqs[q];
      if (sq.exists && address >= sq.base && address < sq.base + 64 * sq.entries)
        return env.fetch_key(q, (address - sq.base) / 64);
    end
    return -1;
  endfunction

  function automatic int owner_of(addr_t address);
    foreach (env.allowed_writes[i])
    if (env.allowed_writes[i].low <= address && address < env.allowed_writes[i].high)
      return env.allowed_writes[i].owner;
    return -1;
  endfunction

  // One open range over every beat of a read
  function automatic bit read_covered(addr_t first, addr_t last_excl);
    foreach (env.allowed_reads[i])
    if (env.allowed_reads[i].low < first + 64 && last_excl - 64 < env.allowed_reads[i].high) return 1;
    return 0;
  endfunction

  // Check one read request
  function automatic void check_read(int id, addr_t address, int len);
    addr_t first = address & ~addr_t'(63);
    addr_t last_excl = first + 64 * (len + 1);
    if (read_addr[id].size() != 0)
      env.fail($sformatf("host read ID %0d issued while one with that ID is outstanding", id));
    if ((address & ~(PageBytes - 1)) != ((last_excl - 1) & ~(PageBytes - 1)))
      env.fail($sformatf("host read %0h length %0d crosses a 4 KiB boundary", address, len + 1));
    if (is_sq_address(address)) begin
      if (id >= 16) env.fail($sformatf("SQ fetch at %0h uses ID %0d", address, id));
      check_fetch(address, len);
    end else if (id < 16) env.fail($sformatf("read at %0h outside every SQ uses ID %0d", address, id));
    if (id >= 20 && id < 24 && (len > 63 || address[5:0] != 0))
      env.fail($sformatf("SGL descriptor read at %0h with ID %0d is not 1 to 64 whole 64-byte lines",
                         address, id));
    if (env.check_host_access && !is_sq_address(address) && !read_covered(first, last_excl)) begin
      for (addr_t beat = first; beat < last_excl; beat += 64) begin
        bit found = 0;
        foreach (env.allowed_reads[i])
        if (env.allowed_reads[i].low < beat + 64 && beat < env.allowed_reads[i].high) begin
          found = 1;
          break;
        end
        if (!found) begin
          env.fail($sformatf("host read of %0h (ID %0d, %0d beats) outside every open transfer",
                             beat, id, len + 1));
          break;
        end
      end
    end
  endfunction

  // A fetch reads at most 8 entries of one SQ and stops at the rung tail
  function automatic void check_fetch(addr_t address, int len);
    for (int q = 0; q < QueueCount; q++) begin
      fxn_tb_sq sq = env.sqs[q];
      if (sq.exists && address >= sq.base && address < sq.base + 64 * sq.entries) begin
        int unsigned first = (address - sq.base) / 64;
        if (address[5:0] != 0) env.fail($sformatf("SQ %0d fetch at %0h is not entry aligned", q, address));
        if (len + 1 > env.fetch_limit)
          env.fail($sformatf("SQ %0d fetch of %0d entries, at most %0d allowed", q, len + 1,
                             env.fetch_limit));
        if (first + len >= sq.entries)
          env.fail($sformatf("SQ %0d fetch of entries %0d to %0d runs past the queue end", q, first,
                             first + len));
        for (int unsigned k = first; k <= first + len; k++)
        if (k == sq.tail_rung)
          env.fail($sformatf("SQ %0d fetch of entries %0d to %0d reads the tail entry %0d", q, first,
                             first + len, sq.tail_rung));
        return;
      end
    end
  endfunction

  // Check one write request
  function automatic void check_write(int id, addr_t address, int len);
    addr_t last_excl = (address & ~addr_t'(63)) + 64 * (len + 1);
    if (id != 0) env.fail($sformatf("host write %0h uses ID %0d", address, id));
    if ((address & ~(PageBytes - 1)) != ((last_excl - 1) & ~(PageBytes - 1)))
      env.fail($sformatf("host write %0h length %0d crosses a 4 KiB boundary", address, len + 1));
  endfunction

  // Check and store one write beat
  function automatic void take_beat(logic [511:0] data, logic [63:0] strobe, logic last);
    addr_t base = (write_addr[0] & ~addr_t'(63)) + 64 * write_beats_seen;
    int cqid;
    int unsigned index;
    bit is_cq = is_cq_address(base, cqid, index);
    bit covered = 0;
    bit [63:0] cleared = ~strobe;
    // Count an unknown strobe bit as set, as a test of each bit against zero does
    bit [63:0] taken = ~cleared;
    if (strobe == 0) env.fail($sformatf("host write beat at %0h has no strobe set", base));
    if (write_beats_seen == 0 && (strobe & ((64'd1 << write_addr[0][5:0]) - 1)) != 0)
      env.fail($sformatf("host write %0h strobes bytes below its start", write_addr[0]));
    if (last != (write_beats_seen == write_len[0]))
      env.fail($sformatf("host write %0h: WLAST %0d on beat %0d of %0d", write_addr[0], last,
                         write_beats_seen, write_len[0] + 1));

    // Try the whole strobed span against one range first
    if (!is_cq && env.check_host_access && taken != 0) begin
      int low = 0;
      int high = 63;
      while (!taken[low]) low++;
      while (!taken[high]) high--;
      covered = env.in_ranges(env.allowed_writes, base + low, base + high + 1);
    end

    if (!is_cq && env.check_host_access && !covered)
      for (int i = 0; i < 64; i++) begin
        if (taken[i] && !env.in_ranges(env.allowed_writes, base + i, base + i + 1)) begin
          env.fail($sformatf("host write of byte %0h outside every open Read transfer", base + i));
          break;
        end
      end

    // Keep the beat whole until the response
    write_data.push_back(data);
    write_strobe.push_back(taken);
    write_beats_seen++;
    write_beats++;
  endfunction

  // Deliver completions and count interrupts once a write response is given
  function automatic void deliver(int burst_len, addr_t address, bit [1:0] code, int pending[$],
                                  bit [511:0] data[$], bit [63:0] strobe[$]);
    addr_t line = address & ~addr_t'(63);
    int cqid;
    int unsigned index;
    if (code == RespOkay)
      foreach (data[b])
      for (int i = 0; i < 64; i++) if (strobe[b][i]) env.host_mem[line+64*b+i] = data[b][8*i+:8];
    if (!touches_cq(address & ~addr_t'(15), line + 64 * (burst_len + 1))) return;
    for (addr_t entry = address & ~addr_t'(15); entry < line + 64 * (burst_len + 1); entry += 16) begin
      int beat = (entry - line) / 64;
      int first = (entry - line) % 64;
      bit [31:0] dw[4];
      int cmd_id;
      if (!is_cq_address(entry, cqid, index)) continue;
      if (strobe[beat][first+:16] != 16'hFFFF) continue;
      for (int d = 0; d < 4; d++) dw[d] = data[beat][8*(first+4*d)+:32];
      if (code != RespOkay) begin
        env.completion_lost(cqid, index, dw);
        continue;
      end
      cmd_id = env.completion_arrived(cqid, index, dw);
      foreach (pending[p])
      if (cmd_id >= 0 && pending[p] == cmd_id)
        env.fail($sformatf("CQ %0d entry %0d was issued before a data write of its command had its response",
                           cqid, index));
      if (env.cqs[cqid].interrupts) env.msix_covered[env.cqs[cqid].vector].push_back(env.cycle);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      arready <= 0;
      bvalid <= 0;
      rvalid <= 0;
      rlast <= 0;
      bid <= 0;
      bresp <= 0;
      rid <= 0;
      rresp <= 0;
      rdata <= 0;
      for (int i = 0; i < IdCount; i++) begin
        read_addr[i].delete();
        read_len[i].delete();
        read_ready_at[i].delete();
        read_error_beats[i].delete();
        read_fetch_key[i].delete();
        read_beat[i] = 0;
      end
      reads_open = 0;
      env.fetch_pending.delete();
      write_addr.delete();
      write_len.delete();
      write_owner.delete();
      write_pending_owners.delete();
      write_beats_seen = 0;
      write_data.delete();
      write_strobe.delete();
      response_addr.delete();
      response_len.delete();
      response_code.delete();
      response_ready_at.delete();
      response_pending.delete();
      response_owner.delete();
      response_data.delete();
      response_strobe.delete();
    end else begin
      // Accept a read request
      if (arvalid && arready) begin
        automatic bit [63:0] error_beats = 0;
        automatic int id = arid;
        automatic int fetch_key = sq_entry_key(araddr & ~addr_t'(63));
        check_read(id, araddr, arlen);
        for (int b = 0; b <= arlen; b++) begin
          automatic addr_t beat = (araddr & ~addr_t'(63)) + 64 * b;
          if (env.take_error(env.host_read_errors, beat, beat + 64)) error_beats[b] = 1;
        end
        if (fetch_key >= 0) for (int b = 0; b <= arlen; b++) env.fetch_pending[fetch_key+b]++;
        read_fetch_key[id].push_back(fetch_key);
        read_addr[id].push_back(araddr);
        reads_open++;
        read_len[id].push_back(arlen);
        // Draw the extra latency only when asked, so that other runs keep their random sequence
        read_ready_at[id].push_back(env.cycle + env.host_read_latency +
                                    ((env.host_read_jitter > 0) ? $urandom_range(0, env.host_read_jitter) : 0));
        read_error_beats[id].push_back(error_beats);
      end

      // Send a read beat, picking a ready ID at random
      if (rvalid && rready) begin
        read_beats++;
        read_beat[current_id]++;
        if (rlast) begin
          read_addr[current_id].pop_front();
          reads_open--;
          read_len[current_id].pop_front();
          read_ready_at[current_id].pop_front();
          read_error_beats[current_id].pop_front();
          void'(read_fetch_key[current_id].pop_front());
          read_beat[current_id] = 0;
        end
      end
      if (!rvalid || rready) begin
        automatic int ready_ids[$];
        rvalid <= 0;
        if (reads_open > 0)
          for (int i = 0; i < IdCount; i++)
          if (read_addr[i].size() > 0 && read_ready_at[i][0] <= env.cycle) ready_ids.push_back(i);
        if (ready_ids.size() > 0 && chance(env.host_ready_percent)) begin
          automatic int id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
          automatic addr_t beat = (read_addr[id][0] & ~addr_t'(63)) + 64 * read_beat[id];
          automatic logic [511:0] data;
          automatic int key = read_fetch_key[id][0];
          for (int i = 0; i < 64; i++) data[8*i+:8] = env.host_byte(beat + i);
          if (key >= 0) env.fetch_pending[key+read_beat[id]]--;
          current_id <= id;
          rid <= id;
          rdata <= data;
          rresp <= read_error_beats[id][0][read_beat[id]] ? RespSlverr : RespOkay;
          rlast <= read_beat[id] == read_len[id][0];
          rvalid <= 1;
        end
      end

      // Accept a write request
      if (awvalid && awready) begin
        automatic int pending[$];
        check_write(awid, awaddr, awlen);
        foreach (write_owner[i]) pending.push_back(write_owner[i]);
        foreach (response_owner[i]) pending.push_back(response_owner[i]);
        write_addr.push_back(awaddr);
        write_len.push_back(awlen);
        write_owner.push_back(owner_of(awaddr));
        write_pending_owners.push_back(pending);
      end

      // Accept write data, in request order
      if (wvalid && wready) begin
        if (write_addr.size() == 0) env.fail("host write data arrived before its address");
        else begin
          take_beat(wdata, wstrb, wlast);
          if (write_beats_seen > write_len[0]) begin
            automatic addr_t address = write_addr[0];
            automatic addr_t last_excl = (address & ~addr_t'(63)) + 64 * (write_len[0] + 1);
            response_owner.push_back(write_owner[0]);
            response_addr.push_back(address);
            response_len.push_back(write_len[0]);
            response_code.push_back(env.take_error(env.host_write_errors, address, last_excl) ?
                                        RespSlverr : RespOkay);
            response_ready_at.push_back(env.cycle + env.host_write_latency);
            response_data.push_back(write_data);
            response_strobe.push_back(write_strobe);
            response_pending.push_back(write_pending_owners[0]);
            write_data.delete();
            write_strobe.delete();
            write_addr.pop_front();
            write_len.pop_front();
            write_owner.pop_front();
            write_pending_owners.pop_front();
            write_beats_seen = 0;
          end
        end
      end

      // Return write responses in order
      if (bvalid && bready) begin
        deliver(response_len[0], response_addr[0], response_code[0], response_pending[0],
                response_data[0], response_strobe[0]);
        response_addr.pop_front();
        response_len.pop_front();
        response_code.pop_front();
        response_ready_at.pop_front();
        response_data.pop_front();
        response_strobe.pop_front();
        response_pending.pop_front();
        response_owner.pop_front();
      end
      if (!bvalid || bready) begin
        bvalid <= 0;
        if (response_addr.size() > 0 && response_ready_at[0] <= env.cycle) begin
          bvalid <= 1;
          bid <= 0;
          bresp <= response_code[0];
        end
      end

      // Draw ready signals
      arready <= chance(env.host_ready_percent);
      awready <= chance(env.host_ready_percent);
      wready <= chance(env.host_ready_percent);
    end
  end

  // Watch for long read response stalls
  int read_stall;
  always @(posedge clk) begin
    if (rvalid && !rready) read_stall++;
    else read_stall = 0;
    if (read_stall == 256) env.fail("m_axi_rready held low for 256 cycles with read data waiting");
  end

`ifndef SYNTHESIS
  // Request rules
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arsize == 3'd6 && arburst == 2'b01)
  else env.fail("host read with AxSIZE other than 6 or a burst other than INCR");
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == 3'd6 && awburst == 2'b01)
  else env.fail("host write with AxSIZE other than 6 or a burst other than INCR");
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd63)
  else env.fail($sformatf("host read with ARLEN %0d", arlen));
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen <= 8'd63)
  else env.fail($sformatf("host write with AWLEN %0d", awlen));
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == 0)
  else env.fail($sformatf("host write with AWID %0d", awid));

  // Requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else env.fail("host read request changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen}
  ))
  else env.fail("host write request changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else env.fail("host write data changed before it was accepted");

  // Nothing moves in reset
  assert property (@(posedge clk) reset_checks && !rst_n |-> !arvalid && !awvalid && !wvalid)
  else env.fail("host request valid while in reset");
`endif

endmodule
