// Directed tests of rarely taken paths

  task automatic run_test_paths(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "registers_readback": test_registers_readback();
      "fused_paths": test_fused_paths();
      "transfer_paths": test_transfer_paths();
      "stop_paths": test_stop_paths();
      "completion_events": test_completion_events();
      "space_paths": test_space_paths();
      "failure_paths": test_failure_paths();
      "metadata_formats": test_metadata_formats();
      "reserve_cut": test_reserve_cut();
      "barrier_replay": test_barrier_replay();
      "drain_ack_hold": test_drain_ack_hold();
      "queue_paths": test_queue_paths();
      "compare_crowd": test_compare_crowd();
      "guard_abort_race": test_guard_abort_race();
      "sgl_carry_error": test_sgl_carry_error();
      "space_write_contention": test_space_write_contention();
      default: found = 0;
    endcase
  endtask

  // Write a register, then read it back under its field mask
  task automatic write_expect(int unsigned address, bit [31:0] data, bit [31:0] mask);
    /*verilator no_inline_task*/
    lite_write(address, data);
    lite_expect(address, data, mask);
  endtask

  // Enable with admin queue sizes that can't be created, then run the reset sequence
  task automatic failed_enable(int unsigned sq_entries, int unsigned cq_entries);
    /*verilator no_inline_task*/
    bit [31:0] status;
    env.note($sformatf("enable with an admin SQ of %0d and an admin CQ of %0d entries", sq_entries,
                       cq_entries));
    lite_write(RegAqa, {4'b0, 12'(cq_entries - 1), 4'b0, 12'(sq_entries - 1)});
    lite_write(RegAsq, 32'h0010_0000);
    lite_write(RegAsq + 4, 0);
    lite_write(RegAcq, 32'h0010_1000);
    lite_write(RegAcq + 4, 0);
    lite_write(RegCc, {8'b0, 4'd4, 4'd6, 2'b00, 3'b000, 4'd0, 3'd0, 3'd0, 1'b1});
    for (int i = 0; i < 20; i++) begin
      repeat (20) @(posedge clk);
      lite_read(RegCsts, status);
      if (status[0]) break;
    end
    if (status[0]) env.fail("CSTS.RDY set although the admin queue could not be created");
    expect_no_event(EvCtrlReady);

    // Clear CC.EN and wait for the reset sequence
    lite_write(RegCc, 32'h0046_0000);
    expect_event(EvCtrlStopped, 0);
    expect_event(EvCtrlCleared, 0);
    lite_expect(RegCsts, 0, 32'h1);
    env.events.delete();
  endtask

  task automatic test_registers_readback();
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] kept[$];
    bit [31:0] data;
    addr_t host;
    int unsigned neighbours[6];
    int unsigned unmapped[6];

    env.note("admin queue registers before enable");
    write_expect(RegAqa, 32'h0ABC_0123, 32'h0FFF_0FFF);
    write_expect(RegAsq, 32'h89AB_CDEF, 32'hFFFF_F000);
    lite_expect(RegAsq, 0, 32'h0000_0FFF);
    write_expect(RegAsq + 4, 32'h0000_1234, 32'hFFFF_FFFF);
    write_expect(RegAcq, 32'h1357_9BDF, 32'hFFFF_F000);
    lite_expect(RegAcq, 0, 32'h0000_0FFF);
    write_expect(RegAcq + 4, 32'h0000_5678, 32'hFFFF_FFFF);

    failed_enable(32, 1);
    failed_enable(1, 32);

    env.note("enable with valid admin queue sizes");
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_namespace(0, 0, 0, 0, 0, 4096);
    create_cq(1, 64, 1, 1);

    env.note("create SQ 1 with a size of one entry and with an unaligned base");
    create_sq(1, 1, 1, 0, 0, QstBadSize);
    host = env.alloc_pages(1);
    qcmd(QopCreateSq, 1, 63, host + 'h800, {24'b0, 8'd1}, QstBadBase);
    lite_write(RegDoorbell + 8, 1);
    expect_event(EvDbInvalidReg, 2);
    create_sq(1, 64, 1, 0);

    env.note("MSI-X address high word and firmware registers");
    write_expect(RegMsixTable + 16 * 5 + 4, 32'hA5A5_1234, 32'hFFFF_FFFF);
    write_expect(FwMoveHostLow, 32'hDEAD_B000, 32'hFFFF_FFFF);
    write_expect(FwMoveHostHigh, 32'h0000_00C3, 32'hFFFF_FFFF);
    write_expect(FwMoveRam, 32'h0000_1ABC, 32'h0000_1FFF);
    write_expect(FwMoveLen, 32'h0000_2DEF, 32'h0000_3FFF);
    write_expect(FwQcmdQid, 32'h0000_007E, 32'h0000_00FF);
    write_expect(FwQcmdSize, 32'h0000_BEEF, 32'h0000_FFFF);
    write_expect(FwQcmdBase, 32'h7654_3000, 32'hFFFF_F000);
    write_expect(FwQcmdBase + 4, 32'h0000_0042, 32'hFFFF_FFFF);
    write_expect(FwQcmdAttr, 32'h9A06_1533, 32'hFF07_1FFF);
    write_expect(FwAdmCplDw0, 32'hC0DE_F00D, 32'hFFFF_FFFF);
    write_expect(FwVecCfg, 32'h0001_2A07, 32'h0001_FFFF);
    write_expect(FwVecCfg + 4 * 128, 32'h0000_3C11, 32'h0001_FFFF);
    lite_write(FwVecCfg, 0);
    lite_write(FwVecCfg + 4 * 128, 0);
    lite_write(FwAdmCplDw0, 0);
    lite_write(RegMsixTable + 16 * 5 + 4, 0);

    // Read write-only words with an admin entry waiting in the mailbox
    env.note("write-only firmware words read with an admin command waiting");
    admin_serve = 0;
    admin_command(8'h06);
    for (int i = 0; i < 100; i++) begin
      repeat (20) @(posedge clk);
      lite_read(FwAdmStatus, status);
      if (status[31]) break;
    end
    if (!status[31]) env.fail("the admin command never reached the mailbox");
    lite_read(FwQcmdOp, data);
    lite_read(FwAdmPop, data);
    lite_read(FwAdmCplPost, data);
    lite_read(FwMoveCtrl, data);
    repeat (200) @(posedge clk);
    lite_expect(FwAdmStatus, status);
    lite_expect(FwMoveStatus, 0, 32'h8001_0000);
    lite_expect(FwQcmdStatus, 0, 32'h8000_0000);
    if (env.cqe_log.size() != 0) env.fail("reading write-only words posted a completion");
    admin_serve = 1;
    wait_idle();
    repeat (100) @(posedge clk);
    lite_expect(FwAdmStatus, 0, 32'h8000_001F);
    lite_read(FwAdmSqe, data);
    lite_read(FwAdmSqe + 60, data);

    // Check the neighbours of unmapped words before and after the accesses
    env.note("unmapped words of the namespace, tenant and vector tables");
    neighbours = '{FwNamespace + 64 * 3 + 'h2C, FwNamespace + 64 * 3, FwTenant, FwTenant + 16 * 31,
                   FwVecCfg + 4, FwVecCfg + 4 * 128};
    unmapped = '{FwNamespace + 64 * 3 + 'h30, FwNamespace + 64 * 3 + 'h3C, FwTenant + 16 * 32,
                 FwTenant + 16 * 127, FwVecCfg + 4 * 129, FwVecCfg + 4 * 1023};
    lite_write(FwNamespace + 64 * 3 + 'h2C, 32'h0000_0777);
    lite_write(FwTenant + 16 * 31, 32'h0000_0015);
    lite_write(FwVecCfg + 4 * 128, 32'h0000_0302);
    foreach (neighbours[i]) begin
      lite_read(neighbours[i], data);
      kept.push_back(data);
    end
    foreach (unmapped[i]) begin
      lite_read(unmapped[i], data);
      lite_write(unmapped[i], 32'hFFFF_FFFF);
    end
    foreach (neighbours[i]) lite_expect(neighbours[i], kept[i]);
    lite_write(FwNamespace + 64 * 3 + 'h2C, 0);
    lite_write(FwTenant + 16 * 31, 16);
    lite_write(FwVecCfg + 4 * 128, 0);

    // Write ADM_DATA inside and outside the range of a running move
    env.note("ADM_DATA writes while a move from the host runs");
    env.host_read_latency = 300;
    host = env.alloc_pages(1);
    for (int unsigned offset = 0; offset < PageBytes; offset += 4) env.host_write_dword(host + offset, $urandom);
    env.allowed_reads.push_back(make_range(host, host + PageBytes));
    lite_write(FwMoveHostLow, host[31:0]);
    lite_write(FwMoveHostHigh, host[63:32]);
    lite_write(FwMoveRam, 0);
    lite_write(FwMoveLen, PageBytes);
    lite_write(FwMoveCtrl, 0);
    lite_read(FwMoveStatus, status);
    if (!status[31]) env.fail($sformatf("MOVE_STATUS %08h right after a 4 KiB move started", status));
    lite_write(FwAdmData + 400, 32'h0BAD_CAFE);
    lite_write(FwAdmData + 6000, 32'h600D_F00D);
    lite_read(FwMoveStatus, status);
    if (status[31] || !status[16] || status[2:0] != 0)
      env.fail($sformatf("MOVE_STATUS %08h after the held writes, expected done with result 0", status));
    lite_write(FwMoveStatus, 32'h0001_0000);
    lite_expect(FwAdmData + 400, 32'h0BAD_CAFE);
    lite_expect(FwAdmData + 6000, 32'h600D_F00D);
    lite_expect(FwAdmData, env.host_dword(host));
    lite_expect(FwAdmData + 4092, env.host_dword(host + 4092));
    env.host_read_latency = 60;

    env.note("I/O after the register accesses");
    write_read(1, 1, 0, 3);

    // Write a queue operation at each of 16 cycles after CC.EN clears, so that some reach the
    // queue port while the queue contexts are being cleared
    env.note("queue operations written as the controller clears its queues");
    wait_idle();
    lite_gap_max = 0;
    for (int offset = 0; offset < 16; offset++) begin
      lite_write(FwQcmdQid, 9);
      lite_write(RegCc, 32'h0046_0000);
      repeat (offset) @(posedge clk);
      lite_write(FwQcmdOp, QopDeleteCq);
      do begin
        repeat (10) @(posedge clk);
        lite_read(RegCsts, status);
      end while (status[0]);
      repeat (20) @(posedge clk);
      lite_expect(FwQcmdStatus, {21'b0, 3'(QopDeleteCq), 4'b0, 4'(QstNotReady)}, 32'h8000_07FF);
      expect_event(EvCtrlStopped, 0);
      expect_event(EvCtrlCleared, 0);
      expect_event(EvQcmdDone, {4'(QstNotReady), 1'b0, 3'(QopDeleteCq), 8'd9});
      foreach (env.sqs[q]) env.sqs[q].exists = 0;
      foreach (env.cqs[q]) env.cqs[q].exists = 0;
      host_enable();
    end
    lite_gap_max = 3;
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    write_read(1, 1, 8, 3);
  endtask

  // Fail when the model does not give exactly the statuses the specification gives a pair
  function automatic void expect_pair(fxn_tb_cmd first, bit [14:0] first_status, fxn_tb_cmd second,
                                      bit [14:0] second_status);
    if (!first.allows(first_status) || first.allowed.size() != 1 || !second.allows(second_status) ||
        second.allowed.size() != 1)
      env.fail($sformatf("model predicts %s and %s for the pair, the specification %s and %s",
                         first.allowed_text(), second.allowed_text(), status_name(first_status),
                         status_name(second_status)));
  endfunction

  // Slow Read, then a fused pair behind it on a tenant whose quota holds two commands
  task automatic reserve_pair(int unsigned sqid, longint unsigned slba, output fxn_tb_cmd slow,
                              output fxn_tb_cmd first, output fxn_tb_cmd second);
    /*verilator no_inline_task*/
    slow = make_io(sqid, OpRead, 1, slba, 0);
    submit(slow, 0);
    first = compare_media(sqid, 1, slba + 8, 0);
    first.fuse = 2'b01;
    second = make_io(sqid, OpWrite, 1, slba + 8, 0);
    second.fuse = 2'b10;
    submit(first, 0);
    submit(second, 1);
  endtask

  task automatic test_fused_paths();
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd slow;
    fxn_tb_cmd cmd;
    fxn_tb_cmd failing[$];
    basic_setup(0, 0, 0, 128);
    create_sq(2, 64, 1, 0);
    create_sq(3, 64, 1, 0);
    env.preload_blocks(0, 0, 512);

    env.note("fused Compare past NSZE");
    first = make_io(1, OpCompare, 1, 4095, 1);
    first.fuse = 2'b01;
    second = make_io(1, OpWrite, 1, 4095, 1);
    second.fuse = 2'b10;
    submit(first, 0);
    submit(second, 1);
    expect_pair(first, StLbaRange, second, StFailedFused);
    wait_idle();

    env.note("fused Write with PRP1 bits 1:0 set");
    first = compare_media(1, 1, 32, 3);
    first.fuse = 2'b01;
    second = make_io(1, OpWrite, 1, 32, 3, 2);
    second.fuse = 2'b10;
    submit(first, 0);
    submit(second, 1);
    expect_pair(first, StFailedFused, second, StPrpOffset);
    wait_idle();

    env.note("matching Compare-and-Write whose write gets WRITE_FAULT");
    env.arm_media_fault(0, 66, MediaWriteFault, MediaWrite);
    caw(first, second, 1, 1, 66, 0, 1);
    expect_pair(first, StSuccess, second, StWriteFault);
    wait_idle();
    io(cmd, 1, OpRead, 1, 64, 3);
    wait_idle();

    // Fetch one entry at a time so that the Write is fetched alone, from the reserve slot
    env.note("second half fetched from the reserve slot of a tenant at its quota");
    set_tenant(0, 2);
    set_arbitration(0, 0, 0, 0);
    env.media_read_latency = 2500;
    reserve_pair(1, 100, slow, first, second);
    wait_idle();

    env.note("two held first halves on two SQs of the tenant");
    for (int q = 1; q <= 2; q++) begin
      first = compare_media(q, 1, 200 + 8 * q, 0);
      first.fuse = 2'b01;
      second = make_io(q, OpWrite, 1, 200 + 8 * q, 0);
      second.fuse = 2'b10;
      submit(first, 0);
      submit(second, 0);
    end
    ring_sq(1);
    ring_sq(2);
    wait_idle();

    // Fail the fetch of the Write that would take the reserve, then delete the SQ while SQ 2
    // sends commands that fail in decode
    env.note("read error on the fetch of a second half taken from the reserve");
    env.host_read_errors.push_back(make_range(env.sqs[3].base + 64 * 2, env.sqs[3].base + 64 * 3));
    reserve_pair(3, 300, slow, first, second);
    first.allowed = '{StMissingFused};
    second.allowed.delete();
    second.may_vanish = 1;
    expect_event(EvSqFetchError, 3);
    while (!slow.done) @(posedge clk);
    if (first.done) env.fail("held first fused command completed before its SQ was deleted");
    set_tenant(0, 16);
    for (int i = 0; i < 12; i++) begin
      cmd = make_io(2, 8'h7F, 1, 0, 0);
      submit(cmd, i == 11);
      failing.push_back(cmd);
    end
    delete_sq(3);
    expect_event(EvSqDeleted, 3);
    if (!first.done) env.fail("held first fused command did not complete on SQ deletion");
    env.outstanding.delete(env.command_key(3, second.cid));
    env.host_read_errors.delete();
    wait_idle();
    foreach (failing[i]) if (!failing[i].allows(StInvalidOpcode)) env.fail("model does not predict Invalid Command Opcode");

    env.note("reserve slot after the SQ is created again");
    set_tenant(0, 2);
    create_sq(3, 64, 1, 0);
    reserve_pair(3, 400, slow, first, second);
    wait_idle();
    set_tenant(0, 16);

    // Fail the fetch of each second half, then delete its SQ while commands of SQ 2 that fail in
    // decode reach the route stage, stepping the delete over two periods of their completions
    env.note("held first halves dropped on SQ deletion beside failing commands of SQ 2");
    for (int offset = 0; offset < 6; offset++) begin
      if (offset > 0) create_sq(3, 64, 1, 0);
      first = compare_media(3, 1, 480 + 2 * offset, 0);
      first.fuse = 2'b01;
      second = make_io(3, OpWrite, 1, 480 + 2 * offset, 0);
      second.fuse = 2'b10;
      submit(first, 0);
      submit(second, 0);
      env.host_read_errors.push_back(make_range(env.sqs[3].base + 64 * second.sq_index,
                                                env.sqs[3].base + 64 * (second.sq_index + 1)));
      first.allowed = '{StMissingFused};
      second.allowed.delete();
      second.may_vanish = 1;
      ring_sq(3);
      expect_event(EvSqFetchError, 3);
      for (int i = 0; i < 24; i++) begin
        cmd = make_io(2, 8'h7F, 1, 0, 0);
        submit(cmd, i == 23);
      end
      repeat (50 + offset) @(posedge clk);
      delete_sq(3);
      expect_event(EvSqDeleted, 3);
      if (!first.done) env.fail("held first fused command did not complete on SQ deletion");
      env.outstanding.delete(env.command_key(3, second.cid));
      env.host_read_errors.delete();
      wait_idle();
    end
  endtask

  // Read of 64 blocks whose PRP list starts at 0xFF0, so that its second entry links the next page
  function automatic fxn_tb_cmd chained_read(longint unsigned slba);
    fxn_tb_cmd cmd = make_io(1, OpRead, 1, slba, 63, 0, 'hFF0);
    if (cmd.list_pages.size() != 2) env.fail($sformatf("PRP list of %0d parts, expected 2", cmd.list_pages.size()));
    return cmd;
  endfunction

  // Transfer of one 512-byte block per descriptor through a last segment that starts 8 bytes
  // before a line ends
  function automatic fxn_tb_cmd straddling_io(bit [7:0] opcode, longint unsigned slba, output addr_t line,
                                              input int unsigned count = 8, int unsigned align = 64);
    fxn_tb_cmd cmd = make_sgl_io(1, opcode, 1, slba, count - 1, '{512});
    addr_t segment;
    line = sgl_place(fxn_tb_sgl_pkg::SglDescBytes * count + 128, align);
    segment = line + 56;
    foreach (sgl_descs[i]) sgl_write_desc(segment + fxn_tb_sgl_pkg::SglDescBytes * i, sgl_descs[i]);
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, segment,
                                                32'(fxn_tb_sgl_pkg::SglDescBytes * count)));
    return cmd;
  endfunction

  task automatic test_transfer_paths();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    addr_t line;
    basic_setup();
    create_sq(2, 64, 1, 0);
    env.preload_blocks(0, 0, 1024);

    env.note("PRP list link with bits 11:0 set");
    cmd = chained_read(0);
    env.host_write_qword(cmd.list_pages[0] + 8, cmd.list_pages[1] + 'h100);
    submit_expect(cmd, StPrpOffset);
    wait_idle();

    env.note("read error on the PRP list page that the link names");
    cmd = chained_read(64);
    env.host_read_errors.push_back(make_range(cmd.list_pages[1], cmd.list_pages[1] + 64));
    submit_expect(cmd, StDataTransfer);
    wait_idle();
    env.host_read_errors.delete();

    // Fail every read of the line, because a piece may read it again
    for (int half = 0; half < 2; half++) begin
      env.note($sformatf("read error on the %s line of a descriptor that straddles two lines",
                         half ? "second" : "first"));
      cmd = straddling_io(OpRead, 256 + 8 * half, line);
      env.host_read_errors.push_back(make_range(line + 64 * half, line + 64 * half + 64));
      sgl_submit(cmd, StDataTransfer);
      wait_idle();
      env.host_read_errors.delete();
    end
    cmd = straddling_io(OpRead, 280, line);
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("64 KiB transfers through PRP lists and through SGL segments together");
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 2; i++) begin
        cmd = make_io(1, (round + i) % 2 ? OpRead : OpWrite, 1, 384 + 128 * i, 127, 0, 'h100 * round);
        submit(cmd, 0);
        cmd = make_sgl_io(2, (round + i) % 2 ? OpWrite : OpRead, 1, 640 + 128 * i, 127, '{512, 1536}, 3);
        submit(cmd, 0);
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();
    end

    env.note("lock granules of 2^17 and 2^31 blocks");
    set_namespace(1, 0, 0, 0, 0, 400000);
    set_atomicity(1, 17, 7, 0, 0, 0, 7);
    set_namespace(2, 0, 0, 0, 0, 64'h1_0000_0400);
    set_atomicity(2, 31, 7, 0, 0, 0, 7);
    env.preload_blocks(1, 131072 - 256, 512);
    env.preload_blocks(2, 64'h8000_0000 - 256, 512);
    for (int nsid = 2; nsid <= 3; nsid++) begin
      longint unsigned border = (nsid == 2) ? 131072 : 64'h8000_0000;
      fxn_tb_cmd first;
      fxn_tb_cmd second;
      io(cmd, 1, OpWrite, nsid, border - 64, 127, 0, 0, 0);
      io(cmd, 2, OpWrite, nsid, border - 32, 63, 0, 0, 0);
      io(cmd, 1, OpRead, nsid, border - 100, 199, 0, 0, 0);
      io(cmd, 2, OpWrite, nsid, border - 4, 7, 0, 0, 0);
      ring_sq(1);
      ring_sq(2);
      wait_idle();
      caw(first, second, 1, nsid, border - 3, 5, 1);
      wait_idle();
      io(cmd, 1, OpRead, nsid, border - 128, 255);
      wait_idle();
    end
  endtask

  task automatic test_sgl_carry_error();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    addr_t line;
    basic_setup();
    env.preload_blocks(0, 0, 64);

    // Start the segment 56 bytes into a page, so that descriptor 12 takes its lower half from
    // line 3 and its upper half from line 4, which fails
    for (int i = 0; i < 2; i++) begin
      bit [7:0] opcode = i ? OpWrite : OpRead;
      env.note($sformatf("%s with a read error on the line that ends a carried descriptor",
                         string'(i ? "Write" : "Read")));
      cmd = straddling_io(opcode, 16 * i, line, 16, PageBytes);
      env.host_read_errors.push_back(make_range(line + 256, line + 320));
      sgl_submit(cmd, StDataTransfer);
      wait_idle();
      env.host_read_errors.delete();
    end

    env.note("the same segment shape without an error");
    cmd = straddling_io(OpRead, 32, line, 16, PageBytes);
    sgl_submit(cmd, StSuccess);
    wait_idle();
  endtask

  task automatic test_space_write_contention();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_source_range sources[$];
    fxn_tb_cmd cmd;
    fxn_tb_cmd copy;
    basic_setup();
    for (int sqid = 2; sqid <= 4; sqid++) create_sq(sqid, 64, 1, 0);
    set_namespace(1, 0, 0, 0, 0, 1000000);
    env.preload_blocks(0, 0, 1024);

    // The media queue takes a request whenever its port is open, so a space request waits only
    // when the tracker's round robin grants a Write of another namespace in the same cycle
    env.note("deallocate of 6 ranges of 70,000 blocks beside 24 Writes");
    spread_ranges(ranges, 0, 6, 70000, 80000);
    submit_cvs(make_dsm(1, 2, ranges), StSuccess, 0, 0);
    for (int i = 0; i < 24; i++) begin
      cmd = make_io(2, OpWrite, 1, 16 * i, $urandom_range(0, 7));
      submit(cmd, 0);
    end
    ring_sq(1);
    ring_sq(2);
    wait_idle();

    env.note("deallocate of 200 one-block ranges beside 96 one-block Writes on three SQs");
    spread_ranges(ranges, 600000, 200, 1, 3);
    submit_cvs(make_dsm(1, 2, ranges), StSuccess, 0, 0);
    for (int i = 0; i < 96; i++) begin
      cmd = make_io(2 + i % 3, OpWrite, 1, 512 + 2 * i, 0);
      submit(cmd, 0);
    end
    for (int sqid = 1; sqid <= 4; sqid++) ring_sq(sqid);
    wait_idle();

    // Start the list 8 bytes into a line, so that every fourth range ends in the next line, and
    // let the list reads of a Copy take the list port between the two line reads of such a range
    env.note("deallocate of 256 ranges, every fourth across two lines, beside a Copy of 64 ranges");
    env.media_read_latency = 20;
    spread_ranges(ranges, 700000, 256, 1, 3);
    spread_ranges(sources, 760, 64, 1, 2);
    copy = make_copy(3, 1, 2048, sources);
    submit_cvs(make_dsm(1, 2, ranges, 1, 8), StSuccess, 0, 0);
    submit_cvs(copy, StSuccess, 0, 0);
    ring_sq(1);
    ring_sq(3);
    wait_idle();
    env.media_read_latency = 900;

    env.note("Reads of the written blocks");
    for (int i = 0; i < 4; i++) io(cmd, 1, OpRead, 1, 256 * i, 255);
    wait_idle();
  endtask

  // Run one queue operation whose status may be any of two
  task automatic qcmd_either(int unsigned op, int unsigned qid, int unsigned size, addr_t base,
                             bit [31:0] attr, int unsigned first_status, int unsigned second_status);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int polls = 0;
    lite_write(FwQcmdQid, qid);
    lite_write(FwQcmdSize, size);
    lite_write(FwQcmdBase, base[31:0]);
    lite_write(FwQcmdBase + 4, base[63:32]);
    lite_write(FwQcmdAttr, attr);
    lite_write(FwQcmdOp, op);
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 2000);
    if (status[31] || !(status[3:0] inside {first_status, second_status}) || status[10:8] != op)
      env.fail($sformatf("queue operation %0d on queue %0d: QCMD_STATUS %08h, expected status %0d or %0d",
                         op, qid, status, first_status, second_status));
    expect_event(EvQcmdDone, {4'(status[3:0]), 1'b0, 3'(op), 8'(qid)});
  endtask

  // Clear CC.EN and wait for CSTS.RDY to clear, with CSTS.RDY polled between doorbell writes
  // that leave every queue as it stands
  task automatic disable_with_doorbells(int release_after);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int polls = 0;
    lite_gap_max = 0;
    lite_write(RegCc, 32'h0046_0000);
    do begin
      if (polls == release_after) env.host_ready_percent = 100;
      for (int i = 0; i < 4; i++) begin
        lite_write(RegDoorbell + 8, env.sqs[1].tail);
        lite_write(RegDoorbell + 12, env.cqs[1].head_rung);
      end
      lite_read(RegCsts, status);
      polls++;
    end while (status[0] && polls < 1000);
    env.host_ready_percent = 100;
    lite_gap_max = 3;
    if (status[0]) env.fail("CSTS.RDY did not clear after CC.EN cleared");
  endtask

  // Drop the model's queues and commands after a controller reset
  task automatic after_disable();
    /*verilator no_inline_task*/
    expect_event(EvCtrlStopped, 0);
    expect_event(EvCtrlCleared, 0);
    repeat (env.host_write_latency + 100) @(posedge clk);
    env.discard_completions = 1;
    repeat (200) @(posedge clk);
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    env.events.delete();
    lite_write(FwEvtStatus, 32'h100);
  endtask

  task automatic test_stop_paths();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd admin[$];
    bit [31:0] status;
    int polls;
    basic_setup();
    env.preload_blocks(0, 0, 256);

    env.note("read error on a fetch burst of three admin entries");
    env.host_read_errors.push_back(make_range(env.sqs[0].base, env.sqs[0].base + 64 * 8));
    for (int i = 0; i < 3; i++) begin
      admin_command(8'h06, i == 2);
      admin.push_back(env.sqs[0].last_cmd);
      env.sqs[0].last_cmd.allowed.delete();
      env.sqs[0].last_cmd.may_vanish = 1;
    end
    expect_event(EvSqFetchError, 0);
    env.host_read_errors.delete();
    write_read(1, 1, 0, 3);
    foreach (admin[i]) if (admin[i].done) env.fail("an admin entry of the failed burst completed");

    // Hold the host port once the Flushes are fetched, so that their CQEs wait for it
    env.note("controller reset with completions waiting for the host write port");
    for (int i = 0; i < 6; i++) begin
      cmd = make_io(1, OpFlush, 1, 0, 0);
      submit(cmd, i == 5);
      cmd.may_vanish = 1;
    end
    repeat (250) @(posedge clk);
    env.host_ready_percent = 0;
    repeat (1000) @(posedge clk);
    consumer_enable = 0;
    disable_with_doorbells(3);
    after_disable();
    consumer_enable = 1;

    env.note("enable again and fill the tenant's slot quota");
    host_enable();
    admin_command(8'h06);
    wait_idle();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 1000;
    lite_write(RegDoorbell + 16, 1);
    expect_event(EvDbInvalidReg, 4);
    env.media_read_latency = 3000;
    for (int i = 0; i < 16; i++) begin
      cmd = make_io(1, OpRead, 1, 16 + i, 0);
      submit(cmd, i == 15);
    end
    for (int i = 0; i < 2000 && media.outstanding_count < 16; i++) @(posedge clk);
    if (media.outstanding_count != 16)
      env.fail($sformatf("%0d media reads outstanding for 16 Reads of a tenant with a quota of 16",
                         media.outstanding_count));
    wait_idle();
    env.media_read_latency = 100;

    env.note("queue commands during and after a controller reset");
    consumer_enable = 0;
    lite_write(RegCc, 32'h0046_0000);
    qcmd_either(QopCreateCq, 5, 15, env.alloc_pages(1), {8'd1, 5'b0, 1'b1, 18'b0}, QstDone, QstNotReady);
    disable_with_doorbells(0);
    after_disable();
    consumer_enable = 1;
    qcmd(QopCreateCq, 6, 15, env.alloc_pages(1), {8'd1, 5'b0, 1'b1, 18'b0}, QstNotReady);

    host_enable();
    env.note("controller reset with the event queue full");
    fw_poll_events();
    env.events.delete();
    invalid_doorbells(16);
    lite_expect(FwEvtStatus, 32'h10, 32'h11F);
    lite_write(RegCc, 32'h0046_0000);
    polls = 0;
    do begin
      invalid_doorbells(2);
      lite_read(RegCsts, status);
      polls++;
    end while (status[0] && polls < 1000);
    if (status[0]) env.fail("CSTS.RDY did not clear after CC.EN cleared with the event queue full");
    lite_expect(FwEvtStatus, 32'h110, 32'h11F);
    fw_poll_events();
    if (env.events.size() != 16 || take_events(EvCtrlStopped, 0) != 0 || take_events(EvCtrlCleared, 0) != 0)
      env.fail("a full event queue took a controller event or lost a doorbell event");
    env.events.delete();
    lite_write(FwEvtStatus, 32'h100);
    lite_expect(FwEvtStatus, 0, 32'h11F);

    env.note("enable and reset with doorbell events raised around them");
    invalid_doorbells(4);
    host_enable();
    invalid_doorbells(4);
    consumer_enable = 0;
    lite_write(RegCc, 32'h0046_0000);
    polls = 0;
    do begin
      invalid_doorbells(2);
      lite_read(RegCsts, status);
      fw_poll_events();
      polls++;
    end while (status[0] && polls < 1000);
    if (status[0]) env.fail("CSTS.RDY did not clear after CC.EN cleared");
    fw_poll_events();
    begin
      int ready_at = -1;
      int stopped_at = -1;
      int cleared_at = -1;
      int found[3] = '{0, 0, 0};
      foreach (env.events[i]) begin
        if (env.events[i].code == EvCtrlReady) begin
          ready_at = i;
          found[0]++;
        end
        if (env.events[i].code == EvCtrlStopped) begin
          stopped_at = i;
          found[1]++;
        end
        if (env.events[i].code == EvCtrlCleared) begin
          cleared_at = i;
          found[2]++;
        end
      end
      if (found[0] != 1 || found[1] != 1 || found[2] != 1 || !(ready_at < stopped_at && stopped_at < cleared_at))
        env.fail($sformatf("controller events %0d READY, %0d STOPPED, %0d CLEARED, at %0d, %0d and %0d of the queue",
                           found[0], found[1], found[2], ready_at, stopped_at, cleared_at));
    end
    lite_expect(FwEvtStatus, 0, 32'h100);
    env.events.delete();
    consumer_enable = 1;
    env.sqs[0].exists = 0;
    env.cqs[0].exists = 0;

    env.note("I/O after the resets");
    host_enable();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 2000;
    write_read(1, 1, 100, 7);
  endtask

  // Count the events of one code and argument that polling has collected, and remove them
  function automatic int take_events(int unsigned code, int unsigned argument);
    int count = 0;
    for (int i = env.events.size() - 1; i >= 0; i--) begin
      if (env.events[i].code == code && env.events[i].argument == argument) begin
        env.events.delete(i);
        count++;
      end
    end
    return count;
  endfunction

  // Write the given number of doorbells to queue 129 and up, each of which raises DB_INVALID_REG
  task automatic invalid_doorbells(int count);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) lite_write(RegDoorbell + 8 * (129 + i % 8), 1);
  endtask

  // Write the given number of SQ 1 tail doorbells past its 64 entries, each of which the queue
  // pipelines refuse with DB_INVALID_VALUE
  task automatic oversized_doorbells(int count);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) lite_write(RegDoorbell + 8, 100 + i);
  endtask

  // Start a queue operation without waiting, then raise doorbell events while it runs
  task automatic qcmd_beside_events(int unsigned op, int unsigned qid, int unsigned size, addr_t base,
                                    bit [31:0] attr, int doorbells, bit checked = 0);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int polls = 0;
    lite_write(FwQcmdQid, qid);
    lite_write(FwQcmdSize, size);
    lite_write(FwQcmdBase, base[31:0]);
    lite_write(FwQcmdBase + 4, base[63:32]);
    lite_write(FwQcmdAttr, attr);
    lite_write(FwQcmdOp, op);
    if (checked) oversized_doorbells(doorbells);
    else invalid_doorbells(doorbells);
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 2000);
    if (status[31] || status[3:0] != QstDone)
      env.fail($sformatf("queue operation %0d on queue %0d: QCMD_STATUS %08h", op, qid, status));
    fw_poll_events();
  endtask

  task automatic test_completion_events();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int messages;
    int message_errors;
    int cq_errors;
    longint unsigned latency;
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    set_vector(2, 64'hFEE0_2000, 32'h102);
    set_vector(3, 64'hFEE0_3000, 32'h103);
    host_enable();
    set_namespace(0, 0, 0, 0, 0, 4096);
    env.preload_blocks(0, 0, 512);
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    create_cq(2, 16, 2, 1);
    create_sq(2, 64, 2, 0);
    create_cq(3, 4, 3, 1);
    create_sq(3, 16, 3, 0);

    env.note("MSI-X write responses 0 to 20 cycles after each message");
    msix.response_delay_max = 20;
    for (int i = 0; i < 24; i++) begin
      io(cmd, 1 + i % 2, OpRead, 1, i, 0, 0, 0, 0);
      if (i % 4 == 3) begin
        ring_sq(1);
        ring_sq(2);
      end
    end
    wait_idle();
    repeat (400) @(posedge clk);
    for (int v = 1; v <= 2; v++)
    if (env.msix_covered[v].size() != 0)
      env.fail($sformatf("%0d CQEs on vector %0d have no message after them", env.msix_covered[v].size(), v));

    // Fail every message and every CQE write of CQ 2, with completions of the two CQs close together
    env.note("MSI-X error responses beside CQE write errors");
    msix.response_delay_max = 3;
    messages = env.msix_log.size();
    env.events.delete();
    msix.error_count = 1000;
    env.host_write_errors.push_back(make_range(env.cqs[2].base, env.cqs[2].base + 16 * 16));
    cq_errors = env.lost_completions;
    for (int round = 0; round < 32; round++) begin
      io(cmd, 1, OpRead, 1, 32 + round % 64, 0, 0, 0, 0);
      io(cmd, 2, OpRead, 1, 96 + round % 64, 0, 0, 0, 0);
      ring_sq(1 + round % 2);
      ring_sq(2 - round % 2);
      repeat ($urandom_range(0, 40)) @(posedge clk);
      fw_poll_events();
    end
    for (int i = 0; i < 1000 && env.outstanding.size() > 0; i++) begin
      repeat (20) @(posedge clk);
      fw_poll_events();
    end
    wait_idle();
    repeat (400) @(posedge clk);
    fw_poll_events();
    lite_expect(FwEvtStatus, 0, 32'h100);
    env.host_write_errors.delete();
    message_errors = (msix.error_count < 1000) ? 1000 - msix.error_count : 0;
    msix.error_count = 0;
    cq_errors = env.lost_completions - cq_errors;
    if (cq_errors != 32) env.fail($sformatf("%0d CQE writes of CQ 2 failed, expected 32", cq_errors));
    if (take_events(EvCqWriteError, 2) != cq_errors)
      env.fail($sformatf("CQ_WRITE_ERROR raised for fewer or more than the %0d failed CQE writes", cq_errors));
    if (take_events(EvMsixWriteError, 1) != message_errors)
      env.fail($sformatf("MSIX_WRITE_ERROR raised for fewer or more than the %0d failed messages", message_errors));
    if (env.msix_log.size() - messages != message_errors)
      env.fail("a message after the CQE write errors was not answered with an error");
    lite_expect(FwEvtStatus, 0, 32'h100);
    env.note($sformatf("%0d failed messages beside %0d failed CQE writes", message_errors, cq_errors));
    msix.response_delay_max = 0;

    // Time a Flush on CQ 3, then park one and ring the head doorbell around the next arrival
    env.note("CQ head doorbell freeing a full CQ as the next completion arrives");
    lite_gap_max = 0;
    io(cmd, 3, OpFlush, 1, 0, 0);
    wait_idle();
    latency = cmd.done_cycle - cmd.submit_cycle;
    env.note($sformatf("a Flush on CQ 3 takes %0d cycles to its CQE", latency));
    // Let the consumer ring the head up to date first, so that the CQ holds three entries and
    // exactly one Flush parks behind them
    for (int offset = 0; offset < 24; offset++) begin
      longint unsigned start = env.cycle;
      int seen = 0;
      while (env.cqs[3].head_rung != env.cqs[3].expected_index) @(posedge clk);
      env.cqs[3].hold = 1;
      for (int i = 0; i < 4; i++) io(cmd, 3, OpFlush, 1, 0, 0, 0, 0, i == 3);
      for (int i = 0; i < 3000 && seen < 3; i++) begin
        @(posedge clk);
        seen = 0;
        foreach (env.cqe_log[e]) if (env.cqe_log[e].cq == 3 && env.cqe_log[e].cycle >= start) seen++;
      end
      repeat (100) @(posedge clk);
      start = env.cycle;
      io(cmd, 3, OpFlush, 1, 0, 0);
      while (env.cycle < start + latency - env.host_write_latency - 32 + offset) @(posedge clk);
      ring_cq(3, (env.cqs[3].head_rung + 1) % 4);
      repeat (200) @(posedge clk);
      env.cqs[3].hold = 0;
      wait_idle();
    end
    lite_gap_max = 3;

    env.note("SQ deletions and queue commands beside doorbell events");
    for (int i = 0; i < 8; i++) begin
      create_sq(4, 16, 1, 0);
      env.events.delete();
      qcmd_beside_events(QopDeleteSq, 4, 0, 0, 0, i, 1);
      expect_event(EvSqDeleted, 4);
      expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd4});
      if (take_events(EvDbInvalidValue, 2) != i)
        env.fail($sformatf("%0d SQ 1 doorbells past its entries did not raise as many events", i));
      env.sqs[4].exists = 0;
    end
    for (int i = 0; i < 4; i++) begin
      env.events.delete();
      qcmd_beside_events(QopCreateCq, 10 + i, 15, env.alloc_pages(1), {8'd1, 5'b0, 1'b1, 18'b0}, i + 1);
      expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopCreateCq), 8'(10 + i)});
      if (take_events(EvDbInvalidReg, 258) + take_events(EvDbInvalidReg, 260) +
          take_events(EvDbInvalidReg, 262) + take_events(EvDbInvalidReg, 264) != i + 1)
        env.fail($sformatf("%0d doorbells to queue 129 and up did not raise as many events", i + 1));
    end
    lite_expect(FwEvtStatus, 0, 32'h100);
    write_read(1, 1, 200, 3);
  endtask

  // Ranges of one block count spread over a span, for lists whose entries cross lines
  function automatic void spread_ranges(ref fxn_tb_source_range ranges[$], input longint unsigned first,
                                        input int count, input int unsigned blocks, input int unsigned step);
    ranges.delete();
    for (int i = 0; i < count; i++) ranges.push_back(cvs.source_range(first + step * i, blocks));
  endfunction

  task automatic test_space_paths();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    fxn_tb_cmd zeroes;
    basic_setup();
    create_sq(2, 64, 1, 0);
    create_sq(3, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    env.namespaces[1].granule_shift = 3;
    set_protection(1, 3);
    set_namespace(2, 0, 8, 0, 0, 4096);
    env.namespaces[2].granule_shift = 3;
    set_protection(2, 1);
    env.preload_blocks(0, 0, 2048);
    preload_pi_tags(1, 0, 512, 16'h5A3C, 80'h77);
    preload_pi_tags(2, 0, 512, 16'h5A3C, 0);

    env.note("Copy on a Type 3 namespace with the Guard and Application Tag checked at the destination");
    source_ranges(ranges, 256, '{4, 9, 3});
    cmd = make_copy(1, 2, 64, ranges, 0, 4'b0000, 4'b0110);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 2, 64, 15, 0, 0, 4'b0110);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_expect(cmd, StSuccess);
    wait_idle();

    // Spoil block 2 of range 1, which only the destination check looks at
    env.note("Copies whose source Guard fails only the destination check, on Type 3 and Type 1");
    spoil_media_guard(1, 256 + 4 + 3 + 2);
    cmd = make_copy(1, 2, 128, ranges, 0, 4'b0000, 4'b0100);
    submit_cvs(cmd, StGuardCheck, 1);
    wait_idle();
    spoil_media_guard(2, 256 + 4 + 3 + 2);
    cmd = make_copy(1, 3, 128, ranges, 0, 4'b0000, 4'b0100);
    submit_cvs(cmd, StGuardCheck, 1);
    wait_idle();

    env.note("space commands of three SQs with the media request port stalling");
    media.request_stall_max = 50;
    for (int round = 0; round < 3; round++) begin
      longint unsigned base = 1024 + 256 * round;
      spread_ranges(ranges, base + 64, 24, 3, 5);
      submit_cvs(make_blocks(1, OpWriteZeroes, 1, base, 15, round % 2), StSuccess, 0, 0);
      submit_cvs(make_dsm(1, 1, ranges, 1, 16 * $urandom_range(0, 200)), StSuccess, 0, 0);
      submit_cvs(make_blocks(3, OpWriteUncorr, 1, base + 32, 3), StSuccess, 0, 0);
      submit_cvs(make_blocks(3, OpWriteZeroes, 1, base + 40, 7), StSuccess, 0, 0);
      for (int i = 0; i < 4; i++) begin
        cmd = make_io(2, OpRead, 2 + i % 2, 16 * i + 64 * round, 7);
        submit(cmd, 0);
      end
      ring_sq(1);
      ring_sq(2);
      ring_sq(3);
      wait_idle();
    end

    env.note("Copy of 12 ranges in format 1h and deallocates of 64 ranges with the port stalling");
    spread_ranges(ranges, 1900, 12, 2, 5);
    cmd = make_copy(1, 1, 1800, ranges, 1);
    submit_cvs(cmd, StSuccess, 0, 0);
    spread_ranges(ranges, 1024, 64, 1, 3);
    cmd = make_dsm(3, 1, ranges, 1, 8);
    submit_cvs(cmd, StSuccess);
    ring_sq(1);
    wait_idle();
    media.request_stall_max = 0;

    env.note("barrier command submitted as the one before it completes, with Writes between");
    for (int round = 0; round < 2; round++) begin
      longint unsigned base = 1600 + 64 * round;
      zeroes = make_blocks(1, OpWriteZeroes, 1, base, 7);
      submit_cvs(zeroes, StSuccess);
      for (int i = 0; i < 3; i++) io(cmd, 2, OpWrite, 1, base + 8 + 4 * i, 3);
      while (!zeroes.done) @(posedge clk);
      if (round == 0) submit_cvs(make_blocks(1, OpWriteUncorr, 1, base + 24, 1), StSuccess);
      else submit_cvs(make_blocks(1, OpVerify, 1, base + 8, 11), StSuccess);
      wait_idle();
    end

    // Leave one valid namespace, so that its lock buckets can be all 1024
    env.note("Writes, Reads and a Copy on a namespace of 1024 lock buckets");
    set_namespace(1, 0, 8, 0, 0, 4096, 0, 32'hDEAD_BEEF, 0);
    set_namespace(2, 0, 8, 0, 0, 4096, 0, 32'hDEAD_BEEF, 0);
    set_buckets(0, 0, 10);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 6; i++) begin
        cmd = make_io(1 + i % 2, i % 3 == 2 ? OpRead : OpWrite, 1, 256 * i + 16 * round, 15);
        submit(cmd, 0);
        cmd = make_io(2 - i % 2, OpWrite, 1, 256 * i + 16 * round + 8, 15);
        submit(cmd, 0);
      end
      source_ranges(ranges, 16 * round, '{5, 17, 2});
      submit_cvs(make_copy(3, 1, 1500 + 32 * round, ranges), StSuccess, 0, 0);
      ring_sq(1);
      ring_sq(2);
      ring_sq(3);
      wait_idle();
    end
  endtask

  // Fail unless the model allows only the two given statuses
  function automatic void expect_either(fxn_tb_cmd cmd, bit [14:0] first, bit [14:0] second);
    foreach (cmd.allowed[i])
    if (cmd.allowed[i] != first && cmd.allowed[i] != second)
      env.fail($sformatf("model allows %s for %s, outside what the specification gives", status_name(cmd.allowed[i]),
                         cmd.describe()));
  endfunction

  // The model accepts any status of a command with several failures, the specification only
  // that of its lowest failing block
  function automatic void expect_final(fxn_tb_cmd cmd, bit [14:0] status);
    if (!cmd.done || cmd.status != status)
      env.fail($sformatf("%s ended with %s, the specification gives %s for its lowest failing block",
                         cmd.describe(), cmd.done ? status_name(cmd.status) : "no completion", status_name(status)));
  endfunction

  task automatic test_failure_paths();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd zeroes;
    bytes_t old_images[$];
    int zeroed;
    basic_setup();
    for (int q = 2; q <= 8; q++) create_sq(q, 16, 1, 0);
    set_namespace(1, 0, 0, 0, 0, 4096, 1);
    set_atomicity(1, 3, 7);
    set_namespace(2, 0, 8, 0, 0, 4096);
    set_atomicity(2, 3, 0);
    set_protection(2, 1);
    set_namespace(3, 0, 0, 0, 0, 4096);
    set_atomicity(3, 7, 0);
    env.preload_blocks(0, 0, 512);
    env.preload_blocks(1, 0, 512);
    env.preload_blocks(2, 0, 512);
    env.preload_blocks(3, 0, 1024);

    env.note("Read piece with an UNRECOVERED_READ response, an uncorrectable block 2 and a deallocated block 5");
    env.arm_media_fault(1, 16, MediaUnrecoveredRead, MediaRead);
    env.media_uncorr[env.block_key(1, 18)] = 1;
    env.media_blocks.delete(env.block_key(1, 21));
    cmd = make_io(1, OpRead, 2, 16, 7);
    submit(cmd);
    wait_idle();
    expect_final(cmd, StUnrecoveredRead);

    env.note("Write piece with a host read error and a WRITE_FAULT response");
    env.arm_media_fault(1, 40, MediaWriteFault, MediaWrite);
    cmd = make_io(1, OpWrite, 2, 40, 7);
    env.host_read_errors.push_back(make_range(cmd.data_address(3 * 512), cmd.data_address(3 * 512) + 64, -1, 1));
    submit(cmd);
    expect_either(cmd, StDataTransfer, StWriteFault);
    wait_idle();
    env.host_read_errors.delete();
    env.media_fault_ns.delete();
    env.media_fault_lba.delete();
    env.media_fault_status.delete();
    env.media_fault_op.delete();

    env.note("Compare piece with a difference in block 3 and an uncorrectable block 1");
    cmd = compare_media(1, 2, 64, 7);
    flip_byte(cmd, 3, 17);
    env.media_uncorr[env.block_key(1, 65)] = 1;
    submit(cmd);
    wait_idle();
    expect_final(cmd, StUnrecoveredRead);

    // Give host writes a long response latency, so that the media failure is recorded first
    env.host_write_latency = 200;
    for (int order = 0; order < 2; order++) begin
      int unsigned bad_block = order ? 1 : 6;
      int unsigned written_block = order ? 6 : 1;
      env.note($sformatf("Read piece with an uncorrectable block %0d and a host write error on block %0d",
                         bad_block, written_block));
      env.media_uncorr[env.block_key(1, 200 + 8 * order + bad_block)] = 1;
      cmd = make_io(1, OpRead, 2, 200 + 8 * order, 7);
      env.host_write_errors.push_back(make_range(cmd.data_address(512 * written_block),
                                                 cmd.data_address(512 * written_block) + 64, -1, 1));
      submit(cmd);
      expect_either(cmd, StDataTransfer, StUnrecoveredRead);
      wait_idle();
      env.host_write_errors.delete();
    end
    env.host_write_latency = 60;

    env.note("64 single-block Writes on eight SQs answered together");
    env.media_write_latency = 200;
    for (int i = 0; i < 64; i++) io(cmd, 1 + i % 8, OpWrite, 1, 128 + i, 0, 0, 0, 0);
    for (int q = 1; q <= 8; q++) ring_sq(q);
    wait_idle();

    env.note("Reads of 16 to 64 KiB while the media read stream has gaps");
    env.media_ready_percent = 40;
    for (int i = 0; i < 6; i++) io(cmd, 1 + i % 2, OpRead, 4, 128 * i, 32 * (i % 4) + 31);
    wait_idle();
    env.media_ready_percent = 100;

    // Empty the Hard bucket with the first 4 KiB piece, so that the next pieces wait for tokens
    env.note("Write Zeroes with PRACT cut by an SQ delete while its next pieces wait for tokens");
    set_rate(2, 1, 16, 16, 256, 0);
    for (int b = 0; b < 64; b++) old_images.push_back(env.media_block(2, 256 + b));
    zeroes = make_blocks(8, OpWriteZeroes, 3, 256, 63, 0, 4'b1000);
    zeroes.cdw15 = {16'h0, 16'h0ABC};
    zeroes.cdw14 = 256;
    submit(zeroes);
    zeroes.allowed = '{StAbortSqDeletion};
    repeat (1500) @(posedge clk);
    delete_sq(8);
    expect_event(EvSqDeleted, 8);
    wait_idle();
    zeroed = 0;
    for (int b = 0; b < 64; b++) begin
      bytes_t now = env.media_block(2, 256 + b);
      if (env.same_bytes(now, cvs.zero_image(zeroes, b)) && zeroed == b) zeroed++;
      else if (!env.same_bytes(now, old_images[b]))
        env.fail($sformatf("block %0d of the cut Write Zeroes holds neither its old data nor a zero run from its first block",
                           256 + b));
    end
    env.note($sformatf("the cut Write Zeroes zeroed its first %0d blocks", zeroed));
    if (zeroed == 0 || zeroed == 64) env.fail($sformatf("the cut Write Zeroes zeroed %0d of 64 blocks, expected its issued pieces only", zeroed));
    set_rate(2, 0, 16, 16, 0, 0);

    env.note("the tenant's next Write Zeroes with PRACT");
    zeroes = make_blocks(1, OpWriteZeroes, 3, 384, 15, 0, 4'b1000);
    zeroes.cdw15 = {16'h0, 16'h0DEF};
    zeroes.cdw14 = 384;
    submit_cvs(zeroes, StSuccess);
    wait_idle();
  endtask

  // Check PI as far as the type allows: Guard and Application Tag, and the Reference Tag but for Type 3
  function automatic bit [2:0] format_checks(fxn_tb_namespace space);
    return (space.pi_type == 0) ? 3'b000 : (space.pi_type == 3) ? 3'b110 : 3'b111;
  endfunction

  task automatic test_metadata_formats();
    /*verilator no_inline_task*/
    int unsigned md_sizes[6] = '{8, 16, 24, 40, 56, 64};
    fxn_tb_cmd writes[$];
    fxn_tb_cmd cmd;
    int unsigned count = 0;
    basic_setup();
    foreach (md_sizes[m]) begin
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        for (int extended = 0; extended < 2; extended++) begin
          int unsigned index = count + 1;
          int unsigned pi_type = index % 4;
          bit guard32 = md_sizes[m] >= 16 && index % 3 == 0 && pi_type != 0;
          set_namespace(index, lba4k, md_sizes[m], extended, 0, 1024);
          env.namespaces[index].granule_shift = lba4k ? 2 : 4;
          if (pi_type != 0) set_protection(index, pi_type, guard32);
          else write_namespace(index);
          env.note($sformatf("namespace %0d: %0d + %0d B %s, Type %0d%s", index + 1, lba4k ? 4096 : 512,
                             md_sizes[m], extended ? "extended" : "separate", pi_type, guard32 ? ", 32b Guard" : ""));
          count++;
        end
      end
    end

    for (int round = 0; round < 2; round++) begin
      env.note($sformatf("round %0d: a Write on every format at a random offset in a 64-byte line", round));
      writes.delete();
      for (int unsigned n = 1; n <= count; n++) begin
        fxn_tb_namespace space = env.namespaces[n];
        int unsigned nlb = space.lba4k ? $urandom_range(0, 7) : $urandom_range(0, 15);
        bit pract = space.pi_type != 0 && $urandom_range(0, 1);
        cmd = pi_io(OpWrite, n + 1, 64 * round + $urandom_range(0, 31), nlb, {pract, pract ? 3'b000 : format_checks(space)},
                    16'h5A3C + 16'(n), 4 * $urandom_range(0, 15));
        if (space.pi_type != 0 && !pract) env.host_valid_pi(cmd);
        submit_expect(cmd, StSuccess, n == count);
        writes.push_back(cmd);
      end
      wait_idle();

      env.note($sformatf("round %0d: each Write read back and compared", round));
      foreach (writes[i]) begin
        fxn_tb_namespace space = env.namespaces[writes[i].ns_index];
        bit pract = space.pi_type != 0 && $urandom_range(0, 1);
        cmd = pi_io(OpRead, writes[i].nsid, writes[i].slba, writes[i].nlb, {pract, format_checks(space)},
                    writes[i].cdw15[15:0], 4 * $urandom_range(0, 15));
        submit_expect(cmd, StSuccess, 0);
        cmd = compare_of(writes[i]);
        submit_expect(cmd, StSuccess, i == writes.size() - 1);
      end
      wait_idle();
    end

    // Pieces of 512-byte blocks with more than 32 bytes of separate metadata hand back their
    // metadata chunks after the data, in a step that waits while the media write stream is slow
    env.note("Writes whose separate metadata fills two chunks, with the media write stream ready one cycle in three");
    env.media_ready_percent = 30;
    for (int unsigned n = 1; n <= count; n++) begin
      fxn_tb_namespace space = env.namespaces[n];
      if (space.lba4k || space.extended || space.md_bytes <= 32) continue;
      for (int i = 0; i < 8; i++) begin
        cmd = pi_io(OpWrite, n + 1, 256 + 16 * i, 15, {1'b0, format_checks(space)}, 16'h5A3C + 16'(n), 0);
        if (space.pi_type != 0) env.host_valid_pi(cmd);
        submit_expect(cmd, StSuccess, i == 7);
      end
    end
    wait_idle();
    env.media_ready_percent = 100;
  endtask

  // Delete SQ 2 a given number of cycles after the doorbell that makes its fused Write fetchable
  task automatic reserve_delete_round(int unsigned offset, longint unsigned slba);
    /*verilator no_inline_task*/
    fxn_tb_cmd slow;
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd round[3];
    bit [31:0] status;
    int polls = 0;
    create_sq(2, 16, 1, 0);
    slow = make_io(2, OpRead, 1, slba, 0);
    submit(slow, 0);
    first = compare_media(2, 1, slba + 8, 0);
    first.fuse = 2'b01;
    second = make_io(2, OpWrite, 1, slba + 8, 0);
    second.fuse = 2'b10;
    submit(first, 0);
    submit(second, 0);
    round = '{slow, first, second};
    foreach (round[i]) begin
      round[i].may_vanish = 1;
      round[i].allow(StAbortSqDeletion);
    end
    first.allow(StMissingFused);
    second.allow(StMissingFused);
    lite_write(FwQcmdQid, 2);
    ring_sq(2);
    repeat (offset) @(posedge clk);
    lite_write(FwQcmdOp, QopDeleteSq);
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 4000);
    if (status[31] || status[3:0] != QstDone) env.fail($sformatf("SQ 2 delete ended with QCMD_STATUS %08h", status));
    expect_event(EvSqDeleted, 2);
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd2});
    env.sqs[2].exists = 0;
    wait_idle();
    foreach (round[i]) if (!round[i].done) env.outstanding.delete(env.command_key(2, round[i].cid));
    env.note($sformatf("delete %0d cycles after the doorbell: Read %s, Compare %s, Write %s", offset,
                       slow.done ? status_name(slow.status) : "dropped", first.done ? status_name(first.status) : "dropped",
                       second.done ? status_name(second.status) : "dropped"));
  endtask

  task automatic test_reserve_cut();
    /*verilator no_inline_task*/
    fxn_tb_cmd slow;
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    basic_setup(0, 0, 0, 128);
    env.preload_blocks(0, 0, 512);
    set_tenant(0, 2);
    set_arbitration(0, 0, 0, 0);
    env.media_read_latency = 1500;

    env.note("SQ deleted around the fetch of a second half from the reserve slot");
    for (int offset = 76; offset <= 96; offset++) reserve_delete_round(offset, 16 * (offset - 76));

    env.note("the reserve slot after the deletions");
    reserve_pair(1, 400, slow, first, second);
    wait_idle();
    if (!second.done || second.status != StSuccess) env.fail("the second half was not fetched from the reserve slot");
    set_tenant(0, 16);
  endtask

  // Wait for the next media request of an operation and return its tag
  task automatic wait_media_request(int unsigned op, output int tag, output longint unsigned at);
    /*verilator no_inline_task*/
    longint unsigned limit = env.cycle + 20000;
    tag = -1;
    while (env.cycle < limit) begin
      @(posedge clk);
      if (med_req_valid && med_req_ready && med_req_op == 4'(op)) begin
        tag = med_req_tag;
        at = env.cycle;
        return;
      end
    end
    env.fail($sformatf("no media request of operation %0d within 20,000 cycles", op));
  endtask

  task automatic test_barrier_replay();
    /*verilator no_inline_task*/
    fxn_tb_cmd zeroes;
    fxn_tb_cmd held;
    fxn_tb_cmd late;
    int tag;
    longint unsigned start;
    longint unsigned at;
    longint unsigned lead;
    basic_setup();
    set_atomicity(0, 3, 0);
    env.preload_blocks(0, 0, 1024);
    create_sq(2, 64, 1, 0);
    lite_gap_max = 0;

    env.note("time from the doorbell of a lone Write to its media request");
    late = make_io(2, OpWrite, 1, 8, 3);
    submit(late, 0);
    start = env.cycle;
    ring_sq(2);
    wait_media_request(MediaWrite, tag, at);
    lead = at - start;
    wait_idle();
    env.note($sformatf("a lone Write reaches the media %0d cycles after its doorbell", lead));

    // Hold one Write behind the barrier, then ring a second one so that it reaches the lock gate
    // in the cycles around the barrier's fall
    for (int offset = -16; offset <= 14; offset += 2) begin
      longint unsigned base = 64 + 32 * (offset + 16);
      longint unsigned fall;
      zeroes = make_blocks(1, OpWriteZeroes, 1, base, 7);
      submit_cvs(zeroes, StSuccess);
      wait_media_request(MediaWriteZeroes, tag, at);
      fall = at + env.media_write_latency;
      held = make_io(1, OpWrite, 1, base + 16, 3);
      submit(held);
      late = make_io(2, OpWrite, 1, base + 18, 3);
      submit(late, 0);
      while (longint'(env.cycle + lead) < longint'(fall) + offset) @(posedge clk);
      ring_sq(2);
      wait_idle();
    end
    lite_gap_max = 3;
  endtask

  // Reset the instance again in the cycles after its drain request falls, while the backend
  // still holds its acknowledge high
  task automatic test_drain_ack_hold();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd writes[$];
    longint unsigned limit;
    if (!MediaDrainPort) env.fail("built without FXN_MEDIA_DRAIN, so the backend can't run on through an instance reset");
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.preload_blocks(0, 0, 512);
    media.drain_ack_hold = 20;
    env.media_drain_delay = 300;
    for (int round = 0; round < 4; round++) begin
      env.note($sformatf("round %0d: reset, then a second reset %0d cycles after med_drain_req falls", round, 3 * round));
      writes.delete();
      for (int i = 0; i < 8; i++) begin
        cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 8 * i + 64 * round, 7);
        submit(cmd, i % 4 == 3);
        if (cmd.opcode == OpWrite) writes.push_back(cmd);
      end
      repeat (300) @(posedge clk);
      consumer_enable = 0;
      admin_serve = 0;
      instance_reset();
      release_with_read();
      limit = env.cycle + 20000;
      while (!med_drain_req && env.cycle < limit) @(posedge clk);
      while (med_drain_req && env.cycle < limit) @(posedge clk);
      if (med_drain_req || !med_drain_ack) env.fail("the drain did not end with the acknowledge still high");
      repeat (3 * round) @(posedge clk);
      instance_reset(2 + round);
      release_with_read();

      // Start queue commands right after the release, the first with the reset QCMD_QID of 0
      if (round == 0) begin
        bit [31:0] status;
        lite_write(FwQcmdOp, QopCreateCq);
        do lite_read(FwQcmdStatus, status); while (status[31]);
        if (status[3:0] != QstBadQid) env.fail($sformatf("QCMD_STATUS %08h after a create of queue 0 at release", status));
        expect_event(EvQcmdDone, {4'(QstBadQid), 1'b0, 3'(QopCreateCq), 8'd0});
        qcmd(QopCreateCq, 7, 15, env.alloc_pages(1), {8'd1, 5'b0, 1'b1, 18'b0}, QstNotReady);
      end
      limit = env.cycle + 20000;
      while (media.draining && env.cycle < limit) @(posedge clk);
      if (media.draining) env.fail("the drain after the second reset did not end");
      setup_after_reset(1000 * (round + 1));
      expect_old_or_new(writes, "reset with the acknowledge held");
      write_read(1, 1, 300 + 16 * round, 7);
    end
    media.drain_ack_hold = 0;
    env.media_drain_delay = 0;
  endtask

  // Delete SQ 1 a given number of cycles after the doorbell of its Reads, while Reads of SQ 2
  // wait in the namespace queue behind an admission window of one piece
  task automatic delete_while_enqueued(int unsigned offset, longint unsigned slba);
    /*verilator no_inline_task*/
    fxn_tb_cmd doomed[$];
    fxn_tb_cmd kept[$];
    fxn_tb_cmd cmd;
    bit [31:0] status;
    int polls = 0;
    for (int i = 0; i < 6; i++) begin
      io(cmd, 2, OpRead, 1, slba + 8 * i, 7);
      kept.push_back(cmd);
    end
    repeat (200) @(posedge clk);
    for (int i = 0; i < 16; i++) begin
      cmd = make_io(1, OpRead, 1, slba + 64 + i, 0);
      submit(cmd, 0);
      cmd.may_vanish = 1;
      cmd.allow(StAbortSqDeletion);
      doomed.push_back(cmd);
    end
    lite_write(FwQcmdQid, 1);
    ring_sq(1);
    repeat (offset) @(posedge clk);
    lite_write(FwQcmdOp, QopDeleteSq);
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 4000);
    if (status[31] || status[3:0] != QstDone) env.fail($sformatf("SQ 1 delete ended with QCMD_STATUS %08h", status));
    expect_event(EvSqDeleted, 1);
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd1});
    env.sqs[1].exists = 0;
    wait_idle();
    foreach (doomed[i]) if (!doomed[i].done) env.outstanding.delete(env.command_key(1, doomed[i].cid));
    foreach (kept[i]) if (kept[i].status != StSuccess) env.fail($sformatf("%s of SQ 2 did not succeed", kept[i].describe()));
    begin
      int aborted = 0;
      int ran = 0;
      foreach (doomed[i]) begin
        if (doomed[i].done && doomed[i].status == StAbortSqDeletion) aborted++;
        else if (doomed[i].done) ran++;
      end
      env.note($sformatf("delete %0d cycles after the doorbell: %0d Reads of SQ 1 aborted, %0d ran, %0d dropped", offset,
                         aborted, ran, 16 - aborted - ran));
    end
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 100 * offset;
  endtask

  task automatic test_queue_paths();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    basic_setup();
    set_atomicity(0, 3, 0);
    create_sq(2, 64, 1, 0);
    env.preload_blocks(0, 0, 4096);

    env.note("SQ 1 deleted while its fetched Reads join a namespace queue that holds SQ 2's Reads");
    lite_write(FwAdmitWindow, 4096);
    env.media_read_latency = 600;
    for (int offset = 44; offset <= 86; offset += 6) delete_while_enqueued(offset, 25 * (offset - 44));
    lite_write(FwAdmitWindow, 32'h0010_0000);
    env.media_read_latency = 100;

    // Command limits whose shares of a command do not divide evenly over its pieces
    env.note("Reads of 200 and 300 blocks and a Copy of 5, 7 and 11 blocks under a command limit");
    set_atomicity(0, 7, 0);
    set_rate(0, 0, 16, 24, 0, 40000);
    io(cmd, 1, OpRead, 1, 1024, 199);
    io(cmd, 2, OpRead, 1, 1536, 299);
    source_ranges(ranges, 2048, '{5, 7, 11});
    submit_cvs(make_copy(1, 1, 2304, ranges), StSuccess);
    io(cmd, 2, OpWrite, 1, 2560, 199);
    wait_idle();
    set_rate(0, 0, 16, 16, 0, 0);

    env.note("admin entries fetched while I/O holds all but 8 of the 512 command slots");
    for (int q = 3; q <= 8; q++) create_sq(q, 128, 1, 0);
    set_tenant(0, 1023);
    env.media_read_latency = 6000;
    for (int i = 0; i < 504; i++) begin
      cmd = make_io(1 + i % 8, OpRead, 1, i, 0);
      submit(cmd, 0);
    end
    for (int q = 1; q <= 8; q++) ring_sq(q);
    repeat (1500) @(posedge clk);
    for (int i = 0; i < 12; i++) admin_command(8'h06, i == 11);
    wait_idle(60000);
    env.media_read_latency = 100;
    set_tenant(0, 16);
  endtask

  // Many one-block Compares, fused pairs and Reads at once on four SQs and four namespaces,
  // with media reads that land 20 cycles after their request
  task automatic test_compare_crowd();
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd cmd;
    basic_setup();
    for (int q = 2; q <= 4; q++) create_sq(q, 64, 1, 0);
    set_tenant(0, 64);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_namespace(2, 1, 0, 0, 0, 4096);
    set_namespace(3, 0, 8, 1, 0, 4096);
    set_protection(3, 1);
    for (int n = 0; n < 4; n++) begin
      set_atomicity(n, 3, 0, 0, 0, 0, 7);
      env.preload_blocks(n, 0, 1024);
    end
    env.preload_pi_blocks(3, 0, 1024);
    for (int round = 0; round < 4; round++) begin
      env.note($sformatf("round %0d: 48 Compares, fused pairs and Reads on four namespaces", round));
      for (int i = 0; i < 48; i++) begin
        int unsigned sqid = 1 + i % 4;
        int unsigned nsid = 1 + (i / 4) % 4;
        longint unsigned slba = 256 * round + 4 * i;
        case (i % 3)
          0: begin
            cmd = compare_media(sqid, nsid, slba, 0);
            if (i % 2) flip_byte(cmd, 0, 5);
            submit(cmd, 0);
          end
          1: begin
            first = compare_media(sqid, nsid, slba, 0);
            first.fuse = 2'b01;
            if (i % 4 == 1) flip_byte(first, 0, 9);
            second = make_io(sqid, OpWrite, nsid, slba, 0);
            second.fuse = 2'b10;
            if (env.namespaces[nsid-1].pi_type != 0) env.host_valid_pi(second);
            submit(first, 0);
            submit(second, 0);
          end
          default: begin
            cmd = make_io(sqid, OpRead, nsid, slba, 1);
            submit(cmd, 0);
          end
        endcase
      end
      for (int q = 1; q <= 4; q++) ring_sq(q);
      wait_idle();
    end
    set_tenant(0, 16);
  endtask

  // Writes that fail their Guard check on the media write stream, answered by the media a cycle
  // after their last beat, while many other pieces end beside them
  task automatic test_guard_abort_race();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    for (int q = 2; q <= 4; q++) create_sq(q, 64, 1, 0);
    set_tenant(0, 64);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 3, 0);
    set_protection(1, 1);
    env.preload_blocks(0, 0, 1024);
    env.preload_pi_blocks(1, 0, 1024);
    env.media_write_latency = 1;
    for (int round = 0; round < 6; round++) begin
      env.note($sformatf("round %0d: four Writes with a spoiled Guard beside 12 Reads and Writes", round));
      for (int w = 0; w < 4; w++) begin
        int unsigned block = (2 * w + round) % 8;
        cmd = pi_io(OpWrite, 2, 512 + 64 * round + 16 * w, 7, 4'b0100);
        env.host_valid_pi(cmd);
        env.host_set_pi(cmd, block, cmd.cdw15[15:0], 80'(cmd.slba + block), 1);
        submit_expect(cmd, StGuardCheck, 0);
      end
      for (int i = 0; i < 12; i++) begin
        io(cmd, 2 + i % 3, i % 2 ? OpRead : OpWrite, 1, 64 * round + 4 * i, 3, 0, 0, 0);
      end
      for (int q = 1; q <= 4; q++) ring_sq(q);
      wait_idle();
    end
    set_tenant(0, 16);
  endtask
