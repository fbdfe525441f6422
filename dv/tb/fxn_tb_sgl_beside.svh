// One-block commands beside long SGL walks

  // Cycle budget of a test of this file
  function automatic bit budget_sgl_beside(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "sgl_walk_beside_read", "sgl_walk_beside_write": budget = 215000;
      "sgl_walk_zero_blocks": budget = 730000;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic run_test_sgl_beside(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "sgl_walk_beside_read": fork
        test_sgl_walk_beside(OpRead, 0);
      join
      "sgl_walk_beside_write": fork
        test_sgl_walk_beside(OpWrite, 0);
      join
      "sgl_walk_zero_blocks": fork
        test_sgl_walk_beside(OpRead, 1);
      join
      default: found = 0;
    endcase
  endtask

  localparam int WalkSoloSamples = 5;
  localparam int WalkOtherStart = 3000;

  // 8,192 Data Blocks of 8 bytes, each on a host line of its own
  localparam int WalkShortCount = 8192;
  localparam int WalkShortBytes = 8;

  // Eight 8 KiB Data Blocks, each behind 4,096 Data Blocks of length zero
  localparam int WalkLongCount = 8;
  localparam int WalkLongBytes = 8192;
  localparam int WalkEmptyCount = 4096;

  // A one-piece Read of the empty blocks shape, chained in segments of 255 Data Blocks and a link
  // The empty blocks point at random dwords of a page that no command owns, so the host model
  // fails any write that one of them causes.
  function automatic fxn_tb_cmd empty_blocks_read(int unsigned sqid, int unsigned nsid, longint unsigned slba);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    addr_t unused = env.alloc_pages(1);
    cmd.sqid = sqid;
    cmd.opcode = OpRead;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = WalkLongCount * WalkLongBytes / space.block_bytes() - 1;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = 0;
    cmd.extended = 0;
    cmd.psdt = 2'b01;
    fill_host(unused, PageBytes);
    for (int b = 0; b < WalkLongCount; b++) begin
      addr_t address = sgl_place(WalkLongBytes);
      for (int e = 0; e < WalkEmptyCount; e++)
      descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock,
                                               unused + 4 * $urandom_range(0, PageBytes / 4 - 1), 0));
      fill_host(address, WalkLongBytes);
      descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, WalkLongBytes));
    end
    sgl_set_first(cmd, sgl_chain(descs, 256));
    env.note($sformatf("data SGL of %0d Data Blocks of %0d bytes, each behind %0d of length zero, in %0d segments for %s",
                       WalkLongCount, WalkLongBytes, WalkEmptyCount, sgl_segments.size(), cmd.describe()));
    return cmd;
  endfunction

  // Submit tenant 1's one-block PRP command and return its latency from its doorbell to its CQE
  task automatic walk_other(bit [7:0] opcode, output longint unsigned latency);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = make_io(2, opcode, 2, $urandom_range(0, 255), 0);
    longint unsigned rung;
    submit_expect(cmd, StSuccess);
    rung = env.cycle;
    while (!cmd.done) @(posedge clk);
    latency = cmd.done_cycle - rung;
  endtask

  // Namespace 1 of tenant 0 in granules of 128 blocks, namespace 2 of tenant 1, both of 512-byte
  // blocks, and an SQ of 64 entries for each tenant. Tenant 0's long Read of one 64 KiB piece
  // starts at cycle 0, and tenant 1's one-block command at cycle 3,000.
  task automatic test_sgl_walk_beside(bit [7:0] opcode, bit empty_blocks);
    /*verilator no_inline_task*/
    string what = (opcode == OpRead) ? "Read" : "Write";
    longint unsigned solo[$];
    longint unsigned beside;
    longint unsigned start;
    fxn_tb_cmd walk;
    real solo_mean;
    real ratio;
    basic_setup();
    set_atomicity(0, 7, 0);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_cq(2, 64, 1, 1);
    create_sq(2, 64, 2, 1);
    env.preload_blocks(0, 0, 256);
    env.preload_blocks(1, 0, 256);

    // Time tenant 1 alone
    $display("[%0d] tenant 1 alone: %0d one-block PRP %ss", env.cycle, WalkSoloSamples, what);
    for (int i = 0; i < WalkSoloSamples; i++) begin
      longint unsigned latency;
      walk_other(opcode, latency);
      solo.push_back(latency);
      $display("[%0d] tenant 1's %s %0d alone took %0d cycles", env.cycle, what, i + 1, latency);
      repeat ($urandom_range(20, 200)) @(posedge clk);
    end
    solo_mean = mean_of(solo);
    wait_idle(10000);

    // Start the long walk, then tenant 1's command
    if (empty_blocks) walk = empty_blocks_read(1, 1, 0);
    else walk = long_sgl_read(1, 1, 0, WalkShortCount, WalkShortBytes);
    start = env.cycle;
    submit_expect(walk, StSuccess);
    $display("[%0d] tenant 0's Read of one 64 KiB piece rung, tenant 1's %s follows at cycle %0d", env.cycle, what,
             WalkOtherStart);
    while (env.cycle < start + WalkOtherStart) @(posedge clk);
    walk_other(opcode, beside);
    $display("[%0d] tenant 1's %s beside the walk took %0d cycles, tenant 0's Read %s", env.cycle, what, beside,
             walk.done ? "already done" : "still running");
    while (!walk.done) @(posedge clk);
    $display("[%0d] tenant 0's Read completed %0d cycles after its submission", env.cycle, walk.done_cycle - start);

    ratio = real'(beside) / solo_mean;
    figure({test_name, "_alone"}, solo_mean, "cycles", "reference", 1);
    figure({test_name, "_beside"}, real'(beside), "cycles", "reference", 1);
    figure({test_name, "_ratio"}, ratio, "times", "<2", ratio < 2.0);
  endtask
