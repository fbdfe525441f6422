// Controller reset with Copy, Verify and space management in flight

  // Every block of a range holds its old image, or every block its new one, or for a command that
  // can be cut, a run of new blocks from its start and old ones after it
  function automatic string whole_or_none(bit new_blocks[$], bit may_cut);
    int fresh = 0;
    int run = 0;
    foreach (new_blocks[i]) fresh += new_blocks[i];
    while (run < new_blocks.size() && new_blocks[run]) run++;
    if (fresh == 0) return "untouched";
    if (fresh == new_blocks.size()) return "done";
    if (may_cut && run == fresh) return $sformatf("cut, %0d of %0d blocks new", fresh, new_blocks.size());
    return $sformatf("torn, %0d of %0d blocks new", fresh, new_blocks.size());
  endfunction

  // Outcome of a command that a controller reset may have cut: done, untouched or torn
  function automatic string reset_outcome(fxn_tb_cmd cmd);
    bit new_blocks[$];
    case (cmd.opcode)
      OpWriteZeroes:
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + b);
        bit dealloc = env.block_deallocated(cmd.ns_index, cmd.slba + b);
        if (!dealloc && cvs.zero_block(now)) new_blocks.push_back(1);
        else if (dealloc == cmd.old_dealloc[b] && env.same_bytes(now, cmd.old_image[b])) new_blocks.push_back(0);
        else return $sformatf("block %0d holds neither zeroes nor its old data", cmd.slba + b);
      end
      OpDsm:
      foreach (cmd.detail.ranges[r])
      for (longint unsigned b = 0; b < cmd.detail.ranges[r].blocks; b++)
        new_blocks.push_back(env.block_deallocated(cmd.ns_index, cmd.detail.ranges[r].slba + b));
      OpCopy:
      for (longint unsigned d = 0; d < cmd.detail.total_blocks; d++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + d);
        bit dealloc = env.block_deallocated(cmd.ns_index, cmd.slba + d);
        if (!dealloc && env.same_bytes(now, cmd.detail.dest_new[d])) new_blocks.push_back(1);
        else if (dealloc == cmd.detail.dest_old_dealloc[d] && env.same_bytes(now, cmd.detail.dest_old[d]))
          new_blocks.push_back(0);
        else return $sformatf("destination block %0d holds neither its source nor its old data", cmd.slba + d);
      end
      OpWrite:
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + b);
        if (env.same_bytes(now, cmd.write_image[b])) new_blocks.push_back(1);
        else if (env.same_bytes(now, cmd.old_image[b])) new_blocks.push_back(0);
        else return $sformatf("block %0d holds neither its new nor its old data", cmd.slba + b);
      end
      default: return "untouched";
    endcase
    // Writes and Copies run in pieces, so a stop can cut them
    return whole_or_none(new_blocks, cmd.opcode == OpWrite || cmd.opcode == OpCopy);
  endfunction

  // Commands of every kind, each kind on a namespace of its own, and behind a Hard command
  // limit on namespace 2
  task automatic cvs_reset_load(ref fxn_tb_cmd running[$], ref fxn_tb_cmd held[$]);
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;

    // A Verify of 2,048 blocks, a Copy of 64 ranges, Write Zeroes, a deallocate of 16 ranges
    // and Writes
    cmd = make_blocks(1, OpVerify, 1, 0, 2047);
    submit(cmd, 0);
    running.push_back(cmd);
    ranges.delete();
    for (int r = 0; r < 64; r++) ranges.push_back(cvs.source_range(1024 + 12 * r + r % 3, 4));
    cmd = make_copy(1, 3, 2048, ranges, 1, 0, 0, 64 * $urandom_range(0, 63));
    submit(cmd, 0);
    running.push_back(cmd);
    cmd = make_blocks(1, OpWriteZeroes, 4, 2400, 63, 1);
    submit(cmd, 0);
    running.push_back(cmd);
    ranges.delete();
    for (int r = 0; r < 16; r++) ranges.push_back(cvs.source_range(2600 + 10 * r, 1 + r % 8));
    cmd = make_dsm(1, 5, ranges, 1, 16 * $urandom_range(0, 255));
    submit(cmd, 0);
    running.push_back(cmd);
    for (int i = 0; i < 6; i++) begin
      cmd = make_io(1, OpWrite, 6, 3000 + 16 * i, 15);
      submit(cmd, i == 5);
      running.push_back(cmd);
    end

    // Namespace 2 admits one command and then owes a command for 16,384 cycles, so the Verify,
    // Write Zeroes and Write behind it have issued no piece when CC.EN clears. The Copy and the
    // deallocate behind those may have read their lists, and then run to their end.
    cmd = make_blocks(2, OpWriteZeroes, 2, 0, 15);
    submit(cmd, 0);
    running.push_back(cmd);
    cmd = make_blocks(2, OpVerify, 2, 0, 255);
    submit(cmd, 0);
    held.push_back(cmd);
    cmd = make_blocks(2, OpWriteZeroes, 2, 500, 15);
    submit(cmd, 0);
    held.push_back(cmd);
    cmd = make_io(2, OpWrite, 2, 600, 7);
    submit(cmd, 0);
    held.push_back(cmd);
    ranges.delete();
    ranges.push_back(cvs.source_range(100, 8));
    ranges.push_back(cvs.source_range(300, 8));
    cmd = make_copy(2, 2, 200, ranges);
    submit(cmd, 0);
    running.push_back(cmd);
    ranges.delete();
    ranges.push_back(cvs.source_range(400, 16));
    cmd = make_dsm(2, 2, ranges);
    submit(cmd, 1);
    running.push_back(cmd);
  endtask

  task automatic test_cvs_ctrl_reset();
    /*verilator no_inline_task*/
    fxn_tb_cmd running[$];
    fxn_tb_cmd held[$];
    fxn_tb_cmd cmd;
    fxn_tb_source_range ranges[$];
    bit [31:0] status;
    int done_count = 0;
    basic_setup();
    set_tenant(0, 64);
    set_atomicity(0, 4, 0);
    set_namespace(1, 1, 0, 0, 0, 4096);
    for (int n = 2; n <= 5; n++) begin
      set_namespace(n, 0, 0, 0, 0, 4096);
      set_atomicity(n, 4, 0);
      env.preload_blocks(n, 0, 4096);
    end
    create_sq(2, 64, 1, 0);
    env.preload_blocks(0, 0, 4096);
    env.preload_blocks(1, 0, 1024);

    // RATE_IOPS 64 refills one command in 16,384 cycles, WRIOPSR 1.0
    set_rate(1, 1, 16, 16, 0, 64);
    env.media_read_latency = 400;
    env.media_write_latency = 300;

    env.note("Copy, Verify, Write Zeroes, deallocate and Writes on six namespaces, one of them Hard-limited");
    cvs_reset_load(running, held);
    foreach (running[i]) running[i].may_vanish = 1;
    foreach (held[i]) held[i].may_vanish = 1;
    repeat (2450) @(posedge clk);

    // A second Write Zeroes reaches the SQ just before the reset
    cmd = make_blocks(1, OpWriteZeroes, 4, 2500, 31);
    submit(cmd, 1);
    cmd.may_vanish = 1;
    running.push_back(cmd);

    env.note("clear CC.EN with the commands in flight");
    consumer_enable = 0;
    lite_write(RegCc, 32'h0046_0000);
    repeat (2) @(posedge clk);
    watch_sq_fetch = 1;
    watch_new_msix = 1;
    repeat (env.host_write_latency + 100) @(posedge clk);
    watch_new_cqe = 1;
    env.discard_completions = 1;

    // Poll CSTS back to back, so that the access after the one that sees RDY clear comes at once
    env.note("wait for CSTS.RDY to clear, then check the ports and the media");
    lite_gap_max = 0;
    wait_csts(0, 1, 300000, 0);
    expect_ports_idle("CSTS.RDY clear");
    foreach (running[i]) begin
      string outcome = reset_outcome(running[i]);
      if (running[i].done) done_count++;
      env.note($sformatf("%s: %s", running[i].describe(), outcome));
      if (outcome != "done" && outcome != "untouched" && outcome.substr(0, 2) != "cut")
        env.fail($sformatf("%s after the controller reset: %s", running[i].describe(), outcome));
    end
    foreach (held[i]) begin
      string outcome = reset_outcome(held[i]);
      env.note($sformatf("%s: %s", held[i].describe(), outcome));
      if (outcome != "untouched")
        env.fail($sformatf("%s waited for tokens when CC.EN cleared, so it must be aborted untouched, but it is %s",
                           held[i].describe(), outcome));
    end
    env.note($sformatf("%0d commands had their CQE before CC.EN cleared", done_count));
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;

    // Enable again with the next access after CSTS.RDY reads 0, and ring the admin SQ at once
    env.note("enable again at once and ring the admin doorbell");
    clear_watches();
    consumer_enable = 1;
    env.discard_completions = 0;
    host_enable();
    cmd = make_admin(8'h06);
    submit(cmd, 1);
    lite_gap_max = 3;
    expect_event(EvCtrlStopped, 0, 20000);
    expect_event(EvCtrlCleared, 0, 20000);
    wait_idle();
    lite_expect(FwCtrlState, 1, 32'h3);

    env.note("Read, Write, Copy, Verify, Write Zeroes and deallocate after the reset");
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 4000;
    write_read(1, 1, 3500, 7);
    cmd = make_io(1, OpRead, 1, 2040, 15);
    submit_expect(cmd, StSuccess);
    ranges.delete();
    ranges.push_back(cvs.source_range(1030, 6));
    ranges.push_back(cvs.source_range(1500, 3));
    cmd = make_copy(1, 1, 3700, ranges);
    submit_cvs(cmd, StSuccess);
    cmd = make_blocks(1, OpVerify, 1, 1000, 63);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_blocks(1, OpWriteZeroes, 1, 3800, 7);
    submit_cvs(cmd, StSuccess);
    ranges.delete();
    ranges.push_back(cvs.source_range(3900, 5));
    cmd = make_dsm(1, 1, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 1, 3796, 15);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 1, 3898, 8);
    submit_expect(cmd, StSuccess);
    wait_idle();
  endtask
