// Victims beside floods of capped Writes, fused pairs, Copies and large Writes

  // Cycle budget of a test of this file
  function automatic bit budget_isolation(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "victim_write_flood_caps": budget = 1000000;
      "victim_caw_flood": budget = 800000;
      "victim_copy_flood": budget = 1000000;
      "victim_512_beside_64k_writes": budget = 1400000;
      "victim_write_flood_64k_caps": budget = 1200000;
      "victim_write_beside_2k_writes": budget = 1200000;
      "victim_write_beside_512_capped": budget = 1200000;
      "victim_write_beside_sgl_blocks": budget = 1200000;
      "victim_write_beside_three_floods": budget = 1200000;
      "victim_write_beside_packing": budget = 1200000;
      default: return budget_sgl_beside(name, budget);
    endcase
    return 1;
  endfunction

  task automatic run_test_isolation(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "victim_write_flood_caps": fork
        test_victim_write_flood_caps();
      join
      "victim_caw_flood": fork
        test_victim_caw_flood();
      join
      "victim_copy_flood": fork
        test_victim_copy_flood();
      join
      "victim_512_beside_64k_writes": fork
        test_victim_512_beside_64k_writes();
      join
      "victim_write_flood_64k_caps": fork
        test_victim_write_flood_64k_caps();
      join
      "victim_write_beside_2k_writes": fork
        test_victim_write_beside_2k_writes();
      join
      "victim_write_beside_512_capped": fork
        test_victim_write_beside_512_capped();
      join
      "victim_write_beside_sgl_blocks": fork
        test_victim_write_beside_sgl_blocks();
      join
      "victim_write_beside_three_floods": fork
        test_victim_write_beside_three_floods();
      join
      "victim_write_beside_packing": fork
        test_victim_write_beside_packing();
      join
      default: run_test_sgl_beside(name, found);
    endcase
  endtask

  localparam int IsolationSamples = 60;
  // The victim alone sees the same latency every time, so fewer samples do for it
  localparam int IsolationSoloSamples = 20;
  localparam int IsolationWarmup = 10000;

  // Flood tenant caps of the capped Write run: 64 chunks of buffer and 8 KiB of host reads
  localparam int CappedCredit = 64;
  localparam int CappedReadBytes = 8192;

  // Outstanding 64 KiB Writes of the capped flood, enough to fill the 1 MiB admission window
  // while keeping the drain short
  localparam int CappedLargeWrites = 20;

  // Fused pair flood: two one-block pairs waiting in each SQ, each on a block of its own
  localparam int PairBlocks = 4096;
  localparam int PairsPerQueue = 2;

  // Copy flood: one Copy at a time in each flood namespace, sixteen SQs each
  localparam int CopyNamespaces = 4;
  localparam int CopyRanges = 128;
  localparam int CopySourceBlocks = 1024;
  localparam int CopyDestFirst = 4096;
  localparam int CopyDestSlots = 8;

  longint unsigned victim_write_cycle;

  // Time one 4 KiB Write at a time of namespace 1 from its doorbell write to its CQE
  task automatic victim_writes_timed(int samples);
    /*verilator no_inline_task*/
    latencies.delete();
    to_media.delete();
    for (int i = 0; i < samples; i++) begin
      fxn_tb_cmd cmd = make_io(1, OpWrite, 1, $urandom_range(0, 255), 0);
      longint unsigned rung;
      submit(cmd, 0);
      victim_write_cycle = 0;
      ring_sq(1);
      rung = env.cycle;
      // Note the victim's media write from the loop, not from a process of this file, because a
      // new process would shift the random seeds of the processes declared after it
      while (!cmd.done) begin
        @(negedge clk);
        if (med_req_valid && med_req_ready && med_req_ns == 0 && med_req_op == 4'(MediaWrite))
          victim_write_cycle = env.cycle + 1;
        @(posedge clk);
      end
      latencies.push_back(cmd.done_cycle - rung);
      to_media.push_back((victim_write_cycle > rung) ? victim_write_cycle - rung : cmd.done_cycle - rung);
      env.release_host_buffers(cmd);
      if (i % 20 == 19)
        $display("[%0d] %0d victim Writes done, the last in %0d cycles", env.cycle, i + 1, latencies[i]);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
  endtask

  // Report the solo and loaded 99th percentiles and check the ratio against the target
  task automatic victim_verdict(longint unsigned solo[$], longint unsigned loaded[$]);
    /*verilator no_inline_task*/
    longint unsigned solo_p99 = percentile_99(solo);
    longint unsigned loaded_p99 = percentile_99(loaded);
    real ratio = real'(loaded_p99) / real'(solo_p99);
    $display("[%0d] victim alone: mean %0.0f, 99th percentile %0d cycles", env.cycle, mean_of(solo),
             solo_p99);
    $display("[%0d] victim under the flood: mean %0.0f, 99th percentile %0d cycles, %0.2f times",
             env.cycle, mean_of(loaded), loaded_p99, ratio);
    figure({test_name, "_solo_p99"}, real'(solo_p99), "cycles", "reference", 1);
    figure({test_name, "_loaded_p99"}, real'(loaded_p99), "cycles", "reference", 1);
    figure({test_name, "_p99_ratio"}, ratio, "times", "<2", ratio < 2.0);
  endtask

  function automatic int isolation_samples();
    int samples = IsolationSamples;
    void'($value$plusargs("samples=%d", samples));
    return samples;
  endfunction

  function automatic int isolation_solo_samples();
    int samples = IsolationSoloSamples;
    void'($value$plusargs("solo_samples=%d", samples));
    return samples;
  endfunction

  // Victim 4 KiB Writes beside 4 KiB Writes of a tenant with lowered buffer and read caps

  task automatic test_victim_write_flood_caps();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();
    set_tenant(1, 192, CappedCredit, CappedReadBytes);

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Writes", env.cycle, solo_samples);
    victim_writes_timed(solo_samples);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media write", env.cycle, mean_of(to_media));

    $display("[%0d] flood of 4 KiB Writes over %0d SQs, flood tenant at %0d chunks and %0d bytes of host reads",
             env.cycle, FloodQueues, CappedCredit, CappedReadBytes);
    flood_on = 1;
    fork
      flood(OpWrite);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_writes_timed(samples);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media write, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media),
             4096.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);

    // Drain at the reset caps, since 8 KiB of host reads at a time moves the waiting Writes slowly
    set_tenant(1, 192);
    wait_idle(400000);
  endtask

  // Victim 4 KiB Reads beside one-block fused Compare-and-Write pairs

  fxn_tb_cmd pair_owner[PairBlocks];
  int pair_next;
  int pairs_sent;

  // Keep a few pairs waiting in every flood SQ until flood_on clears
  task automatic pair_flood();
    /*verilator no_inline_task*/
    fxn_tb_cmd sent[$];
    while (flood_on) begin
      for (int q = 0; q < FloodQueues && flood_on; q++) begin
        fxn_tb_sq sq = env.sqs[2+q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        if (in_queue >= 2 * PairsPerQueue) continue;
        for (int k = 0; k < PairsPerQueue; k++) begin
          fxn_tb_cmd first;
          fxn_tb_cmd second;
          while (pair_owner[pair_next] != null && !pair_owner[pair_next].done) begin
            pair_next = (pair_next + 1) % PairBlocks;
            if (pair_next == 0) @(posedge clk);
          end
          caw(first, second, 2 + q, 2, pair_next, 0, 1, 0, k == PairsPerQueue - 1);
          pair_owner[pair_next] = second;
          sent.push_back(first);
          sent.push_back(second);
          pair_next = (pair_next + 1) % PairBlocks;
          pairs_sent++;
        end
      end

      // Drop the host buffers of finished pairs
      while (sent.size() > 0 && sent[0].done) begin
        env.release_host_buffers(sent[0]);
        void'(sent.pop_front());
      end
      @(posedge clk);
    end
  endtask

  task automatic test_victim_caw_flood();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int pairs_before;
    int mismatched = 0;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();
    set_atomicity(1, 0, 0, 0, 0, 0, 0);
    env.preload_blocks(1, 0, PairBlocks);

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Reads", env.cycle, solo_samples);
    victim_reads_beside(solo_samples, 1, 0);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media read", env.cycle, mean_of(to_media));

    $display("[%0d] flood of one-block fused Compare-and-Write pairs over %0d SQs", env.cycle, FloodQueues);
    flood_on = 1;
    fork
      pair_flood();
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    pairs_before = pairs_sent;
    victim_reads_beside(samples, 1, 0);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media read, %0.1f flood requests at the media meanwhile, %0d pairs sent in %0d cycles",
             env.cycle, mean_of(to_media), mean_of(other_pieces), pairs_sent - pairs_before,
             env.cycle - flood_start);
    flood_on = 0;
    victim_verdict(solo, latencies);
    wait_idle(400000);

    // Every pair compared against the media as it stood, so every pair must have written
    foreach (pair_owner[b])
    if (pair_owner[b] != null && pair_owner[b].status != StSuccess) mismatched++;
    if (mismatched != 0) env.fail($sformatf("%0d matching pairs did not write", mismatched));
  endtask

  // Victim 4 KiB Reads beside Copies of 128 one-block ranges in several namespaces

  fxn_tb_cmd copy_running[CopyNamespaces];
  int copy_slot[CopyNamespaces];
  int copies_sent;

  // A Copy of CopyRanges one-block sources, spread over the source region, into a slot of its own
  function automatic fxn_tb_cmd flood_copy(int unsigned index, int unsigned sqid);
    fxn_tb_source_range ranges[$];
    longint unsigned sdlba = CopyDestFirst + CopyRanges * copy_slot[index];
    for (int r = 0; r < CopyRanges; r++)
    ranges.push_back(cvs.source_range(8 * r + $urandom_range(0, 7), 1));
    copy_slot[index] = (copy_slot[index] + 1) % CopyDestSlots;
    return make_copy(sqid, 2 + index, sdlba, ranges, $urandom_range(0, 1), 0, 0, 32 * $urandom_range(0, 127));
  endfunction

  // Keep one Copy outstanding in every flood namespace, each from the next of its four SQs
  task automatic copy_flood();
    /*verilator no_inline_task*/
    int turn[CopyNamespaces];
    while (flood_on) begin
      for (int n = 0; n < CopyNamespaces && flood_on; n++) begin
        int unsigned sqid;
        if (copy_running[n] != null && !copy_running[n].done) continue;
        if (copy_running[n] != null) env.release_host_buffers(copy_running[n]);
        sqid = 2 + n + CopyNamespaces * turn[n];
        turn[n] = (turn[n] + 1) % (FloodQueues / CopyNamespaces);
        copy_running[n] = flood_copy(n, sqid);
        submit(copy_running[n]);
        copies_sent++;
      end
      @(posedge clk);
    end
  endtask

  task automatic test_victim_copy_flood();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int copies_before;
    int done_before;
    int failed = 0;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();

    // Give the flood tenant namespaces 2 to 5, 64 KiB destination pieces and 32 buckets each
    for (int n = 0; n < CopyNamespaces; n++) begin
      set_namespace(1 + n, 1, 0, 0, 1, 1 << 16);
      set_atomicity(1 + n, 4, 0);
      env.preload_blocks(1 + n, 0, CopySourceBlocks);
    end

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Reads", env.cycle, solo_samples);
    victim_reads_beside(solo_samples, 1, 0);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media read", env.cycle, mean_of(to_media));

    $display("[%0d] flood of %0d-range Copies in %0d namespaces over %0d SQs", env.cycle, CopyRanges,
             CopyNamespaces, FloodQueues);
    flood_on = 1;
    fork
      copy_flood();
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    copies_before = copies_sent;
    done_before = env.completions;
    victim_reads_beside(samples, 1, 0);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media read, %0d Copies started and %0d completed in %0d cycles",
             env.cycle, mean_of(to_media), copies_sent - copies_before,
             env.completions - done_before - samples, env.cycle - flood_start);
    flood_on = 0;
    victim_verdict(solo, latencies);

    // Shorten the latencies for the drain, which is not measured. Each Copy reads its ranges
    // one after another, so at the measured latencies the drain took over half of the test.
    env.host_read_latency = 60;
    env.host_write_latency = 60;
    env.media_read_latency = 120;
    env.media_write_latency = 80;
    $display("[%0d] host and media latencies shortened for the drain", env.cycle);
    wait_idle(600000);
    foreach (copy_running[n])
    if (copy_running[n] != null && copy_running[n].status != StSuccess) failed++;
    if (failed != 0) env.fail($sformatf("%0d Copies of valid ranges did not succeed", failed));
  endtask

  // Queue-depth-1 512-byte Reads beside a flood of 64 KiB Writes

  task automatic test_victim_512_beside_64k_writes();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();

    // Make the victim namespace one of 512-byte blocks
    set_namespace(0, 0, 0, 0, 0, 1 << 16);
    env.preload_blocks(0, 0, 256);
    set_atomicity(1, 4, 0);
    flood_large_buffers();

    $display("[%0d] victim alone: %0d queue-depth-1 512-byte Reads", env.cycle, solo_samples);
    victim_reads_beside(solo_samples, 1, 1);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media read", env.cycle, mean_of(to_media));

    $display("[%0d] flood of 64 KiB Writes over %0d SQs, lock granules of 16 blocks", env.cycle, FloodQueues);
    flood_on = 1;
    fork
      flood_large(OpWrite);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_reads_beside(samples, 1, 1);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media read, %0.1f flood writes at the media meanwhile, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media), mean_of(other_pieces),
             65536.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);
    wait_idle(400000);
  endtask

  // Queue-depth-1 4 KiB Reads beside 64 KiB Writes of a tenant held below one piece of credit

  // Each flood piece is over the cap, so the tenant has one piece granted at a time while the
  // admission window fills with its other pieces (review row R27)
  task automatic test_victim_write_flood_64k_caps();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();
    set_tenant(1, 192, CappedCredit, CappedReadBytes);
    set_atomicity(1, 4, 0);
    flood_large_buffers();

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Reads", env.cycle, solo_samples);
    victim_reads_beside(solo_samples, 1, 1);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media read", env.cycle, mean_of(to_media));

    $display("[%0d] flood of 64 KiB Writes over %0d SQs, flood tenant at %0d chunks and %0d bytes of host reads",
             env.cycle, FloodQueues, CappedCredit, CappedReadBytes);
    flood_on = 1;
    fork
      few_large_writes(CappedLargeWrites);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_reads_beside(samples, 1, 1);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media read, %0.1f flood writes at the media meanwhile, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media), mean_of(other_pieces),
             65536.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);

    // Drain at the reset caps, where the flood's pieces no longer run one at a time
    set_tenant(1, 192);
    wait_idle(400000);
  endtask

  // Keep a set number of 64 KiB Writes outstanding, spread over the flood SQs
  task automatic few_large_writes(int most);
    /*verilator no_inline_task*/
    int q = 0;
    while (flood_on) begin
      for (int index = 0; index < most && flood_on; index++) begin
        fxn_tb_cmd cmd;
        if (flood_large_owner[index] != null && !flood_large_owner[index].done) continue;
        cmd = io_on_buffer(2 + q, OpWrite, index);
        flood_large_owner[index] = cmd;
        q = (q + 1) % FloodQueues;
        submit(cmd);
        flood_submitted++;
      end
      @(posedge clk);
    end
  endtask

  // Queue-depth-1 4 KiB Writes beside 2 KiB Writes under a low global read cap

  // Lower the global READ_CAP to 12 KiB, so that six 2 KiB reads of the flood fill it while the
  // victim's 4 KiB read waits for room (review row R36)
  localparam int SmallWriteBlocks = 4;
  localparam int SmallGlobalReadCap = 12288;

  // Shapes of the flood Writes of small_write_flood
  localparam int ShapePrp = 0;
  localparam int ShapeSglBlocks = 1;
  localparam int ShapeSglOffset = 2;

  // A Write of a few 512-byte blocks on a host page the caller owns
  function automatic fxn_tb_cmd small_write_on_page(int unsigned sqid, addr_t page, int unsigned blocks,
                                                    int unsigned nsid = 2);
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = OpWrite;
    cmd.nsid = nsid;
    cmd.slba = blocks * $urandom_range(0, 1023);
    cmd.nlb = blocks - 1;
    cmd.block_bytes = 512;
    cmd.prp1 = page;
    cmd.pages.push_back(page);
    for (int unsigned offset = 0; offset < 512 * blocks; offset += 4)
    env.host_write_dword(page + offset, $urandom);
    return cmd;
  endfunction

  // Keep four small Writes waiting in each flood SQ until flood_on clears
  // Each SQ's Writes go to the namespace of its tenant, namespace index equal to the tenant.
  task automatic small_write_flood(int unsigned blocks, int shape = ShapePrp);
    /*verilator no_inline_task*/
    while (flood_on) begin
      for (int q = 0; q < FloodQueues && flood_on; q++) begin
        fxn_tb_sq sq = env.sqs[2+q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        int unsigned nsid = 1 + sq.tenant;
        if (in_queue >= 4) continue;
        for (int k = 0; k < 4; k++) begin
          fxn_tb_cmd cmd;
          while (flood_owner[flood_next] != null && !flood_owner[flood_next].done)
            flood_next = (flood_next + 1) % FloodPages;
          case (shape)
            ShapeSglBlocks: cmd = sgl_blocks_write_on_page(2 + q, flood_page[flood_next], nsid);
            ShapeSglOffset: cmd = sgl_offset_write_on_page(2 + q, flood_page[flood_next], nsid);
            default: cmd = small_write_on_page(2 + q, flood_page[flood_next], blocks, nsid);
          endcase
          flood_owner[flood_next] = cmd;
          flood_next = (flood_next + 1) % FloodPages;
          submit(cmd, k == 3);
          flood_submitted++;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic test_victim_write_beside_2k_writes();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();
    set_namespace(1, 0, 0, 0, 1, 1 << 16);
    lite_write(FwReadCap, SmallGlobalReadCap);

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Writes", env.cycle, solo_samples);
    victim_writes_timed(solo_samples);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media write", env.cycle, mean_of(to_media));

    $display("[%0d] flood of 2 KiB Writes over %0d SQs, global READ_CAP %0d bytes", env.cycle, FloodQueues,
             SmallGlobalReadCap);
    flood_on = 1;
    fork
      small_write_flood(SmallWriteBlocks);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_writes_timed(samples);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media write, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media),
             2048.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);
    wait_idle(400000);
  endtask

  // Queue-depth-1 4 KiB Writes beside one-block 512-byte Writes of a tenant at a low read cap

  // The flood tenant can have more one-chunk pieces granted than host-in has landing slots,
  // each waiting for its 4 KiB READ_CAP (review row R37)
  localparam int SlotFloodQuota = 400;
  localparam int SlotFloodReadCap = 4096;

  task automatic test_victim_write_beside_512_capped();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();
    victim_setup();
    set_namespace(1, 0, 0, 0, 1, 1 << 16);
    set_tenant(1, SlotFloodQuota, 512, SlotFloodReadCap);

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Writes", env.cycle, solo_samples);
    victim_writes_timed(solo_samples);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media write", env.cycle, mean_of(to_media));

    $display("[%0d] flood of one-block 512-byte Writes over %0d SQs, %0d slots and %0d bytes of host reads",
             env.cycle, FloodQueues, SlotFloodQuota, SlotFloodReadCap);
    flood_on = 1;
    fork
      small_write_flood(1);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_writes_timed(samples);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media write, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media),
             512.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);

    // Drain at the reset caps, since 4 KiB of host reads at a time moves the waiting Writes slowly
    set_tenant(1, SlotFloodQuota);
    wait_idle(400000);
  endtask

  // Queue-depth-1 4 KiB Writes beside floods of one-block 512-byte Writes of other shapes

  // SGL flood: four Data Blocks to a one-block piece, so each piece takes four landing slots
  localparam int SglBlockCount = 4;
  localparam int SglBlockBytes = 128;
  localparam int SglSegmentOffset = 2048;

  // Three flood tenants at READ_CAP 4 KiB, whose waiting pieces together outnumber the landing slots
  localparam int ThreeFloodTenants = 3;
  localparam int ThreeFloodQuota = 160;
  localparam int CommandSlots = 512;

  // Fill host bytes with random data, one dword at a time
  function automatic void fill_host(addr_t address, int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += 4) env.host_write_dword(address + offset, $urandom);
  endfunction

  // A one-block SGL Write, its data and descriptors not yet placed
  function automatic fxn_tb_cmd one_block_write(int unsigned sqid, int unsigned nsid);
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = OpWrite;
    cmd.nsid = nsid;
    cmd.slba = $urandom_range(0, 1023);
    cmd.nlb = 0;
    cmd.block_bytes = 512;
    cmd.psdt = 2'b01;
    return cmd;
  endfunction

  // A one-block Write whose data lies in four 128-byte Data Blocks on line boundaries, one to three
  // lines apart, behind a last segment on the same page
  function automatic fxn_tb_cmd sgl_blocks_write_on_page(int unsigned sqid, addr_t page, int unsigned nsid);
    fxn_tb_cmd cmd = one_block_write(sqid, nsid);
    addr_t segment = page + SglSegmentOffset;
    addr_t address = page + 64 * $urandom_range(0, 3);
    for (int b = 0; b < SglBlockCount; b++) begin
      if (b > 0) address += 64 * $urandom_range(1, 3);
      fill_host(address, SglBlockBytes);
      sgl_write_desc(segment + fxn_tb_sgl_pkg::SglDescBytes * b,
                     fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, SglBlockBytes));
      address += SglBlockBytes;
    end
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, segment,
                                                fxn_tb_sgl_pkg::SglDescBytes * SglBlockCount));
    return cmd;
  endfunction

  // A one-block Write whose one Data Block in SGL1 starts 4 bytes into a 64-byte line
  function automatic fxn_tb_cmd sgl_offset_write_on_page(int unsigned sqid, addr_t page, int unsigned nsid);
    fxn_tb_cmd cmd = one_block_write(sqid, nsid);
    addr_t address = page + 64 * $urandom_range(0, 55) + 4;
    fill_host(address, 512);
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, 512));
    return cmd;
  endfunction

  // Time the victim's Writes alone, then beside the flood of one-block Writes of one shape
  task automatic victim_writes_beside(int shape, string what);
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned flood_start;
    int flood_done;
    int samples = isolation_samples();
    int solo_samples = isolation_solo_samples();

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Writes", env.cycle, solo_samples);
    victim_writes_timed(solo_samples);
    solo = latencies;
    $display("[%0d] victim alone: mean %0.0f cycles before its media write", env.cycle, mean_of(to_media));

    $display("[%0d] flood of %s over %0d SQs", env.cycle, what, FloodQueues);
    flood_on = 1;
    fork
      small_write_flood(1, shape);
    join_none
    repeat (IsolationWarmup) @(posedge clk);
    report_flood_outstanding();
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_writes_timed(samples);
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media write, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(to_media),
             512.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    flood_on = 0;
    victim_verdict(solo, latencies);
  endtask

  // Show how many flood Writes of each namespace are submitted and not yet complete
  task automatic report_flood_outstanding();
    /*verilator no_inline_task*/
    int open_writes[int unsigned];
    foreach (flood_owner[i])
    if (flood_owner[i] != null && !flood_owner[i].done) begin
      if (!open_writes.exists(flood_owner[i].nsid)) open_writes[flood_owner[i].nsid] = 0;
      open_writes[flood_owner[i].nsid]++;
    end
    foreach (open_writes[nsid])
    $display("[%0d] flood Writes outstanding in namespace %0d: %0d", env.cycle, nsid, open_writes[nsid]);
  endtask

  task automatic test_victim_write_beside_sgl_blocks();
    /*verilator no_inline_task*/
    victim_setup();
    set_namespace(1, 0, 0, 0, 1, 1 << 16);
    set_tenant(1, SlotFloodQuota, 512, SlotFloodReadCap);
    victim_writes_beside(ShapeSglBlocks, $sformatf("one-block Writes of four %0d-byte Data Blocks, %0d slots and %0d bytes of host reads",
                                                   SglBlockBytes, SlotFloodQuota, SlotFloodReadCap));

    // Drain at the reset caps
    set_tenant(1, SlotFloodQuota);
    wait_idle(400000);
  endtask

  task automatic test_victim_write_beside_three_floods();
    /*verilator no_inline_task*/
    int unsigned held = 0;
    victim_setup(ThreeFloodTenants);
    for (int t = 1; t <= ThreeFloodTenants; t++) begin
      set_namespace(t, 0, 0, 0, t, 1 << 16);
      set_tenant(t, ThreeFloodQuota, 512, SlotFloodReadCap);
    end

    // Check that every tenant with SQs can fill its quota, with its reserve slot, at once
    for (int t = 0; t <= ThreeFloodTenants; t++) held += env.slot_quota[t] + 1;
    $display("[%0d] slot quotas and reserve slots of tenants 0 to %0d: %0d of %0d command slots", env.cycle,
             ThreeFloodTenants, held, CommandSlots);
    if (held > CommandSlots) env.fail($sformatf("slot quotas take %0d of %0d command slots", held, CommandSlots));

    victim_writes_beside(ShapePrp, $sformatf("aligned one-block 512-byte Writes of tenants 1 to %0d, %0d slots and %0d bytes of host reads each",
                                             ThreeFloodTenants, ThreeFloodQuota, SlotFloodReadCap));

    // Drain at the reset caps
    for (int t = 1; t <= ThreeFloodTenants; t++) set_tenant(t, ThreeFloodQuota);
    wait_idle(400000);
  endtask

  task automatic test_victim_write_beside_packing();
    /*verilator no_inline_task*/
    victim_setup();
    set_namespace(1, 0, 0, 0, 1, 1 << 16);
    victim_writes_beside(ShapeSglOffset, "one-block Writes of one Data Block 4 bytes into a line, at the reset caps");
    wait_idle(400000);
  endtask
