// Large commands beside small ones

  localparam int LargeSamples = 40;
  localparam int LargeWarmup = 20000;
  localparam int LargeShortageBytes = 8192;
  localparam int LargeWindowBytes = 65536;
  localparam int LargeBigRate = 6144;
  localparam longint unsigned LargeCopyBytes = 64 * 1024 * 1024;
  localparam int LargeSourceBlocks = 512;

  localparam int LargeHardWarmup = 20000;
  localparam int LargeHardWindow = 200000;
  localparam real LargeHardTolerancePct = 3.0;

  // Count media requests by namespace, and note the victim's own reads
  int ns_requests[NamespaceCount];
  int ns_write_requests[NamespaceCount];
  longint unsigned ns_highest_read[NamespaceCount];
  longint unsigned victim_media_cycle;

  always @(posedge clk) begin
    if (med_req_valid && med_req_ready) begin
      ns_requests[med_req_ns]++;
      if (med_req_op == 4'(MediaWrite)) ns_write_requests[med_req_ns]++;
      if (med_req_op == 4'(MediaRead) && med_req_slba + med_req_nlb > ns_highest_read[med_req_ns])
        ns_highest_read[med_req_ns] = med_req_slba + med_req_nlb;
      if (med_req_ns == 0 && med_req_op == 4'(MediaRead)) victim_media_cycle = env.cycle;
    end
  end

  // Time queue-depth-1 4 KiB Reads of namespace 1, and count the requests of another namespace
  // that reach the media while each one waits for its own
  longint unsigned other_pieces[$];
  longint unsigned to_media[$];

  task automatic victim_reads_beside(int samples, int unsigned other_ns, bit count_writes);
    /*verilator no_inline_task*/
    latencies.delete();
    other_pieces.delete();
    to_media.delete();
    for (int i = 0; i < samples; i++) begin
      fxn_tb_cmd cmd = make_io(1, OpRead, 1, $urandom_range(0, 255), 0);
      longint unsigned rung;
      int start_count;
      bit counted = 0;
      submit(cmd, 0);
      victim_media_cycle = 0;
      start_count = count_writes ? ns_write_requests[other_ns] : ns_requests[other_ns];
      ring_sq(1);
      rung = env.cycle;

      // Count up to the victim's own media request
      while (!cmd.done) begin
        if (!counted && victim_media_cycle != 0) begin
          other_pieces.push_back((count_writes ? ns_write_requests[other_ns] : ns_requests[other_ns]) - start_count);
          to_media.push_back(victim_media_cycle - rung);
          counted = 1;
        end
        @(posedge clk);
      end
      if (!counted) begin
        other_pieces.push_back((count_writes ? ns_write_requests[other_ns] : ns_requests[other_ns]) - start_count);
        to_media.push_back(cmd.done_cycle - rung);
      end
      latencies.push_back(cmd.done_cycle - rung);
      if (i % 10 == 9)
        $display("[%0d] %0d victim Reads done, the last in %0d cycles after %0d pieces of namespace %0d",
                 env.cycle, i + 1, latencies[i], other_pieces[i], other_ns + 1);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
  endtask

  function automatic longint unsigned max_of(longint unsigned values[$]);
    longint unsigned largest = 0;
    foreach (values[i]) if (values[i] > largest) largest = values[i];
    return largest;
  endfunction

  // Victim tenant 0 on namespace 1 with RATE_EN clear, the large tenant 1 on namespace 2 with
  // pieces of the given granule, both of 4 KiB blocks
  task automatic large_setup(int unsigned granule_shift, int unsigned sq_entries);
    /*verilator no_inline_task*/
    env.verbosity = 0;
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(0, 16);
    set_tenant(1, 64);
    set_namespace(0, 1, 0, 0, 0, 1 << 16);
    set_namespace(1, 1, 0, 0, 1, 1 << 17);
    set_atomicity(1, granule_shift, 0);
    env.preload_blocks(0, 0, 256);
    create_cq(1, 64, 1, 1);
    create_sq(1, 16, 1, 0);
    create_cq(2, 256, 0, 0);
    create_sq(2, sq_entries, 2, 1);
  endtask

  // Keep Copies of SQ 2 waiting until count of them are submitted or the feed stops.
  // Each has four equal ranges from one preloaded region, so count x blocks make 64 MiB.
  fxn_tb_cmd large_copies[$];
  bit copy_feed_on;

  task automatic copy_feed(int unsigned count, int unsigned blocks, longint unsigned first_dest);
    /*verilator no_inline_task*/
    int unsigned starts[4] = '{3, 100, 190, 300};
    while (copy_feed_on && large_copies.size() < count) begin
      fxn_tb_sq sq = env.sqs[2];
      int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
      if (in_queue < 8) begin
        fxn_tb_source_range ranges[$];
        fxn_tb_cmd cmd;
        int c = large_copies.size();
        foreach (starts[r]) ranges.push_back(cvs.source_range(starts[r] + c % 8, blocks / 4));
        cmd = make_copy(2, 2, first_dest + blocks * c, ranges, c % 2, 0, 0, 32 * $urandom_range(0, 127));
        submit(cmd);
        cmd.allow(StAbortSqDeletion);
        cmd.may_vanish = 1;
        large_copies.push_back(cmd);
      end
      @(posedge clk);
    end
  endtask

  task automatic start_copies(int unsigned blocks);
    /*verilator no_inline_task*/
    env.preload_blocks(1, 0, LargeSourceBlocks);
    large_copies.delete();
    copy_feed_on = 1;
    fork
      copy_feed(LargeCopyBytes / (4096 * blocks), blocks, 4096);
    join_none
  endtask

  // Delete SQ 2 so that the Copies not yet admitted end, the one running runs to its end
  task automatic end_copies();
    /*verilator no_inline_task*/
    int aborted = 0;
    int copied = 0;
    int unfetched = 0;
    copy_feed_on = 0;
    @(posedge clk);
    qcmd_start(QopDeleteSq, 2);
    expect_event(EvSqDeleted, 2, 400000);
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd2});
    env.sqs[2].exists = 0;
    foreach (large_copies[c]) begin
      fxn_tb_cmd cmd = large_copies[c];
      if (cmd.done) begin
        if (cmd.status == StAbortSqDeletion) aborted++;
        else copied++;
        continue;
      end
      if (cmd.sq_position < env.sqs[2].head_count)
        env.fail($sformatf("%s was fetched but had no CQE when the deletion ended", cmd.describe()));
      env.outstanding.delete(env.command_key(2, cmd.cid));
      unfetched++;
    end
    $display("[%0d] %0d Copies submitted, %0d done, %0d aborted for the deletion, %0d never fetched", env.cycle,
             large_copies.size(), copied, aborted, unfetched);
    if (aborted == 0) env.fail("no Copy was aborted, so the deletion ended nothing early");
  endtask

  // The large command runs beside queue-depth-1 Reads of another tenant under a backend shortage.
  // Each Read must see at most A + 2 pieces of the other namespace reach the media while it waits
  // (A admissions, one piece already in the window and, for a Copy, the write of the piece
  // before), and the large command is held to its Hard limit.
  task automatic test_large_shortage(bit copy);
    /*verilator no_inline_task*/
    string name = copy ? "copy_big_shortage" : "verify_big_shortage";
    fxn_tb_cmd verify;
    longint unsigned solo[$];
    longint unsigned loaded[$];
    longint unsigned start_cycle;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    longint unsigned window;
    longint unsigned bound_cycles;
    int admissions;
    int samples = LargeSamples;
    real piece_cycles;
    real charged;
    real ceiling;
    real slack;
    void'($value$plusargs("samples=%d", samples));
    large_setup(4, 128);
    lite_write(FwAdmitWindow, LargeWindowBytes);
    media.shortage_carry = 1;
    env.media_shortage_bytes = LargeShortageBytes;

    $display("[%0d] %s: victim alone, %0d queue-depth-1 4 KiB Reads, media at %0d bytes per 1,000 cycles",
             env.cycle, name, samples, LargeShortageBytes);
    victim_reads_beside(samples, 1, copy);
    solo = latencies;

    // Tenant 1 is Hard at 6 bytes a cycle, below what the shortage leaves
    set_rate(1, 1, 16, 16, LargeBigRate, 0);
    if (copy) begin
      $display("[%0d] %s: tenant 1 runs Copies of 256 KiB, 64 MiB in all, in 64 KiB pieces", env.cycle, name);
      start_copies(64);
    end else begin
      $display("[%0d] %s: tenant 1 runs a Verify of 65,536 blocks of 4 KiB (256 MiB) in 64 KiB pieces", env.cycle,
               name);
      env.preload_blocks(1, 0, 2048);
      verify = make_blocks(2, OpVerify, 2, 0, 65535);
      submit_cvs(verify, StSuccess);
    end
    repeat (LargeWarmup) @(posedge clk);

    read_bytes = ns_read_bytes[1];
    write_bytes = ns_write_bytes[1];
    start_cycle = env.cycle;
    victim_reads_beside(samples, 1, copy);
    loaded = latencies;
    window = env.cycle - start_cycle;
    read_bytes = ns_read_bytes[1] - read_bytes;
    write_bytes = ns_write_bytes[1] - write_bytes;

    // A for a victim piece of 4 KiB with RATE_EN clear (c = 2^20) beside pieces that cost 2^20 or more
    admissions = 31 * (1 + 4 * 1);
    piece_cycles = real'(LargeWindowBytes) * 1000.0 / real'(LargeShortageBytes);
    bound_cycles = longint'(real'(admissions + 2) * piece_cycles) + 1400;
    figure({name, "_solo_p99"}, real'(percentile_99(solo)), "cycles", "reference", 1);
    figure({name, "_loaded_p99"}, real'(percentile_99(loaded)), "cycles", "reference", 1);
    figure({name, "_loaded_max"}, real'(max_of(loaded)), "cycles", $sformatf("at most %0d", bound_cycles),
           max_of(loaded) <= bound_cycles);
    figure({name, "_other_pieces_max"}, real'(max_of(other_pieces)), "pieces",
           $sformatf("at most %0d", admissions + 2), max_of(other_pieces) <= admissions + 2);

    // Charges of a Verify piece are its bytes, of a Copy piece its reads and its write at WRBWR 1.0
    charged = real'(read_bytes) + real'(write_bytes);
    ceiling = real'(LargeBigRate) * real'(window) / 1024.0;
    slack = real'(LargeBigRate) * 1056.0 / 1024.0 + (copy ? 131072.0 : 65536.0);
    $display("[%0d] %s: tenant 1 read %0d and wrote %0d bytes in %0d cycles, charged %0.0f against a ceiling of %0.0f",
             env.cycle, name, read_bytes, write_bytes, window, charged, ceiling);
    figure({name, "_large_charge_error"}, 100.0 * (charged - ceiling) / ceiling, "percent",
           $sformatf("at most %0.2f", 100.0 * slack / ceiling), charged <= ceiling + slack && charged > 0);

    // End the large command early. The namespace entry can't change while it has commands, so
    // the limit stays, and the shortage ends.
    env.media_shortage_bytes = 0;
    if (copy) end_copies();
    else begin
      longint unsigned lba = (ns_highest_read[1] | 15) + 9;
      env.media_uncorr[env.block_key(1, lba)] = 1;
      verify.allowed = '{StUnrecoveredRead};
      $display("[%0d] %s: Verify had read up to block %0d, block %0d made uncorrectable to end it",
               env.cycle, name, ns_highest_read[1], lba);
      wait_idle(200000);

      // The two pieces requested ahead of the failing one may still run
      if (verify.done && ns_highest_read[1] > (lba | 15) + 32)
        env.fail($sformatf("Verify read up to block %0d, more than two pieces past its failing block %0d",
                           ns_highest_read[1], lba));
    end
    wait_idle(200000);
  endtask

  // A Hard-limited tenant running 64 MiB of Copies in 4 KiB pieces, as the Hard byte runs
  task automatic test_copy_hard();
    /*verilator no_inline_task*/
    longint unsigned start_cycle;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    real charged;
    real ceiling;
    real error_pct;
    large_setup(0, 128);

    // RATE_BW 2276 is 1 GB/s, and WRBWR 24 (1.5) makes a piece of B bytes charge 2.5 B
    set_rate(1, 1, 24, 16, 2276, 0);
    $display("[%0d] copy_hard: Copies of 64 KiB, 64 MiB in all, in 4 KiB pieces, RATE_BW 2276, WRBWR 1.5",
             env.cycle);
    start_copies(16);
    repeat (LargeHardWarmup) @(posedge clk);
    read_bytes = ns_read_bytes[1];
    write_bytes = ns_write_bytes[1];
    start_cycle = env.cycle;
    for (int part = 1; part <= 4; part++) begin
      repeat (LargeHardWindow / 4) @(posedge clk);
      $display("[%0d] copy_hard: %0d of %0d cycles, %0d bytes written", env.cycle, part * LargeHardWindow / 4,
               LargeHardWindow, ns_write_bytes[1] - write_bytes);
    end
    read_bytes = ns_read_bytes[1] - read_bytes;
    write_bytes = ns_write_bytes[1] - write_bytes;
    charged = real'(read_bytes) + real'(write_bytes) * 24.0 / 16.0;
    ceiling = 2276.0 * real'(env.cycle - start_cycle) / 1024.0;
    error_pct = 100.0 * (charged - ceiling) / ceiling;
    $display("[%0d] copy_hard: read %0d bytes, wrote %0d bytes, charged %0.1f against a ceiling of %0.1f",
             env.cycle, read_bytes, write_bytes, charged, ceiling);
    figure("copy_hard_1g_4k_error", error_pct, "percent", "within 3", error_pct <= LargeHardTolerancePct &&
           error_pct >= -LargeHardTolerancePct);

    // Delete the SQ to end the Copies that have not started
    end_copies();
    wait_idle(200000);
  endtask

  // Victim runs beside a flood of 64 KiB commands, one piece each

  localparam int FloodLargeBuffers = 160;
  localparam int FloodLargeBlocks = 16;

  addr_t flood_buffer[FloodLargeBuffers][$];
  addr_t flood_list[FloodLargeBuffers];
  fxn_tb_cmd flood_large_owner[FloodLargeBuffers];

  // Sixteen pages behind one PRP list for each buffer. The pages are left unwritten, so they
  // read as the host model's address pattern and hold no memory of their own.
  task automatic flood_large_buffers();
    /*verilator no_inline_task*/
    foreach (flood_buffer[i]) begin
      addr_t list_pages[$];
      for (int p = 0; p < FloodLargeBlocks; p++) flood_buffer[i].push_back(env.alloc_pages(1));
      flood_list[i] = build_prp_list(flood_buffer[i], 0, list_pages);
    end
  endtask

  // A 64 KiB command on a buffer of its own, aligned to the 64 KiB granule
  function automatic fxn_tb_cmd io_on_buffer(int unsigned sqid, bit [7:0] opcode, int unsigned index);
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = 2;
    cmd.slba = FloodLargeBlocks * $urandom_range(0, 63);
    cmd.nlb = FloodLargeBlocks - 1;
    cmd.block_bytes = 4096;
    cmd.prp1 = flood_buffer[index][0];
    cmd.prp2 = flood_list[index];
    cmd.pages = flood_buffer[index];
    cmd.list_pages.push_back(flood_list[index]);

    // Give each block of a Write a fresh first word, so that every Write image is its own
    if (opcode == OpWrite)
      for (int p = 0; p < FloodLargeBlocks; p++) env.host_write_dword(flood_buffer[index][p], $urandom);
    return cmd;
  endfunction

  task automatic flood_large(bit [7:0] opcode);
    /*verilator no_inline_task*/
    int next = 0;
    while (flood_on) begin
      for (int q = 0; q < FloodQueues && flood_on; q++) begin
        fxn_tb_sq sq = env.sqs[2+q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        if (in_queue >= 4) continue;
        for (int k = 0; k < 4; k++) begin
          fxn_tb_cmd cmd;
          while (flood_large_owner[next] != null && !flood_large_owner[next].done) begin
            next = (next + 1) % FloodLargeBuffers;
            if (next == 0) @(posedge clk);
          end
          cmd = io_on_buffer(2 + q, opcode, next);
          flood_large_owner[next] = cmd;
          next = (next + 1) % FloodLargeBuffers;
          submit(cmd, k == 3);
          flood_submitted++;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic test_victim_large(bit [7:0] opcode);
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
    set_atomicity(1, 4, 0);
    flood_large_buffers();

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Reads", env.cycle, samples);
    victim_reads_beside(samples, 1, opcode == OpWrite);
    solo = latencies;
    solo_p99 = percentile_99(solo);
    $display("[%0d] victim alone: mean %0.0f, 99th percentile %0d cycles, mean %0.0f of them before its media request",
             env.cycle, mean_of(solo), solo_p99, mean_of(to_media));

    $display("[%0d] flood of 64 KiB %ss over %0d SQs, lock granules of 16 blocks", env.cycle, kind, FloodQueues);
    flood_on = 1;
    fork
      flood_large(opcode);
    join_none
    repeat (FloodWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_reads_beside(samples, 1, opcode == OpWrite);
    loaded = latencies;
    loaded_p99 = percentile_99(loaded);
    $display("[%0d] victim under the flood: mean %0.0f, 99th percentile %0d cycles, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(loaded), loaded_p99,
             65536.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media request and %0.0f after it, %0.1f flood pieces at the media meanwhile",
             env.cycle, mean_of(to_media), mean_of(loaded) - mean_of(to_media), mean_of(other_pieces));
    flood_on = 0;

    ratio = real'(loaded_p99) / real'(solo_p99);
    figure({test_name, "_solo_p99"}, real'(solo_p99), "cycles", "reference", 1);
    figure({test_name, "_loaded_p99"}, real'(loaded_p99), "cycles", "reference", 1);
    figure({test_name, "_p99_ratio"}, ratio, "times", "<2", ratio < 2.0);

    // Give the flood tenant its reset caps back for the drain, which is not measured. Below one
    // piece of credit it runs its pieces one at a time, about 5,600 cycles each, and its 160
    // outstanding commands took over 900,000 cycles to drain.
    if ($test$plusargs("flood_caps")) set_tenant(1, 192);
    wait_idle(400000);
  endtask
