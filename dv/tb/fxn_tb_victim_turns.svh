// Held victim pieces beside a one-turn flood

  localparam int TurnVictimBlocks = 16;

  // Time one 64 KiB Read at a time, one piece each, from its doorbell write to its CQE. Every
  // other one starts 32 bytes into its page, so a paused piece writes a shared line twice.
  task automatic victim_long_reads(int samples);
    /*verilator no_inline_task*/
    latencies.delete();
    to_media.delete();
    for (int i = 0; i < samples; i++) begin
      longint unsigned slba = TurnVictimBlocks * $urandom_range(0, 256 / TurnVictimBlocks - 1);
      fxn_tb_cmd cmd = make_io(1, OpRead, 1, slba, TurnVictimBlocks - 1, (i % 2) ? 32 : 0);
      longint unsigned rung;
      submit(cmd, 0);
      victim_media_cycle = 0;
      ring_sq(1);
      rung = env.cycle;
      while (!cmd.done) @(posedge clk);
      latencies.push_back(cmd.done_cycle - rung);
      to_media.push_back((victim_media_cycle > rung) ? victim_media_cycle - rung : 0);
      if (i % 10 == 9)
        $display("[%0d] %0d victim 64 KiB Reads done, the last in %0d cycles", env.cycle, i + 1,
                 latencies[i]);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
  endtask

  task automatic test_victim_64k_beside_4k();
    /*verilator no_inline_task*/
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

    // Make each victim Read one piece
    set_atomicity(0, 4, 0);

    $display("[%0d] victim alone: %0d queue-depth-1 64 KiB Reads", env.cycle, samples);
    victim_long_reads(samples);
    solo = latencies;
    solo_p99 = percentile_99(solo);
    $display("[%0d] victim alone: mean %0.0f, 99th percentile %0d cycles, mean %0.0f before its media request",
             env.cycle, mean_of(solo), solo_p99, mean_of(to_media));

    $display("[%0d] flood of 4 KiB Reads over %0d SQs", env.cycle, FloodQueues);
    flood_on = 1;
    fork
      flood(OpRead);
    join_none
    repeat (FloodWarmup) @(posedge clk);
    flood_start = env.cycle;
    flood_done = env.completions;
    victim_long_reads(samples);
    loaded = latencies;
    loaded_p99 = percentile_99(loaded);
    $display("[%0d] victim under the flood: mean %0.0f, 99th percentile %0d cycles, flood at %0.1f bytes a cycle",
             env.cycle, mean_of(loaded), loaded_p99,
             4096.0 * real'(env.completions - flood_done - samples) / real'(env.cycle - flood_start));
    $display("[%0d] victim under the flood: mean %0.0f cycles before its media request and %0.0f after it",
             env.cycle, mean_of(to_media), mean_of(loaded) - mean_of(to_media));
    flood_on = 0;

    ratio = real'(loaded_p99) / real'(solo_p99);
    figure({test_name, "_solo_p99"}, real'(solo_p99), "cycles", "reference", 1);
    figure({test_name, "_loaded_p99"}, real'(loaded_p99), "cycles", "reference", 1);
    figure({test_name, "_p99_ratio"}, ratio, "times", "<2", ratio < 2.0);
    wait_idle(400000);
  endtask
