// Many Copies of several tenants in flight, with Reads and Writes

  localparam int ManyTenants = 4;
  localparam int ManySourceBlocks = 2048;
  localparam int ManyDestFirst = 2048;
  localparam int ManyDestSlots = 8;
  localparam int ManyDestBlocks = 512;
  localparam int ManyIoFirst = 6144;
  localparam int ManyIoSlots = 32;
  localparam int ManyIoBlocks = 64;
  localparam bit [79:0] ManyRefBase = 80'h0000_0000_0000_4000_0000;

  bit stall_on;

  // Hold the media ports almost shut for long stretches, then let them run
  task automatic media_stalls();
    /*verilator no_inline_task*/
    int base = env.media_ready_percent;
    int stalls = 0;
    while (stall_on) begin
      repeat ($urandom_range(3000, 12000)) @(posedge clk);
      if (!stall_on) break;
      env.media_ready_percent = $urandom_range(0, 5);
      repeat ($urandom_range(1500, 6000)) @(posedge clk);
      env.media_ready_percent = base;
      stalls++;
    end
    env.note($sformatf("%0d media stalls", stalls));
  endtask

  // One namespace per tenant: 512 B, 4 KiB + 8 B separate, 512 + 8 B extended with Type 1,
  // and 4 KiB + 16 B separate with Type 2 and the 32b Guard
  task automatic copy_many_setup();
    /*verilator no_inline_task*/
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    for (int t = 0; t < ManyTenants; t++) begin
      set_tenant(t, 32);
      create_cq(t + 1, 128, 0, 0);
      create_sq(2 * t + 1, 64, t + 1, t);
      create_sq(2 * t + 2, 64, t + 1, t);
    end
    set_namespace(0, 0, 0, 0, 0, 8192);
    set_namespace(1, 1, 8, 0, 1, 8192);
    set_namespace(2, 0, 8, 1, 2, 8192);
    set_namespace(3, 1, 16, 0, 3, 8192);
    for (int n = 0; n < ManyTenants; n++) env.namespaces[n].granule_shift = 3;
    set_protection(0, 0);
    set_protection(1, 0);
    set_protection(2, 1);
    set_protection(3, 2, 1);
    env.preload_blocks(0, 0, ManySourceBlocks);
    env.preload_blocks(1, 0, ManySourceBlocks);
    preload_pi_tags(2, 0, ManySourceBlocks, 16'h5A3C, 0);
    preload_pi_tags(3, 0, ManySourceBlocks, 16'h5A3C, ManyRefBase);
    for (int n = 0; n < ManyTenants; n++) begin
      env.preload_blocks(n, ManyIoFirst, ManyIoSlots * ManyIoBlocks);
      if (n >= 2) preload_pi_tags(n, ManyIoFirst, ManyIoSlots * ManyIoBlocks, 16'h5A3C, 0);
    end

    // A few failing source blocks: uncorrectable ones, and spoiled Guards on the PI namespaces
    for (int n = 0; n < ManyTenants; n++)
    for (int i = 0; i < 2; i++) env.media_uncorr[env.block_key(n, $urandom_range(0, ManySourceBlocks - 1))] = 1;
    for (int n = 2; n < ManyTenants; n++) spoil_media_guard(n, $urandom_range(0, ManySourceBlocks - 1));
  endtask

  // A Copy of many short ranges into one destination slot
  function automatic fxn_tb_cmd many_copy(int unsigned tenant, int unsigned slot);
    fxn_tb_namespace space = env.namespaces[tenant];
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int range_count = space.lba4k ? $urandom_range(8, 32) : $urandom_range(16, 126);
    int most = space.lba4k ? 2 : 4;
    int unsigned format = (space.pi_type != 0) ? (space.guard32 ? 1 : 0) : $urandom_range(0, 1);
    bit [3:0] prinfor = 0;
    bit [3:0] prinfow = 0;
    longint unsigned sdlba = ManyDestFirst + ManyDestBlocks * slot + $urandom_range(0, 7);
    for (int r = 0; r < range_count; r++) begin
      int unsigned blocks = $urandom_range(1, most);
      longint unsigned slba = $urandom_range(0, ManySourceBlocks - blocks);
      bit [79:0] tag = (space.pi_type == 2) ? ManyRefBase + 80'(slba) : 80'(slba);
      ranges.push_back(cvs.source_range(slba, blocks, tag, 16'h5A3C, 16'hFFFF));
    end
    if (space.pi_type != 0) begin
      prinfor = 4'b0100 | 4'($urandom_range(0, 1) << 1) | 4'($urandom_range(0, 1));
      prinfow = ($urandom_range(0, 2) != 0) ? 4'b1000 : 4'b0000;
    end
    cmd = make_copy(2 * tenant + 1 + $urandom_range(0, 1), tenant + 1, sdlba, ranges, format, prinfor, prinfow,
                    8 * $urandom_range(0, 511));
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    if (space.pi_type == 2) env.set_initial_ref(space, cmd, ManyRefBase + 80'(sdlba));
    else cmd.cdw14 = 32'(sdlba);
    if ($urandom_range(0, 3) == 0) cmd.fua = 1;
    if ($urandom_range(0, 3) == 0) cmd.limited_retry = 1;
    return cmd;
  endfunction

  // A Read or Write in one slot of the I/O region, PI generated on Write and the Guard checked on Read
  function automatic fxn_tb_cmd many_io(int unsigned tenant, int unsigned slot, bit write);
    fxn_tb_namespace space = env.namespaces[tenant];
    int unsigned most = space.lba4k ? 8 : 32;
    int unsigned nlb = $urandom_range(0, most - 1);
    longint unsigned slba = ManyIoFirst + ManyIoBlocks * slot + $urandom_range(0, ManyIoBlocks - 1 - nlb);
    bit [3:0] prinfo = (space.pi_type == 0) ? 4'b0000 : (write ? 4'b1000 : 4'b0100);
    fxn_tb_cmd cmd = make_io(2 * tenant + 1 + $urandom_range(0, 1), write ? OpWrite : OpRead, tenant + 1, slba, nlb,
                             4 * $urandom_range(0, 1023), 0, prinfo);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    if (space.pi_type == 2) env.set_initial_ref(space, cmd, 80'(slba));
    else cmd.cdw14 = 32'(slba);
    return cmd;
  endfunction

  task automatic test_copy_crowd(int count);
    /*verilator no_inline_task*/
    fxn_tb_cmd dest_holder[ManyTenants][ManyDestSlots];
    fxn_tb_cmd io_holder[ManyTenants][ManyIoSlots];
    fxn_tb_cmd copies[$];
    int copy_count = 0;
    int io_count = 0;
    int most_copies = 0;
    int failed = 0;
    env.verbosity = 0;
    copy_many_setup();
    stall_on = 1;
    fork
      media_stalls();
    join_none

    $display("[%0d] copy_many: %0d commands, Copies of 8 to 126 ranges on four tenants, with Reads and Writes",
             env.cycle, count);
    for (int i = 0; i < count; i++) begin
      int tenant = $urandom_range(0, ManyTenants - 1);
      fxn_tb_cmd cmd;
      int alive = 0;
      if ($urandom_range(0, 99) < 45) begin
        int slot = $urandom_range(0, ManyDestSlots - 1);
        while (dest_holder[tenant][slot] != null && !dest_holder[tenant][slot].done) begin
          for (int q = 1; q <= 2 * ManyTenants; q++) if (env.sqs[q].tail != env.sqs[q].tail_rung) ring_sq(q);
          repeat (50) @(posedge clk);
          slot = $urandom_range(0, ManyDestSlots - 1);
        end
        cmd = many_copy(tenant, slot);
        dest_holder[tenant][slot] = cmd;
        copies.push_back(cmd);
        copy_count++;
      end else begin
        int slot = $urandom_range(0, ManyIoSlots - 1);
        while (io_holder[tenant][slot] != null && !io_holder[tenant][slot].done) begin
          for (int q = 1; q <= 2 * ManyTenants; q++) if (env.sqs[q].tail != env.sqs[q].tail_rung) ring_sq(q);
          repeat (50) @(posedge clk);
          slot = $urandom_range(0, ManyIoSlots - 1);
        end
        cmd = many_io(tenant, slot, $urandom_range(0, 1));
        io_holder[tenant][slot] = cmd;
        io_count++;
      end
      submit(cmd, $urandom_range(0, 3) == 0);
      foreach (copies[c]) if (!copies[c].done) alive++;
      if (alive > most_copies) most_copies = alive;
      if (i % 40 == 39)
        $display("[%0d] %0d commands submitted, %0d completed, %0d Copies alive", env.cycle, i + 1, env.completions,
                 alive);
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(10, 400)) @(posedge clk);
    end
    for (int q = 1; q <= 2 * ManyTenants; q++) ring_sq(q);
    wait_idle(600000);
    stall_on = 0;

    foreach (copies[c]) if (copies[c].done && copies[c].status != StSuccess) failed++;
    $display("[%0d] copy_many: %0d Copies (%0d failed at a range), %0d Reads and Writes, at most %0d Copies alive at once",
             env.cycle, copy_count, failed, io_count, most_copies);
    if (failed == 0) env.fail("no Copy failed at a range, so DW0 was never checked");
  endtask
