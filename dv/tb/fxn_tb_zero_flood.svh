// Write Zeroes with PRACT flood

  // Count each tenant's zero pieces between their write request and their last data beat
  bit zero_watch[NamespaceCount];
  int zero_open[int];
  int zero_tag_tenant[int];
  int zero_open_most;

  always @(posedge clk) begin
    if (med_req_valid && med_req_ready && med_req_op == 4'(MediaWrite) && zero_watch[med_req_ns]) begin
      automatic int tenant = env.namespaces[med_req_ns].tenant;
      zero_tag_tenant[med_req_tag] = tenant;
      zero_open[tenant] = zero_open.exists(tenant) ? zero_open[tenant] + 1 : 1;
      if (zero_open[tenant] > zero_open_most) zero_open_most = zero_open[tenant];
    end
    if (med_wr_tvalid && med_wr_tready && med_wr_tlast && zero_tag_tenant.exists(med_wr_tid)) begin
      zero_open[zero_tag_tenant[med_wr_tid]]--;
      zero_tag_tenant.delete(med_wr_tid);
    end
  end

  localparam int ZeroFloodBlocks = 16;
  localparam bit [15:0] ZeroFloodAppTag = 16'h7E11;

  // Keep four 64 KiB Write Zeroes with PRACT waiting in each flood SQ until flood_on clears. Half
  // of them start inside a granule, so they are two pieces.
  task automatic zero_flood();
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[1];
    while (flood_on) begin
      for (int q = 0; q < FloodQueues && flood_on; q++) begin
        fxn_tb_sq sq = env.sqs[2+q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        if (in_queue >= 4) continue;
        for (int k = 0; k < 4; k++) begin
          longint unsigned slba = 8 * $urandom_range(0, space.nsze / 8 - 2);
          fxn_tb_cmd cmd = make_blocks(2 + q, OpWriteZeroes, 2, slba, ZeroFloodBlocks - 1,
                                       1'($urandom_range(0, 1)), 4'b1000);
          cmd.cdw15 = {16'h0, ZeroFloodAppTag};
          submit(cmd, k == 3);
          flood_submitted++;
        end
      end
      @(posedge clk);
    end
  endtask

  // Time one 4 KiB Write at a time from its doorbell write to its CQE in host memory
  task automatic victim_writes(int samples);
    /*verilator no_inline_task*/
    latencies.delete();
    for (int i = 0; i < samples; i++) begin
      fxn_tb_cmd cmd = make_io(1, OpWrite, 1, $urandom_range(0, 255), 0);
      longint unsigned rung;
      submit(cmd, 0);
      ring_sq(1);
      rung = env.cycle;
      while (!cmd.done) @(posedge clk);
      latencies.push_back(cmd.done_cycle - rung);
      if (i % 50 == 49) $display("[%0d] %0d victim Writes done, the last in %0d cycles", env.cycle, i + 1,
                                 latencies[i]);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
  endtask

  // Victim Writes of tenant 0 beside tenant 1's Write Zeroes with PRACT on a Type 1 namespace of
  // 4 KiB + 8 B blocks in 64 KiB granules
  task automatic test_victim_zeroes();
    /*verilator no_inline_task*/
    longint unsigned solo[$];
    longint unsigned loaded[$];
    longint unsigned solo_p99;
    longint unsigned loaded_p99;
    longint unsigned flood_start;
    longint unsigned zeroed_start;
    real ratio;
    real rate;
    int samples = VictimSamples;
    void'($value$plusargs("samples=%d", samples));
    victim_setup();
    set_namespace(1, 1, 8, 0, 1, 1 << 16, 0, 32'hDEAD_BEEF, 1, 1);
    set_atomicity(1, 4, 0);
    set_buckets(1, 512, 9);
    zero_watch[1] = 1;

    $display("[%0d] victim alone: %0d queue-depth-1 4 KiB Writes", env.cycle, samples);
    victim_writes(samples);
    solo = latencies;
    solo_p99 = percentile_99(solo);
    $display("[%0d] victim alone: mean %0.0f, 99th percentile %0d cycles", env.cycle, mean_of(solo),
             solo_p99);

    $display("[%0d] flood of 64 KiB Write Zeroes with PRACT over %0d SQs", env.cycle, FloodQueues);
    flood_on = 1;
    fork
      zero_flood();
    join_none
    repeat (FloodWarmup) @(posedge clk);
    flood_start = env.cycle;
    zeroed_start = cvs.zero_blocks_done;
    victim_writes(samples);
    loaded = latencies;
    loaded_p99 = percentile_99(loaded);
    rate = 4096.0 * real'(cvs.zero_blocks_done - zeroed_start) / real'(env.cycle - flood_start);
    $display("[%0d] victim under the flood: mean %0.0f, 99th percentile %0d cycles, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(loaded), loaded_p99, rate);
    flood_on = 0;

    ratio = real'(loaded_p99) / real'(solo_p99);
    figure({test_name, "_solo_p99"}, real'(solo_p99), "cycles", "reference", 1);
    figure({test_name, "_loaded_p99"}, real'(loaded_p99), "cycles", "reference", 1);
    figure({test_name, "_p99_ratio"}, ratio, "times", "<2", ratio < 2.0);
    figure({test_name, "_flood_rate"}, rate, "bytes a cycle", "reference", 1);
    figure({test_name, "_zero_pieces_open"}, real'(zero_open_most), "pieces", "at most 1",
           zero_open_most <= 1);
    wait_idle(400000);
    $display("[%0d] %0d zero write requests matched, %0d blocks checked", env.cycle, cvs.zero_requests,
             cvs.zero_blocks_done);
    if (cvs.zero_requests == 0) env.fail("no write request of a Write Zeroes with PRACT was seen");
  endtask

  // Zero pieces of two tenants in turn, and atomic Writes and Write Zeroes with PRACT across a
  // granule edge inside multi-piece commands of the other kind
  task automatic test_zeroes_pract_turns();
    /*verilator no_inline_task*/
    fxn_tb_cmd zeroes[$];
    int whole_new = 0;
    int whole_old = 0;
    bit both_seen = 0;
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(0, 32);
    set_tenant(1, 32);
    for (int n = 0; n < 3; n++) begin
      set_namespace(n, 1, 8, 0, (n == 2) ? 1 : 0, 1 << 16, 0, 32'hDEAD_BEEF, 1, 1);
      set_atomicity(n, 4, 7);
      set_buckets(n, 256 * n, 8);
      zero_watch[n] = 1;
    end
    create_cq(1, 64, 1, 1);
    for (int q = 1; q <= 4; q++) create_sq(q, 16, 1, (q == 3) ? 1 : 0);

    env.note("1 MiB Write Zeroes with PRACT in two namespaces of tenant 0 and one of tenant 1");
    zero_open_most = 0;
    for (int n = 0; n < 3; n++) begin
      fxn_tb_cmd cmd = make_blocks(n + 1, OpWriteZeroes, n + 1, 4096, 255, n == 1, 4'b1000);
      cmd.cdw15 = {16'h0, ZeroFloodAppTag};
      submit(cmd);
      zeroes.push_back(cmd);
    end
    while (!(zeroes[0].done && zeroes[1].done && zeroes[2].done)) begin
      @(posedge clk);
      if (zero_open.exists(0) && zero_open.exists(1) && zero_open[0] == 1 && zero_open[1] == 1) both_seen = 1;
    end
    wait_idle();
    $display("[%0d] three Write Zeroes done, at most %0d zero piece of a tenant open, tenants overlapped: %0d",
             env.cycle, zero_open_most, both_seen);
    if (zero_open_most != 1) env.fail($sformatf("%0d zero pieces of one tenant were open at once", zero_open_most));
    if (!both_seen) env.fail("the zero pieces of the two tenants never ran side by side");

    env.note("atomic Writes of 8 blocks across a granule edge inside Write Zeroes of 4 pieces");
    for (int round = 0; round < 12; round++) begin
      longint unsigned base = 8192 + 128 * round;
      int crossing = 1 + round % 3;
      fxn_tb_cmd zero = make_blocks(1, OpWriteZeroes, 1, base, 63, 0, 4'b1000);
      fxn_tb_cmd write = make_io(2, OpWrite, 1, base + 16 * crossing - 4, 7, 0, 0, 4'b1000);
      int matched = 0;
      zero.cdw15 = {16'h0, ZeroFloodAppTag};
      if (round % 2 == 0) begin
        submit(zero);
        repeat ($urandom_range(0, 400)) @(posedge clk);
        submit(write);
      end else begin
        submit(write);
        repeat ($urandom_range(0, 400)) @(posedge clk);
        submit(zero);
      end
      wait_idle();
      for (int unsigned b = 0; b <= write.nlb; b++)
      if (env.same_bytes(env.media_block(0, write.slba + b), write.write_image[b])) matched++;
      if (matched == write.nlb + 1) whole_new++;
      else if (matched == 0) whole_old++;
      else env.fail($sformatf("round %0d: %0d of the 8 blocks of %s hold its data, the rest are zeroed",
                              round, matched, write.describe()));
    end
    $display("[%0d] atomic Writes seen whole: %0d last, %0d overwritten by the zeroes", env.cycle,
             whole_new, whole_old);

    env.note("Write Zeroes of 8 blocks across a granule edge inside Writes of 4 pieces");
    whole_new = 0;
    whole_old = 0;
    for (int round = 0; round < 8; round++) begin
      longint unsigned base = 12288 + 128 * round;
      int crossing = 1 + round % 3;
      fxn_tb_cmd write = make_io(2, OpWrite, 1, base, 63, 0, 0, 4'b1000);
      fxn_tb_cmd zero = make_blocks(1, OpWriteZeroes, 1, base + 16 * crossing - 4, 7, 0, 4'b1000);
      int zeroed = 0;
      zero.cdw15 = {16'h0, ZeroFloodAppTag};
      if (round % 2 == 0) begin
        submit(write);
        repeat ($urandom_range(0, 400)) @(posedge clk);
        submit(zero);
      end else begin
        submit(zero);
        repeat ($urandom_range(0, 400)) @(posedge clk);
        submit(write);
      end
      wait_idle();
      for (int unsigned b = 0; b <= zero.nlb; b++)
      if (env.same_bytes(env.media_block(0, zero.slba + b), cvs.zero_image(zero, b))) zeroed++;
      if (zeroed == zero.nlb + 1) whole_new++;
      else if (zeroed == 0) whole_old++;
      else env.fail($sformatf("round %0d: %0d of the 8 blocks of %s are zeroed, the rest hold Write data",
                              round, zeroed, zero.describe()));
    end
    $display("[%0d] one-piece Write Zeroes seen whole: %0d last, %0d overwritten by the Writes", env.cycle,
             whole_new, whole_old);

    env.note("a zero piece left waiting for Hard tokens by a deleted SQ frees its tenant at the abort");
    begin
      fxn_tb_cmd drain = make_io(2, OpWrite, 2, 16384, 15, 0, 0, 4'b1000);
      fxn_tb_cmd doomed;
      fxn_tb_cmd waiting;
      longint unsigned deleted_at;
      longint unsigned first_write = 0;
      int pieces_before = cvs.zero_requests;
      // Empty the Hard byte bucket of namespace 2 (8 bytes a cycle, 8 KiB deep) with one 64 KiB Write,
      // so the next piece there waits about 7,000 cycles for tokens
      set_rate(1, 1, 16, 16, 8192, 0);
      create_sq(5, 16, 1, 0);
      submit(drain);
      wait_idle();
      doomed = make_blocks(5, OpWriteZeroes, 2, 20480, 15, 0, 4'b1000);
      doomed.cdw15 = {16'h0, ZeroFloodAppTag};
      submit(doomed);
      doomed.allow(StAbortSqDeletion);
      repeat (300) @(posedge clk);
      // Keep the tenant's zero pieces running past the stale grant's drop, which must free nothing
      waiting = make_blocks(1, OpWriteZeroes, 1, 20480, 255, 0, 4'b1000);
      waiting.cdw15 = {16'h0, ZeroFloodAppTag};
      submit(waiting);
      zero_open_most = 0;
      qcmd_start(QopDeleteSq, 5);
      deleted_at = env.cycle;
      expect_event(EvSqDeleted, 5, 200000);
      expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd5});
      env.sqs[5].exists = 0;
      while (!waiting.done && env.cycle < deleted_at + 200000) begin
        @(posedge clk);
        if (first_write == 0 && cvs.zero_requests > pieces_before) first_write = env.cycle;
      end
      wait_idle();
      $display("[%0d] %s ended with %s; the zero piece of namespace 1 was requested %0d cycles after the delete started",
               env.cycle, doomed.describe(), status_name(doomed.status), first_write - deleted_at);
      if (doomed.status != StAbortSqDeletion) env.fail("the Write Zeroes of the deleted SQ was not aborted");
      for (int unsigned b = 0; b <= doomed.nlb; b++)
      if (!env.block_deallocated(1, doomed.slba + b))
        env.fail($sformatf("%s was aborted but wrote block %0d", doomed.describe(), doomed.slba + b));
      if (first_write == 0 || first_write >= deleted_at + 2000)
        env.fail("the zero piece of namespace 1 waited for the stale grant of namespace 2");
      if (zero_open_most != 1)
        env.fail($sformatf("%0d zero pieces of tenant 0 were open at once after the abort", zero_open_most));
      set_rate(1, 0, 16, 16, 0, 0);
    end
    $display("[%0d] %0d zero write requests matched, %0d blocks checked", env.cycle, cvs.zero_requests,
             cvs.zero_blocks_done);
  endtask
