// Rate limit and isolation tests

  // Cycle budget of a test of this file
  function automatic bit budget_rate(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "soft_share_bytes", "soft_share_commands": budget = 600000;
      "victim_read_flood", "victim_read_flood_caps", "victim_write_flood": budget = 1500000;
      "victim_zeroes_flood": budget = 1500000;
      "zeroes_pract_turns": budget = 400000;
      "hard_caw": budget = 1200000;
      "caw_acwu_writer": budget = 1000000;
      "verify_big_shortage", "copy_big_shortage": budget = 1500000;
      "copy_hard": budget = 800000;
      "victim_read_flood_64k", "victim_write_flood_64k": budget = 2000000;
      "victim_64k_beside_4k_flood": budget = 1500000;
      default: return budget_isolation(name, budget);
    endcase
    return 1;
  endfunction

  task automatic run_test_rate(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "soft_share_bytes": fork
        test_soft_share_bytes();
      join
      "soft_share_commands": fork
        test_soft_share_commands();
      join
      "victim_read_flood", "victim_read_flood_caps": fork
        test_victim(OpRead);
      join
      "victim_write_flood": fork
        test_victim(OpWrite);
      join
      "victim_zeroes_flood": fork
        test_victim_zeroes();
      join
      "zeroes_pract_turns": fork
        test_zeroes_pract_turns();
      join
      "hard_caw": fork
        test_hard_caw();
      join
      "caw_acwu_writer": fork
        test_caw_acwu_writer();
      join
      "verify_big_shortage": fork
        test_large_shortage(0);
      join
      "copy_big_shortage": fork
        test_large_shortage(1);
      join
      "copy_hard": fork
        test_copy_hard();
      join
      "victim_read_flood_64k": fork
        test_victim_large(OpRead);
      join
      "victim_write_flood_64k": fork
        test_victim_large(OpWrite);
      join
      "victim_64k_beside_4k_flood": fork
        test_victim_64k_beside_4k();
      join
      "admit_window_reads": fork
        test_admit_window(OpRead, 2);
      join
      "admit_window_writes": fork
        test_admit_window(OpWrite, 2);
      join
      "admit_window_three": fork
        test_admit_window(OpRead, 3);
      join
      default: run_test_isolation(name, found);
    endcase
  endtask

  localparam int ShareWarmup = 20000;
  localparam int ShareWindow = 200000;
  localparam real ShareTolerancePct = 5.0;
  localparam int ShareAdmitWindow = 65536;
  localparam int ShareShortageBytes = 8192;

  // Count media bytes of every namespace as requests are taken
  longint unsigned ns_read_bytes[NamespaceCount];
  longint unsigned ns_write_bytes[NamespaceCount];

  always @(posedge clk) begin
    if (med_req_valid && med_req_ready) begin
      automatic longint unsigned bytes = longint'(env.namespaces[med_req_ns].block_bytes()) *
          (longint'(med_req_nlb) + 1);
      if (med_req_op == 4'(MediaRead)) ns_read_bytes[med_req_ns] += bytes;
      if (med_req_op == 4'(MediaWrite)) ns_write_bytes[med_req_ns] += bytes;
    end
  end

  function automatic longint unsigned ns_media_bytes(int unsigned index);
    return ns_read_bytes[index] + ns_write_bytes[index];
  endfunction

  // Soft sharing under a backend shortage

  // Set up one Soft tenant per namespace, 4 KiB blocks, no interrupts
  task automatic share_setup(int unsigned granule_shift[$]);
    /*verilator no_inline_task*/
    env.verbosity = 0;
    host_enable();
    lite_write(FwAdmitWindow, ShareAdmitWindow);
    env.media_shortage_bytes = ShareShortageBytes;
    foreach (granule_shift[t]) begin
      set_tenant(t, 64);
      set_namespace(t, 1, 0, 0, t, 1 << 16);
      set_atomicity(t, granule_shift[t], 0);
      create_cq(t + 1, 64, t + 1, 0);
      create_sq(t + 1, 64, t + 1, t);
    end
  endtask

  // Keep one tenant's SQ holding commands of one size, reads with probability read_pct
  task automatic share_feed(int unsigned tenant, int unsigned blocks, int read_pct,
                            longint unsigned stop_cycle);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    while (env.cycle < stop_cycle) begin
      fxn_tb_sq sq = env.sqs[tenant+1];
      int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
      if (in_queue < 32) begin
        for (int k = 0; k < 8; k++) begin
          bit is_read = $urandom_range(1, 100) <= read_pct;
          cmd = make_io(tenant + 1, is_read ? OpRead : OpWrite, tenant + 1,
                        blocks * $urandom_range(0, 4095), blocks - 1);
          submit(cmd, k == 7);
        end
      end
      @(posedge clk);
    end
  endtask

  function automatic string limits_text(int unsigned limits[$]);
    string text = "";
    foreach (limits[t]) text = {text, (t > 0) ? ", " : "", $sformatf("%0d", limits[t])};
    return text;
  endfunction

  // Run every tenant flat out and compare each one's share of the media bytes with its limit's
  task automatic share_run(string name, bit by_commands, int unsigned limits[$],
                           int unsigned blocks[$], int read_pct);
    /*verilator no_inline_task*/
    longint unsigned start_bytes[$];
    longint unsigned stop_cycle;
    longint unsigned total = 0;
    longint unsigned limit_sum = 0;
    longint unsigned bytes[$];
    foreach (limits[t]) begin
      if (by_commands) set_rate(t, 0, 16, 16, 0, limits[t]);
      else set_rate(t, 0, 16, 16, limits[t], 0);
      limit_sum += limits[t];
    end
    $display("[%0d] %s: %0d Soft tenants, limits %s %s, %0d bytes per 1,000 cycles at the media",
             env.cycle, name, limits.size(), limits_text(limits), by_commands ?
             "commands per 2^20 cycles" : "bytes per 1024 cycles", ShareShortageBytes);
    stop_cycle = env.cycle + ShareWarmup + ShareWindow;
    foreach (limits[t]) begin
      automatic int unsigned tenant = t;
      fork
        share_feed(tenant, blocks[tenant], read_pct, stop_cycle);
      join_none
    end
    repeat (ShareWarmup) @(posedge clk);
    foreach (limits[t]) start_bytes.push_back(ns_media_bytes(t));
    $display("[%0d] %s: warm, measuring %0d cycles", env.cycle, name, ShareWindow);
    repeat (ShareWindow) @(posedge clk);
    foreach (limits[t]) begin
      bytes.push_back(ns_media_bytes(t) - start_bytes[t]);
      total += bytes[t];
    end
    foreach (limits[t]) begin
      real share = 100.0 * real'(bytes[t]) / real'(total);
      real expected = 100.0 * real'(limits[t]) / real'(limit_sum);
      real error_pct = 100.0 * (share - expected) / expected;
      $display("[%0d] %s: namespace %0d moved %0d bytes (%0d commands), %0.2f%% of the total, limit share %0.2f%%",
               env.cycle, name, t + 1, bytes[t], bytes[t] / (4096 * blocks[t]), share, expected);
      figure($sformatf("%s_ns%0d_error", name, t + 1), error_pct, "percent", "within 5",
             error_pct <= ShareTolerancePct && error_pct >= -ShareTolerancePct);
    end
    wait fork;
    env.media_shortage_bytes = 0;
    wait_idle(400000);
  endtask

  // Three byte limits at 3:2:1 on pieces of 4, 16 and 8 KiB, 70% Reads.
  // The limits add up to about twice what the media takes, so every tenant holds tokens.
  task automatic test_soft_share_bytes();
    /*verilator no_inline_task*/
    share_setup('{0, 2, 1});
    share_run("soft_share_bytes", 0, '{25000, 16667, 8333}, '{1, 4, 2}, 70);
  endtask

  // Split 2 to 1, not evenly: 1.2M and 600k IOPS of 4 KiB commands on a media that takes
  // two 4 KiB requests per 1,000 cycles (900k IOPS)
  task automatic test_soft_share_commands();
    /*verilator no_inline_task*/
    share_setup('{0, 0});
    share_run("soft_share_commands", 1, '{2796, 1398}, '{1, 1}, 50);
  endtask

  // Queue-depth-1 victim beside a flood of 64 queues

  localparam int VictimSamples = 100;
  localparam int FloodQueues = 64;
  localparam int FloodCqs = 8;
  localparam int FloodPages = 1024;
  localparam int FloodWarmup = 20000;

  bit flood_on;
  addr_t flood_page[FloodPages];
  fxn_tb_cmd flood_owner[FloodPages];
  int flood_next;
  int flood_submitted;

  // Make a one-block command on a host page the caller owns, so the flood reuses its buffers
  function automatic fxn_tb_cmd io_on_page(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                           longint unsigned slba, addr_t page);
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = 0;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = 0;
    cmd.extended = 0;
    cmd.prp1 = page;
    cmd.pages.push_back(page);
    if (opcode == OpWrite)
      for (int unsigned offset = 0; offset < PageBytes; offset += 4)
      env.host_write_dword(page + offset, $urandom);
    return cmd;
  endfunction

  // Place the victim (tenant 0) on namespace 1 and SQ 1, and the flood (tenant 1) on namespace 2
  // and SQs 2 to 65. With several flood tenants the SQs are dealt out among tenants 1 and up in turn.
  task automatic victim_setup(int unsigned flood_tenants = 1);
    /*verilator no_inline_task*/
    env.verbosity = 0;
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(0, 16);
    // Give the flood most slots, and with +flood_caps half the buffer and half the host read cap,
    // or the caps that +flood_credit_cap and +flood_read_cap name
    if ($test$plusargs("flood_caps")) begin
      int credit_cap = 256;
      int read_cap = 20480;
      void'($value$plusargs("flood_credit_cap=%d", credit_cap));
      void'($value$plusargs("flood_read_cap=%d", read_cap));
      $display("flood tenant caps: %0d chunks, %0d read bytes", credit_cap, read_cap);
      set_tenant(1, 192, credit_cap, read_cap);
    end else begin
      set_tenant(1, 192);
    end
    set_namespace(0, 1, 0, 0, 0, 1 << 16);
    set_namespace(1, 1, 0, 0, 1, 1 << 16);
    env.preload_blocks(0, 0, 256);
    env.preload_blocks(1, 0, 1024);
    create_cq(1, 64, 1, 1);
    create_sq(1, 16, 1, 0);
    for (int c = 0; c < FloodCqs; c++) create_cq(2 + c, 256, 0, 0);
    for (int q = 0; q < FloodQueues; q++) create_sq(2 + q, 16, 2 + q % FloodCqs, 1 + q % flood_tenants);
    foreach (flood_page[i]) flood_page[i] = env.alloc_pages(1);
  endtask

  // Keep four one-block commands waiting in each flood SQ until flood_on clears
  task automatic flood(bit [7:0] opcode);
    /*verilator no_inline_task*/
    while (flood_on) begin
      for (int q = 0; q < FloodQueues && flood_on; q++) begin
        fxn_tb_sq sq = env.sqs[2+q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        if (in_queue >= 4) continue;
        for (int k = 0; k < 4; k++) begin
          fxn_tb_cmd cmd;
          while (flood_owner[flood_next] != null && !flood_owner[flood_next].done)
            flood_next = (flood_next + 1) % FloodPages;
          cmd = io_on_page(2 + q, opcode, 2, $urandom_range(0, 1023), flood_page[flood_next]);
          flood_owner[flood_next] = cmd;
          flood_next = (flood_next + 1) % FloodPages;
          submit(cmd, k == 3);
          flood_submitted++;
        end
      end
      @(posedge clk);
    end
  endtask

  longint unsigned latencies[$];

  // Time one 4 KiB Read at a time from its doorbell write to its CQE in host memory
  task automatic victim_reads(int samples);
    /*verilator no_inline_task*/
    latencies.delete();
    for (int i = 0; i < samples; i++) begin
      fxn_tb_cmd cmd = make_io(1, OpRead, 1, $urandom_range(0, 255), 0);
      longint unsigned rung;
      submit(cmd, 0);
      ring_sq(1);
      rung = env.cycle;
      while (!cmd.done) @(posedge clk);
      latencies.push_back(cmd.done_cycle - rung);
      if (i % 50 == 49) $display("[%0d] %0d victim Reads done, the last in %0d cycles", env.cycle, i + 1,
                                 latencies[i]);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
  endtask

  function automatic longint unsigned percentile_99(longint unsigned values[$]);
    longint unsigned sorted[$] = values;
    int index;
    sorted.sort();
    index = (99 * sorted.size() + 99) / 100 - 1;
    return sorted[index];
  endfunction

  function automatic real mean_of(longint unsigned values[$]);
    real sum = 0;
    foreach (values[i]) sum += real'(values[i]);
    return sum / real'(values.size());
  endfunction

  task automatic test_victim(bit [7:0] opcode);
    /*verilator no_inline_task*/
    string kind = (opcode == OpRead) ? "read" : "write";
    longint unsigned solo[$];
    longint unsigned loaded[$];
    longint unsigned solo_p99;
    longint unsigned loaded_p99;
    longint unsigned flood_start;
    int flood_done;
    real ratio;
    int samples = VictimSamples;
    void'($value$plusargs("samples=%d", samples));
    victim_setup();

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Reads", env.cycle, samples);
    victim_reads(samples);
    solo = latencies;
    solo_p99 = percentile_99(solo);
    $display("[%0d] victim alone: mean %0.0f, 99th percentile %0d cycles", env.cycle, mean_of(solo),
             solo_p99);

    $display("[%0d] flood of 4 KiB %ss over %0d SQs", env.cycle, kind, FloodQueues);
    flood_on = 1;
    fork
      flood(opcode);
    join_none
    repeat (FloodWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_reads(samples);
    loaded = latencies;
    loaded_p99 = percentile_99(loaded);
    $display("[%0d] victim under the flood: mean %0.0f, 99th percentile %0d cycles, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(loaded), loaded_p99,
             4096.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;

    ratio = real'(loaded_p99) / real'(solo_p99);
    figure({test_name, "_solo_p99"}, real'(solo_p99), "cycles", "reference", 1);
    figure({test_name, "_loaded_p99"}, real'(loaded_p99), "cycles", "reference", 1);
    figure({test_name, "_p99_ratio"}, ratio, "times", "<2", ratio < 2.0);
    wait_idle(400000);
  endtask

`include "fxn_tb_zero_flood.svh"

  // Fused Compare-and-Write under a Hard limit

  longint unsigned caw_next_lba;
  int caw_pairs;

  // Keep pairs of one block waiting in an SQ, each on a block of its own
  task automatic caw_feed(int unsigned sqid, longint unsigned stop_cycle);
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    while (env.cycle < stop_cycle) begin
      fxn_tb_sq sq = env.sqs[sqid];
      int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
      if (in_queue < 8) begin
        caw(first, second, sqid, 1, caw_next_lba, 0, 1);
        caw_next_lba++;
        caw_pairs++;
      end
      @(posedge clk);
    end
  endtask

  // Hard namespace at its ceiling, charged from the media requests:
  // a pair reads once and writes once, so it charges 1 + WRBWR of its bytes or 1 + WRIOPSR
  task automatic caw_hard_run(string name, bit by_commands, int unsigned limit, int unsigned ratio,
                              bit with_writes);
    /*verilator no_inline_task*/
    longint unsigned start_cycle;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    longint unsigned stop_cycle;
    int pairs_before;
    int done_before;
    real charged;
    real ceiling;
    real error_pct;
    if (by_commands) set_rate(0, 1, 16, ratio, 0, limit);
    else set_rate(0, 1, ratio, 16, limit, 0);
    $display("[%0d] %s: one-block pairs%s, limit %0d, ratio %0d/16", env.cycle, name,
             with_writes ? " beside 4 KiB Writes" : "", limit, ratio);
    stop_cycle = env.cycle + ShareWarmup + ShareWindow;
    fork
      caw_feed(2, stop_cycle);
      if (with_writes) hard_flood(1, 0, stop_cycle);
    join_none
    repeat (ShareWarmup) @(posedge clk);
    read_bytes = ns_read_bytes[0];
    write_bytes = ns_write_bytes[0];
    start_cycle = env.cycle;
    pairs_before = caw_pairs;
    done_before = env.completions;
    repeat (ShareWindow) @(posedge clk);
    wait fork;
    read_bytes = ns_read_bytes[0] - read_bytes;
    write_bytes = ns_write_bytes[0] - write_bytes;
    if (by_commands) begin
      charged = real'(read_bytes) / 4096.0 + real'(write_bytes) / 4096.0 * real'(ratio) / 16.0;
      ceiling = real'(limit) * real'(env.cycle - start_cycle) / 1048576.0;
    end else begin
      charged = real'(read_bytes) + real'(write_bytes) * real'(ratio) / 16.0;
      ceiling = real'(limit) * real'(env.cycle - start_cycle) / 1024.0;
    end
    error_pct = 100.0 * (charged - ceiling) / ceiling;
    $display("[%0d] %s: %0d pairs submitted, %0d completions, read %0d bytes, wrote %0d bytes, charged %0.1f against a ceiling of %0.1f",
             env.cycle, name, caw_pairs - pairs_before, env.completions - done_before, read_bytes,
             write_bytes, charged, ceiling);
    figure(name, error_pct, "percent", "within 3", error_pct <= 3.0 && error_pct >= -3.0);

    // Lift the limit for the drain, as the Hard byte and command runs do
    set_rate(0, 0, 16, 16, 0, 0);
    wait_idle(400000);
  endtask

  // Run pairs alone at a command ceiling, then beside Writes at a byte ceiling
  task automatic test_hard_caw();
    /*verilator no_inline_task*/
    caw_next_lba = 8192;
    hard_setup();
    create_sq(2, 64, 1, 0);
    env.preload_blocks(0, 8192, 4096);
    caw_hard_run("hard_caw_commands_error", 1, 4551, 32, 0);
    caw_hard_run("hard_caw_bytes_error", 0, 18204, 24, 1);
    foreach (env.commands[id]) begin
      fxn_tb_cmd cmd = env.commands[id];
      if (cmd.fuse == 2'b10 && cmd.status != StSuccess)
        env.fail($sformatf("%s of a matching pair ended with %s", cmd.describe(),
                           status_name(cmd.status)));
    end
  endtask

  // Fused pair at the largest ACWU beside a sequential writer

  bit writer_on;
  longint unsigned writer_cursor;

  // Write a region in order, a few blocks a command, keeping 8 Writes waiting
  task automatic sequential_writer(int unsigned sqid, int unsigned nsid, int unsigned region,
                                   int unsigned blocks);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    while (writer_on) begin
      fxn_tb_sq sq = env.sqs[sqid];
      int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
      if (in_queue < 8) begin
        cmd = make_io(sqid, OpWrite, nsid, writer_cursor, blocks - 1);
        submit(cmd);
        writer_cursor = (writer_cursor + blocks) % region;
      end
      @(posedge clk);
    end
  endtask

  // Send pairs of ACWU + 1 blocks across a granule edge, placed near the writer
  task automatic acwu_pairs(int unsigned index, bit lba4k, int unsigned md_bytes,
                            int unsigned granule_shift, int unsigned rounds);
    /*verilator no_inline_task*/
    int unsigned nsid = index + 1;
    int unsigned granule = 1 << granule_shift;
    int unsigned region = 16 * granule;
    int unsigned writer_blocks = lba4k ? 2 : 8;
    int matched = 0;
    int overlapped = 0;
    fxn_tb_cmd pairs[$];
    set_namespace(index, lba4k, md_bytes, 0, 0, 1 << 16);
    set_atomicity(index, granule_shift, writer_blocks - 1, 0, 0, 0, granule - 1);
    env.preload_blocks(index, 0, region);
    $display("[%0d] namespace %0d: %0d + %0d byte blocks, granule and ACWU + 1 of %0d blocks, writer of %0d blocks",
             env.cycle, nsid, lba4k ? 4096 : 512, md_bytes, granule, writer_blocks);
    writer_on = 1;
    writer_cursor = 0;
    fork
      sequential_writer(1, nsid, region, writer_blocks);
    join_none
    for (int round = 0; round < rounds; round++) begin
      fxn_tb_cmd first;
      fxn_tb_cmd second;
      fxn_tb_cmd reader;
      // Aim from a quarter granule behind the writer, where its Writes are in flight, to 1.25 ahead
      longint unsigned center = (writer_cursor + region - granule / 4 + granule / 8 * $urandom_range(0, 12)) %
          region;
      longint unsigned boundary = ((center + granule - 1) / granule) * granule;
      longint unsigned slba;
      if (boundary < granule) boundary = granule;
      if (boundary > region - granule) boundary = region - granule;
      slba = boundary - granule / 2;
      caw(first, second, 2, nsid, slba, granule - 1, 1, 1);
      pairs.push_back(second);
      reader = make_io(3, OpRead, nsid, slba + writer_blocks * $urandom_range(0, granule / writer_blocks - 1),
                       writer_blocks - 1);
      submit(reader);
      while (!second.done || !first.done) @(posedge clk);
      if (second.status == StSuccess) matched++;
      repeat ($urandom_range(50, 1500)) @(posedge clk);
    end
    writer_on = 0;
    wait_idle(200000);

    // Count pairs that a Write of the writer overlapped while both were alive
    foreach (pairs[p]) begin
      fxn_tb_cmd pair = pairs[p];
      foreach (env.commands[id]) begin
        fxn_tb_cmd other = env.commands[id];
        if (other.sqid != 1 || other.ns_index != index || !other.done) continue;
        if (other.slba + other.nlb < pair.slba || other.slba > pair.slba + pair.nlb) continue;
        if (other.submit_cycle > pair.done_cycle || other.done_cycle < pair.partner.submit_cycle)
          continue;
        overlapped++;
        break;
      end
    end
    $display("[%0d] namespace %0d: %0d pairs, %0d wrote, %0d miscompared, %0d met a Write of the writer on their range",
             env.cycle, nsid, rounds, matched, rounds - matched, overlapped);
    if (matched == 0 || overlapped == 0)
      env.fail($sformatf("namespace %0d: the stimulus gave %0d pairs that wrote and %0d that met the writer",
                         nsid, matched, overlapped));
  endtask

  // ACWU + 1 of 128 blocks of 512 + 8 bytes (64 KiB), then of 16 blocks of 4 KiB
  task automatic test_caw_acwu_writer();
    /*verilator no_inline_task*/
    basic_setup();
    env.verbosity = 0;
    create_sq(2, 64, 1, 0);
    create_sq(3, 64, 1, 0);
    set_tenant(0, 64);
    acwu_pairs(1, 0, 8, 7, 12);
    acwu_pairs(2, 1, 0, 4, 12);
  endtask

`include "fxn_tb_large.svh"
`include "fxn_tb_window.svh"
`include "fxn_tb_victim_turns.svh"
`include "fxn_tb_isolation.svh"
`include "fxn_tb_sgl_beside.svh"
