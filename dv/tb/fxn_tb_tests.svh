// Top-level tests

  // Cycle budget of each test
  function automatic longint unsigned test_budget(string name);
    case (name)
      "random_1", "random_2", "random_3", "random_init": return 400000;
      "random_pi", "random_atomic", "random_compare": return 1000000;
      "perf_random_read": return 400000;
      "perf_seq_4k", "perf_seq_512": return 600000;
      "hard_bytes", "hard_commands": return 2000000;
      "coalescing", "cq_wrap_full", "sq_delete", "ctrl_disable", "admin": return 200000;
      default: begin
        longint unsigned budget;
        if (budget_cvs(name, budget) || budget_host(name, budget) || budget_rate(name, budget) ||
            budget_stop(name, budget))
          return budget;
        return 150000;
      end
    endcase
  endfunction

  task automatic run_test(string name);
    /*verilator no_inline_task*/
    if ($test$plusargs("media_order_check")) media_order_start();
    case (name)
      "smoke": fork
        test_smoke();
      join
      "prp2": fork
        test_prp2();
      join
      "prp_list": fork
        test_prp_list();
      join
      "first_offset": fork
        test_first_offset();
      join
      "formats": fork
        test_formats();
      join
      "nlb_zero": fork
        test_nlb_zero();
      join
      "lba_range": fork
        test_lba_range();
      join
      "validation": fork
        test_validation();
      join
      "fused": fork
        test_fused();
      join
      "doorbell_errors": fork
        test_doorbell_errors();
      join
      "cq_wrap_full": fork
        test_cq_wrap_full();
      join
      "sq_fetch_boundary": fork
        test_sq_fetch_boundary();
      join
      "sq_fetch_error": fork
        test_sq_fetch_error();
      join
      "data_write_error": fork
        test_data_write_error();
      join
      "data_read_error": fork
        test_data_read_error();
      join
      "media_errors": fork
        test_media_errors();
      join
      "dealloc": fork
        test_dealloc();
      join
      "media_reorder": fork
        test_media_reorder();
      join
      "overlap": fork
        test_overlap();
      join
      "write_burst": fork
        test_write_burst();
      join
      "small_limits": fork
        test_small_limits();
      join
      "msix_mask": fork
        test_msix_mask();
      join
      "coalescing": fork
        test_coalescing();
      join
      "admin": fork
        test_admin();
      join
      "sq_delete": fork
        test_sq_delete();
      join
      "ctrl_disable": fork
        test_ctrl_disable();
      join
      "lite_responses": fork
        test_lite_responses();
      join
      "reset_traffic": fork
        test_reset_traffic();
      join
      "random_1", "random_2", "random_3": fork
        test_random(600);
      join
      "random_init": fork
        test_random(200);
      join
      "random_pi": fork
        test_random_pi(2000);
      join
      "random_atomic": fork
        test_random_atomic(75);
      join
      "random_compare": fork
        test_random_compare(70);
      join
      "atomic_unit1": fork
        test_atomic(3, 0, 0, 0, 24);
      join
      "atomic_unit8": fork
        test_atomic(3, 7, 0, 0, 24);
      join
      "atomic_unit16": fork
        test_atomic(4, 15, 0, 0, 24);
      join
      "atomic_boundary_mam": fork
        test_atomic(3, 7, 1, 1, 24);
      join
      "atomic_boundary_single": fork
        test_atomic(3, 7, 1, 0, 24);
      join
      "locks_namespaces": fork
        test_locks_namespaces();
      join
      "compare": fork
        test_compare();
      join
      "caw": fork
        test_caw();
      join
      "pi_type1": fork
        test_pi_type1();
      join
      "pi_pract": fork
        test_pi_pract();
      join
      "pi_types": fork
        test_pi_types();
      join
      "pi_pieces": fork
        test_pi_pieces();
      join
      "pi_edges": fork
        test_pi_edges();
      join
      "perf_random_read": fork
        test_perf_random_read();
      join
      "perf_seq_4k": fork
        test_perf_sequential(1);
      join
      "perf_seq_512": fork
        test_perf_sequential(0);
      join
      "perf_seq_sgl_read": fork
        test_perf_seq_sgl(0, 0);
      join
      "perf_seq_sgl_write": fork
        test_perf_seq_sgl(1, 0);
      join
      "perf_seq_sgl_meta": fork
        test_perf_seq_sgl(0, 1);
      join
      "perf_seq_sgl_small_read": fork
        test_perf_seq_sgl(0, 0, 512);
      join
      "perf_seq_sgl_small_meta_read": fork
        test_perf_seq_sgl(0, 1, 512);
      join
      "perf_seq_sgl_small_write": fork
        test_perf_seq_sgl(1, 0, 512);
      join
      "perf_seq_sgl_edge_read": fork
        test_perf_seq_sgl(0, 0, 512, 4, 'hFC0);
      join
      "perf_seq_sgl_edge_write": fork
        test_perf_seq_sgl(1, 0, 512, 4, 'hFC0);
      join
      "perf_seq_512_long_read": fork
        test_perf_sequential(0, 40, 11, 1, 0);
      join
      "perf_seq_512_long_write": fork
        test_perf_sequential(0, 40, 11, 1, 1);
      join
      "perf_seq_sgl_small_long_read": fork
        test_perf_seq_sgl(0, 0, 512, 0, -1, 40, 11, 1);
      join
      "hard_bytes": fork
        test_hard_bytes();
      join
      "hard_commands": fork
        test_hard_commands();
      join
      default: begin
        bit found;
        run_test_cvs(name, found);
        if (!found) run_test_host(name, found);
        if (!found) run_test_rate(name, found);
        if (!found) run_test_stop(name, found);
        if (!found) run_test_paths(name, found);
        if (!found) env.fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // Submit one I/O command and return it
  task automatic io(output fxn_tb_cmd cmd, input int unsigned sqid, input bit [7:0] opcode,
                    input bit [31:0] nsid, input longint unsigned slba, input int unsigned nlb,
                    input int unsigned first_offset = 0, input int unsigned list_offset = 0,
                    input bit ring = 1);
    /*verilator no_inline_task*/
    cmd = make_io(sqid, opcode, nsid, slba, nlb, first_offset, list_offset);
    submit(cmd, ring);
  endtask

  // Write a range, then read it back
  task automatic write_read(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                            int unsigned nlb, int unsigned first_offset = 0,
                            int unsigned list_offset = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    io(cmd, sqid, OpWrite, nsid, slba, nlb, first_offset, list_offset);
    if (!cmd.allows(StSuccess)) env.fail($sformatf("model rejects %s", cmd.describe()));
    wait_idle();
    io(cmd, sqid, OpRead, nsid, slba, nlb, (first_offset + 64) % PageBytes & ~32'd3, list_offset);
    wait_idle();
  endtask

  task automatic test_smoke();
    /*verilator no_inline_task*/
    basic_setup();
    env.note("write 8 blocks and read them back");
    write_read(1, 1, 16, 7);
    write_read(1, 1, 40, 0);
  endtask

  task automatic test_prp2();
    /*verilator no_inline_task*/
    basic_setup();
    env.note("two-page transfers through PRP2");
    write_read(1, 1, 0, 15);
    write_read(1, 1, 100, 7, 'h200);
    write_read(1, 1, 200, 1, 'hF00);
  endtask

  task automatic test_prp_list();
    /*verilator no_inline_task*/
    basic_setup();
    env.note("PRP list in one page");
    write_read(1, 1, 0, 31);
    env.note("PRP list whose first page holds one entry and the pointer");
    write_read(1, 1, 64, 31, 0, 'hFF0);
    env.note("PRP list over two pages at the largest transfer");
    write_read(1, 1, 512, 511, 'h100, 'hF80);
  endtask

  task automatic test_first_offset();
    /*verilator no_inline_task*/
    int unsigned offsets[4] = '{4, 'h1FC, 'h800, 'hFFC};
    basic_setup();
    foreach (offsets[i]) begin
      env.note($sformatf("first offset %0h", offsets[i]));
      write_read(1, 1, 32 * i, 4 + 3 * i, offsets[i]);
    end
  endtask

  task automatic test_formats();
    /*verilator no_inline_task*/
    int unsigned index = 0;
    int unsigned md_sizes[3] = '{0, 8, 64};
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    for (int lba4k = 0; lba4k < 2; lba4k++) begin
      for (int m = 0; m < 3; m++) begin
        for (int extended = 0; extended < 2; extended++) begin
          if (md_sizes[m] == 0 && extended == 1) continue;
          env.note($sformatf("format %0d B data, %0d B metadata, %s", lba4k ? 4096 : 512,
                             md_sizes[m], extended ? "extended" : "separate"));
          set_namespace(index, lba4k, md_sizes[m], extended, 0, 1024);
          write_read(1, index + 1, 8, 3, 'h40);
          write_read(1, index + 1, 20, 0, 0);
          index++;
        end
      end
    end
  endtask

  task automatic test_nlb_zero();
    /*verilator no_inline_task*/
    basic_setup();
    set_namespace(1, 1, 0, 0, 0, 256);
    env.note("one block on 512 B and 4 KiB formats");
    write_read(1, 1, 7, 0);
    write_read(1, 2, 9, 0, 'h10);
  endtask

  task automatic test_lba_range();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    env.note("range ending at NSZE - 1");
    write_read(1, 1, 4088, 7);
    env.note("range ending one block past NSZE - 1");
    cmd = make_io(1, OpWrite, 1, 4089, 7);
    submit_expect(cmd, StLbaRange);
    cmd = make_io(1, OpRead, 1, 4095, 1);
    submit_expect(cmd, StLbaRange);
    cmd = make_io(1, OpRead, 1, 64'hFFFF_FFFF_FFFF_FFFF, 0);
    submit_expect(cmd, StLbaRange);
    wait_idle();
  endtask

  task automatic test_validation();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    bit [7:0] opcodes[5] = '{8'h03, 8'h0D, 8'h11, 8'h7F, 8'hFF};
    bit [31:0] nsids[5] = '{0, 33, 7, 2, 32'hFFFF_FFFF};
    basic_setup();
    set_namespace(1, 0, 0, 0, 1, 1024);
    set_namespace(2, 0, 12, 0, 0, 1024);
    set_namespace(3, 0, 8, 0, 0, 1024, 0, 32'h0, 1, 1);
    set_protection(3, 1, 1);
    set_namespace(4, 0, 8, 0, 0, 1024);
    set_namespace(5, 0, 8, 1, 0, 1024);

    env.note("fused field");
    cmd = make_io(1, OpRead, 1, 0, 0);
    cmd.fuse = 2'b11;
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 1, 0, 0);
    cmd.fuse = 2'b01;
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 1, 0, 0);
    cmd.fuse = 2'b10;
    submit_expect(cmd, StMissingFused);

    env.note("opcodes");
    foreach (opcodes[i]) begin
      cmd = make_io(1, opcodes[i], 1, 0, 0);
      submit_expect(cmd, StInvalidOpcode);
    end

    env.note("namespaces");
    foreach (nsids[i]) begin
      cmd = make_io(1, OpRead, nsids[i], 0, 0);
      submit_expect(cmd, StInvalidNamespace);
    end
    cmd = make_io(1, OpFlush, 2, 0, 0);
    submit_expect(cmd, StInvalidNamespace);
    cmd = make_io(1, OpFlush, 32'hFFFF_FFFF, 0, 0);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpFlush, 1, 0, 0);
    submit_expect(cmd, StSuccess);

    env.note("formats that are not usable");
    cmd = make_io(1, OpRead, 3, 0, 0);
    submit_expect(cmd, StInvalidNamespace);
    cmd = make_io(1, OpWrite, 4, 0, 0);
    submit_expect(cmd, StInvalidNamespace);

    env.note("Compare is accepted like a Read");
    cmd = make_io(1, OpCompare, 1, 4095, 1);
    submit_expect(cmd, StLbaRange);
    cmd = make_io(1, OpCompare, 1, 0, 0);
    cmd.prp1 += 2;
    submit_expect(cmd, StPrpOffset);

    env.note("PSDT");
    cmd = make_io(1, OpRead, 1, 0, 0);
    cmd.psdt = 2'b11;
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 1, 0, 0);
    cmd.psdt = 2'b11;
    submit_expect(cmd, StInvalidField);

    env.note("range, then checks that come after it");
    cmd = make_io(1, OpRead, 1, 4096, 0);
    cmd.prp1 += 2;
    submit_expect(cmd, StLbaRange);

    env.note("largest transfer");
    lite_write(FwIoCfg, 1);
    env.mdts = 1;
    wait_idle();
    cmd = make_io(1, OpRead, 1, 0, 15);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 1, 0, 16);
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 6, 0, 15);
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 5, 0, 15);
    submit_expect(cmd, StSuccess);
    wait_idle();
    lite_write(FwIoCfg, 6);
    env.mdts = 6;

    env.note("PRP1 offset");
    cmd = make_io(1, OpWrite, 1, 0, 0);
    cmd.prp1 += 2;
    submit_expect(cmd, StPrpOffset);
    cmd = make_io(1, OpRead, 1, 0, 0);
    cmd.prp1 += 1;
    submit_expect(cmd, StPrpOffset);

    env.note("metadata pointer");
    cmd = make_io(1, OpRead, 5, 0, 0);
    cmd.mptr += 2;
    submit_expect(cmd, StInvalidField);
    cmd = make_io(1, OpWrite, 6, 0, 0);
    cmd.mptr += 2;
    submit_expect(cmd, StSuccess);

    env.note("PRP2 and list pointers");
    cmd = make_io(1, OpRead, 1, 0, 15);
    cmd.prp2 += 'h10;
    submit_expect(cmd, StPrpOffset);
    cmd = make_io(1, OpWrite, 1, 0, 31);
    cmd.prp2 += 4;
    submit_expect(cmd, StPrpOffset);
    wait_idle();
  endtask

  // Compare FUSE=01 followed by the Write it pairs with
  task automatic fused_pair(int unsigned sqid, longint unsigned slba, bit same_range,
                            output fxn_tb_cmd first, output fxn_tb_cmd second);
    /*verilator no_inline_task*/
    first = make_io(sqid, OpCompare, 1, slba, 0);
    first.fuse = 2'b01;
    second = make_io(sqid, OpWrite, 1, same_range ? slba : slba + 1, 0);
    second.fuse = 2'b10;
  endtask

  task automatic test_fused();
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd cmd;
    fxn_tb_range error_range;
    basic_setup(0, 0, 0, 128);

    env.note("formed pair");
    fused_pair(1, 10, 1, first, second);
    submit(first, 0);
    submit(second, 1);
    wait_idle();

    env.note("pair with a different range");
    fused_pair(1, 20, 0, first, second);
    submit(first, 0);
    submit(second, 1);
    wait_idle();

    env.note("first followed by a plain Read");
    fused_pair(1, 30, 1, first, second);
    submit(first, 0);
    io(cmd, 1, OpRead, 1, 30, 0);
    wait_idle();

    env.note("lone second");
    fused_pair(1, 40, 1, first, second);
    submit_expect(second, StMissingFused);
    wait_idle();

    env.note("first at the tail");
    fused_pair(1, 50, 1, first, second);
    submit_expect(first, StMissingFused);
    wait_idle();

    env.note("formed pairs that fill the tenant's slot quota");
    set_tenant(0, 2);
    for (int i = 0; i < 4; i++) begin
      fused_pair(1, 70 + i, 1, first, second);
      submit(first, 0);
      submit(second, i == 3);
    end
    wait_idle(20000);
    set_tenant(0, 16);

    // Hold a first command by failing the fetch of its second half, then delete the SQ
    env.note("first held during SQ deletion");
    while (env.sqs[1].tail != 63) begin
      cmd = make_io(1, OpFlush, 1, 0, 0);
      submit(cmd, 0);
    end
    ring_sq(1);
    wait_idle();
    fused_pair(1, 60, 1, first, second);
    error_range = new(env.sqs[1].base + 64 * 64, env.sqs[1].base + 64 * 72);
    env.host_read_errors.push_back(error_range);
    submit(first, 0);
    submit(second, 1);
    first.allowed = '{StMissingFused};
    second.allowed.delete();
    second.may_vanish = 1;
    expect_event(EvSqFetchError, 1);
    repeat (2000) @(posedge clk);
    if (first.done) env.fail("held first fused command completed before its SQ was deleted");
    delete_sq(1);
    expect_event(EvSqDeleted, 1);
    if (!first.done) env.fail("held first fused command did not complete on SQ deletion");
    env.outstanding.delete(env.command_key(1, second.cid));
    env.host_read_errors.delete();
  endtask

  task automatic test_doorbell_errors();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    env.note("doorbells before the controller is ready");
    lite_write(RegDoorbell + 8, 1);
    expect_event(EvDbInvalidReg, 2);
    basic_setup();

    env.note("queue numbers past the last queue and queues that do not exist");
    lite_write(RegDoorbell + 8 * 129, 1);
    expect_event(EvDbInvalidReg, 258);
    lite_write(RegDoorbell + 8 * 200 + 4, 1);
    expect_event(EvDbInvalidReg, 401);
    lite_write(RegDoorbell + 8 * 5, 1);
    expect_event(EvDbInvalidReg, 10);
    lite_write(RegDoorbell + 8 * 5 + 4, 0);
    expect_event(EvDbInvalidReg, 11);
    lite_write(RegDoorbell + 8 * 5, 1, 4'b1101);
    expect_event(EvDbInvalidValue, 10);
    lite_write(RegDoorbell + 8 * 130, 1, 4'b0001);
    expect_event(EvDbInvalidReg, 260);

    env.note("strobes and values");
    lite_write(RegDoorbell + 8, 3, 4'b0001);
    expect_event(EvDbInvalidValue, 2);
    lite_write(RegDoorbell + 8, 3, 4'b1100);
    expect_event(EvDbInvalidValue, 2);
    lite_write(RegDoorbell + 8, 64);
    expect_event(EvDbInvalidValue, 2);

    env.note("CQ head outside the used entries");
    lite_write(RegDoorbell + 12, 5);
    expect_event(EvDbInvalidValue, 3);
    lite_write(RegDoorbell + 12, 64);
    expect_event(EvDbInvalidValue, 3);
    repeat (1500) @(posedge clk);
    if (env.cqe_log.size() != 0) env.fail("an ignored doorbell started a fetch");

    env.note("normal operation after the errors");
    write_read(1, 1, 0, 3);
    consumer_enable = 0;
    repeat (100) @(posedge clk);
    lite_write(RegDoorbell + 12, (env.cqs[1].expected_index + 1) % 64);
    expect_event(EvDbInvalidValue, 3);
    lite_write(RegDoorbell + 12, env.cqs[1].expected_index);
    env.cqs[1].head_rung = env.cqs[1].expected_index;
    consumer_enable = 1;
    expect_no_event(EvDbInvalidValue);
    expect_no_event(EvDbInvalidReg);

    env.note("event queue overflow and the event interrupt");
    admin_serve = 0;
    lite_write(FwIrqMask, 1);
    if (fw_irq !== 1'b0) env.fail("fw_irq high with no event queued");
    for (int i = 0; i < 20; i++) lite_write(RegDoorbell + 8 * (10 + i), 1);
    repeat (20) @(posedge clk);
    if (fw_irq !== 1'b1) env.fail("fw_irq low with events queued and enabled");
    lite_expect(FwEvtStatus, 32'h0000_0110, 32'h0000_011F);
    lite_write(FwEvtStatus, 32'h100);
    lite_expect(FwEvtStatus, 32'h0000_0010, 32'h0000_011F);
    for (int i = 0; i < 16; i++) lite_expect(FwEvtPop, {1'b1, 7'b0, 8'(EvDbInvalidReg), 16'(20 + 2 * i)});
    lite_expect(FwEvtPop, 0, 32'h8000_0000);
    repeat (4) @(posedge clk);
    if (fw_irq !== 1'b0) env.fail("fw_irq high after every event was popped");
    lite_write(FwIrqMask, 0);
    admin_serve = 1;
  endtask

  task automatic test_cq_wrap_full();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int seen;
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    set_vector(2, 64'hFEE0_2000, 32'h102);
    host_enable();
    set_namespace(0, 0, 0, 0, 0, 4096);
    create_cq(1, 4, 1, 1);
    create_sq(1, 32, 1, 0);
    create_cq(2, 16, 2, 1);
    create_sq(2, 16, 2, 0);
    env.cqs[1].hold = 1;

    env.note("fill CQ 1 and hold its head");
    for (int i = 0; i < 10; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 8 * i, 0);
      submit(cmd, i == 9);
    end
    repeat (6000) @(posedge clk);
    seen = 0;
    foreach (env.cqe_log[i]) if (env.cqe_log[i].cq == 1) seen++;
    if (seen != 3) env.fail($sformatf("CQ 1 of 4 entries holds %0d CQEs while full, expected 3", seen));

    env.note("CQ 2 goes on while CQ 1 is full");
    io(cmd, 2, OpWrite, 1, 500, 1);
    repeat (8000) begin
      if (cmd.done) break;
      @(posedge clk);
    end
    if (!cmd.done) env.fail("completion on CQ 2 waited behind a full CQ 1");

    env.note("free CQ 1 one entry at a time");
    for (int round = 0; round < 8; round++) begin
      int earlier = 0;
      int after = 0;
      foreach (env.cqe_log[i]) if (env.cqe_log[i].cq == 1) earlier++;
      ring_cq(1, (env.cqs[1].head_rung + 1) % 4);
      repeat (1500) @(posedge clk);
      foreach (env.cqe_log[i]) if (env.cqe_log[i].cq == 1) after++;
      if (earlier < 10 && after != earlier + 1)
        env.fail($sformatf("one freed entry let %0d CQEs through", after - earlier));
      if (after == 10) break;
    end
    env.cqs[1].hold = 0;
    wait_idle();
  endtask

  task automatic test_sq_fetch_boundary();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup(0, 0, 0, 128);
    env.note("advance the SQ to entry 61");
    for (int i = 0; i < 61; i++) begin
      cmd = make_io(1, i % 3 == 0 ? OpWrite : OpFlush, 1, i, 0);
      submit(cmd, i % 16 == 15 || i == 60);
    end
    wait_idle();
    env.note("entries 61 to 68 with one doorbell");
    for (int i = 61; i <= 68; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, i, 0);
      submit(cmd, i == 68);
    end
    wait_idle();
  endtask

  task automatic test_sq_fetch_error();
    /*verilator no_inline_task*/
    fxn_tb_cmd broken[$];
    fxn_tb_cmd cmd;
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(1, 16);
    set_namespace(0, 0, 0, 0, 0, 4096);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    create_sq(2, 64, 1, 1);
    env.host_read_errors.push_back(make_range(env.sqs[1].base, env.sqs[1].base + 64 * 8));

    env.note("fetch error on SQ 1 while SQ 2 runs");
    for (int i = 0; i < 4; i++) begin
      cmd = make_io(1, OpRead, 1, i, 0);
      submit(cmd, i == 3);
      cmd.allowed.delete();
      cmd.may_vanish = 1;
      broken.push_back(cmd);
    end
    for (int i = 0; i < 12; i++) begin
      cmd = make_io(2, i % 2 ? OpRead : OpWrite, 2, 16 + i, 1);
      submit(cmd, i % 4 == 3);
    end
    expect_event(EvSqFetchError, 1);
    wait_idle();
    foreach (broken[i]) if (broken[i].done) env.fail("a dropped SQ entry completed");

    env.note("SQ 1 stays stopped, then is deleted and made again");
    io(cmd, 1, OpRead, 1, 9, 0);
    cmd.may_vanish = 1;
    cmd.allowed.delete();
    broken.push_back(cmd);
    repeat (2000) @(posedge clk);
    env.host_read_errors.delete();
    delete_sq(1);
    expect_event(EvSqDeleted, 1);
    foreach (broken[i]) env.outstanding.delete(env.command_key(1, broken[i].cid));
    create_sq(1, 64, 1, 0);
    write_read(1, 1, 100, 3);
    write_read(2, 2, 100, 3);
  endtask

  task automatic test_data_write_error();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd failing;
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    set_vector(2, 64'hFEE0_2000, 32'h102);
    host_enable();
    set_tenant(1, 16);
    set_namespace(0, 0, 0, 0, 0, 4096);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    create_cq(2, 64, 2, 1);
    create_sq(2, 64, 2, 1);
    env.preload_blocks(0, 0, 64);
    env.preload_blocks(1, 0, 64);

    env.note("error response on one beat of a Read's data");
    failing = make_io(1, OpRead, 1, 0, 15);
    begin
      addr_t beat = failing.data_address(5 * 512 + 128);
      env.host_write_errors.push_back(make_range(beat, beat + 64, -1, 1));
    end
    submit(failing);
    if (!failing.allows(StDataTransfer)) env.fail("model does not predict Data Transfer Error");
    for (int i = 0; i < 16; i++) begin
      io(cmd, 2, i % 2 ? OpWrite : OpRead, 2, 4 * i, 3);
    end
    wait_idle();
    env.note("next commands of both tenants");
    for (int i = 0; i < 8; i++) begin
      io(cmd, 1, OpRead, 1, 16 + i, 0);
      io(cmd, 2, OpRead, 2, 16 + i, 0);
    end
    wait_idle();
  endtask

  task automatic test_data_read_error();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    env.preload_blocks(0, 0, 256);
    env.preload_blocks(1, 0, 256);

    env.note("error response on a Write's data read");
    cmd = make_io(1, OpWrite, 1, 0, 15);
    begin
      addr_t beat = cmd.data_address(3000);
      env.host_read_errors.push_back(make_range(beat & ~addr_t'(63), (beat & ~addr_t'(63)) + 64, -1, 1));
    end
    submit_expect(cmd, StDataTransfer);
    wait_idle();

    env.note("error response on a Write's metadata read");
    cmd = make_io(1, OpWrite, 2, 40, 7);
    env.host_read_errors.push_back(make_range(cmd.mptr & ~addr_t'(63), (cmd.mptr & ~addr_t'(63)) + 64, -1,
                                       1));
    submit_expect(cmd, StDataTransfer);
    wait_idle();

    env.note("error response on a PRP list read");
    cmd = make_io(1, OpRead, 1, 100, 31);
    begin
      addr_t list = cmd.prp2;
      env.host_read_errors.push_back(make_range(list & ~addr_t'(63), (list & ~addr_t'(63)) + 64, -1, 1));
    end
    submit_expect(cmd, StDataTransfer);
    wait_idle();

    env.note("clean commands afterwards");
    write_read(1, 1, 0, 15);
    write_read(1, 2, 40, 7);
  endtask

  task automatic test_media_errors();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    env.preload_blocks(0, 0, 512);

    env.note("write fault");
    env.arm_media_fault(0, 102, MediaWriteFault, MediaWrite);
    cmd = make_io(1, OpWrite, 1, 100, 3);
    submit_expect(cmd, StWriteFault);
    wait_idle();

    env.note("unrecovered read on the request");
    env.arm_media_fault(0, 200, MediaUnrecoveredRead, MediaRead);
    cmd = make_io(1, OpRead, 1, 200, 7);
    submit_expect(cmd, StUnrecoveredRead);
    wait_idle();

    env.note("uncorrectable block");
    env.media_uncorr[env.block_key(0, 303)] = 1;
    cmd = make_io(1, OpRead, 1, 300, 7);
    submit_expect(cmd, StUnrecoveredRead);
    wait_idle();

    env.note("internal error from the media");
    env.arm_media_fault(0, 400, MediaInternal, MediaRead);
    cmd = make_io(1, OpRead, 1, 400, 0);
    submit_expect(cmd, StInternal);
    env.arm_media_fault(0, 410, MediaAborted, MediaWrite);
    cmd = make_io(1, OpWrite, 1, 410, 0);
    submit_expect(cmd, StInternal);
    wait_idle();

    env.note("the same ranges afterwards");
    write_read(1, 1, 100, 3);
    write_read(1, 1, 200, 7);
  endtask

  task automatic test_dealloc();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(0, 0, 8, 0, 0, 4096, 1);
    set_namespace(1, 0, 8, 0, 0, 4096, 0, 32'h1234_5678);
    set_namespace(2, 1, 64, 1, 0, 4096, 0, 32'hA5C3_0F96);

    env.note("unwritten blocks with DULBE set");
    cmd = make_io(1, OpRead, 1, 0, 7);
    submit_expect(cmd, StDeallocated);
    wait_idle();
    env.preload_blocks(0, 10, 4);
    cmd = make_io(1, OpRead, 1, 10, 4);
    submit_expect(cmd, StDeallocated);
    cmd = make_io(1, OpRead, 1, 10, 3);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("unwritten blocks with DULBE clear read the pattern");
    cmd = make_io(1, OpRead, 2, 0, 7);
    submit_expect(cmd, StSuccess);
    env.preload_blocks(1, 20, 2);
    cmd = make_io(1, OpRead, 2, 19, 4);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 3, 5, 2, 'h80);
    submit_expect(cmd, StSuccess);
    wait_idle();
  endtask

  task automatic test_media_reorder();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.preload_blocks(0, 0, 512);
    env.preload_blocks(1, 0, 128);
    env.note("reads answered out of order and interleaved");
    for (int i = 0; i < 24; i++) begin
      io(cmd, 1, OpRead, 1 + i % 2, 16 * i % 120, 7 + i % 9, (i % 4) * 'h100, 0, i % 4 == 3);
    end
    ring_sq(1);
    wait_idle();
    env.media_random_order = 0;
    env.note("reads answered in order");
    for (int i = 0; i < 8; i++) io(cmd, 1, OpRead, 1, 64 * i, 31);
    wait_idle();
  endtask

  task automatic test_overlap();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    create_sq(2, 64, 1, 0);
    env.preload_blocks(1, 0, 64);
    env.note("overlapping Writes and Reads in flight together");
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 12; i++) begin
        longint unsigned slba = $urandom_range(0, 24);
        io(cmd, 1 + i % 2, i % 3 == 2 ? OpRead : OpWrite, 2, slba, $urandom_range(0, 7),
           4 * $urandom_range(0, 1023), 0, 0);
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();
      env.note("read the whole range once the writers are done");
      io(cmd, 1, OpRead, 2, 0, 31);
      wait_idle();
    end
  endtask

  // Many one-block write pieces in flight at once
  task automatic test_write_burst();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_namespace(2, 1, 0, 0, 0, 4096);
    for (int nsid = 1; nsid <= 3; nsid++) begin
      env.note($sformatf("16 Writes of 4 blocks on namespace %0d behind one doorbell, then Reads", nsid));
      for (int i = 0; i < 16; i++) begin
        cmd = make_io(1, OpWrite, nsid, 1024 + 4 * i, 3, 4 * $urandom_range(0, 1023));
        submit(cmd, 0);
      end
      ring_sq(1);
      wait_idle(40000);
      for (int i = 0; i < 16; i++) begin
        cmd = make_io(1, OpRead, nsid, 1024 + 4 * i, 3, 4 * $urandom_range(0, 1023));
        submit(cmd, 0);
      end
      ring_sq(1);
      wait_idle(40000);
    end
  endtask

  task automatic test_small_limits();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.note("admission window, buffer credit and read caps far below one command");
    lite_write(FwAdmitWindow, 4096);
    lite_write(FwReadCap, 8192);
    set_tenant(0, 16, 8, 4096);
    write_read(1, 1, 0, 127);
    write_read(1, 2, 0, 15, 'h100);
    for (int i = 0; i < 6; i++) io(cmd, 1, i % 2 ? OpRead : OpWrite, 1 + i % 2, 64 + 16 * i, 15);
    wait_idle();

    // A 64 KiB piece at RATE_BW 1 and a fused pair at RATE_IOPS 1 with WRIOPSR 255 both cost more
    // than the 32-bit cost register holds. Soft limits admit them alone on the block.
    env.note("Soft limits at which the cost of a piece saturates");
    env.namespaces[2].granule_shift = 4;
    set_namespace(2, 1, 0, 0, 0, 4096);
    set_rate(2, 0, 16, 255, 1, 0);
    write_read(1, 3, 256, 15);
    set_rate(2, 0, 16, 255, 0, 1);
    caw(first, second, 1, 3, 256, 0, 1);
    expect_pair(first, StSuccess, second, StSuccess);
    wait_idle();
    set_rate(2, 0, 0, 0, 0, 0);
  endtask

  // Count messages seen on one vector
  function automatic int messages_on(int vector);
    int count = 0;
    foreach (env.msix_vector_log[i]) if (env.msix_vector_log[i] == vector) count++;
    return count;
  endfunction

  task automatic test_msix_mask();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int earlier;
    basic_setup();
    write_read(1, 1, 0, 0);

    // Let the message of the last CQE go out before the mask, because it follows the CQE's write response
    repeat (env.host_write_latency + 200) @(posedge clk);
    if (messages_on(1) == 0) env.fail("no MSI-X message on vector 1");

    env.note("masked vector sets its pending bit");
    mask_vector(1, 1);
    earlier = messages_on(1);
    io(cmd, 1, OpRead, 1, 0, 0);
    wait_idle();
    repeat (500) @(posedge clk);
    lite_expect(RegMsixPba, 32'h2, 32'h2);
    if (messages_on(1) != earlier) env.fail("message sent on a masked vector");

    env.note("unmask sends the pending message");
    mask_vector(1, 0);
    repeat (300) @(posedge clk);
    if (messages_on(1) != earlier + 1)
      env.fail($sformatf("unmask sent %0d messages, expected 1", messages_on(1) - earlier));
    lite_expect(RegMsixPba, 32'h0, 32'h2);

    env.note("function mask");
    msix_function_mask = 1;
    earlier = messages_on(1);
    io(cmd, 1, OpRead, 1, 0, 0);
    io(cmd, 1, OpRead, 1, 1, 0);
    wait_idle();
    repeat (500) @(posedge clk);
    lite_expect(RegMsixPba, 32'h2, 32'h2);
    msix_function_mask = 0;
    repeat (300) @(posedge clk);
    if (messages_on(1) != earlier + 1)
      env.fail($sformatf("clearing the function mask sent %0d messages, expected 1",
                         messages_on(1) - earlier));

    env.note("MSI-X disabled");
    msix_enable = 0;
    earlier = messages_on(1);
    io(cmd, 1, OpRead, 1, 0, 0);
    wait_idle();
    repeat (500) @(posedge clk);
    lite_expect(RegMsixPba, 32'h2, 32'h2);
    msix_enable = 1;
    repeat (300) @(posedge clk);
    if (messages_on(1) != earlier + 1) env.fail("enabling MSI-X did not send the pending message");

    env.note("error response on a CQE write");
    earlier = messages_on(1);
    env.host_write_errors.push_back(make_range(env.cqs[1].base + 16 * env.cqs[1].expected_index,
                                               env.cqs[1].base + 16 * env.cqs[1].expected_index + 16,
                                               -1, 1));
    io(cmd, 1, OpRead, 1, 0, 0);
    cmd.may_vanish = 1;
    expect_event(EvCqWriteError, 1);
    repeat (500) @(posedge clk);
    if (messages_on(1) != earlier) env.fail("message sent for a CQE whose write failed");
    if (env.lost_completions != 1) env.fail("the failed CQE write was not seen");
    write_read(1, 1, 2, 1);

    env.note("error response on a message");
    msix.error_count = 1;
    io(cmd, 1, OpRead, 1, 0, 0);
    wait_idle();
    expect_event(EvMsixWriteError, 1);
  endtask

  task automatic test_coalescing();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int earlier;
    longint unsigned first_cqe;
    basic_setup();

    env.note("threshold of 4 CQEs");
    lite_write(FwVecCfg + 4, {15'b0, 1'b0, 8'd255, 8'd3});
    earlier = messages_on(1);
    for (int i = 0; i < 8; i++) io(cmd, 1, OpRead, 1, i, 0, 0, 0, i == 7);
    wait_idle();
    repeat (1000) @(posedge clk);
    if (messages_on(1) - earlier != 2)
      env.fail($sformatf("8 CQEs with a threshold of 4 sent %0d messages, expected 2",
                         messages_on(1) - earlier));

    env.note("aggregation time of 5 units of 100 cycles");
    lite_write(FwCoalTick, 100);
    lite_write(FwVecCfg + 4, {15'b0, 1'b0, 8'd5, 8'd255});
    earlier = messages_on(1);
    io(cmd, 1, OpRead, 1, 20, 0);
    wait_idle();
    first_cqe = cmd.done_cycle;
    repeat (1500) @(posedge clk);
    if (messages_on(1) - earlier != 1)
      env.fail($sformatf("time coalescing sent %0d messages, expected 1", messages_on(1) - earlier));
    else begin
      longint unsigned delay = env.msix_log[env.msix_log.size()-1].cycle - first_cqe;
      env.note($sformatf("message %0d cycles after the CQE", delay));
      if (delay < 480 || delay > 700)
        env.fail($sformatf("time coalescing message after %0d cycles, expected about 500", delay));
    end

    env.note("coalescing disabled");
    lite_write(FwVecCfg + 4, {15'b0, 1'b1, 8'd5, 8'd255});
    earlier = messages_on(1);
    for (int i = 0; i < 3; i++) begin
      io(cmd, 1, OpRead, 1, i, 0);
      wait_idle();
      repeat (200) @(posedge clk);
    end
    if (messages_on(1) - earlier != 3)
      env.fail($sformatf("3 spaced CQEs without coalescing sent %0d messages, expected 3",
                         messages_on(1) - earlier));

    env.note("CQ with interrupts disabled");
    set_vector(2, 64'hFEE0_2000, 32'h102);
    create_cq(2, 16, 2, 0);
    create_sq(2, 16, 2, 0);
    for (int i = 0; i < 4; i++) io(cmd, 2, OpRead, 1, i, 0);
    wait_idle();
    repeat (300) @(posedge clk);
    if (messages_on(2) != 0) env.fail("message sent for a CQ with interrupts disabled");
  endtask

  // Submit one admin command
  task automatic admin_command(bit [7:0] opcode, bit ring = 1);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    cmd.sqid = 0;
    cmd.opcode = opcode;
    cmd.nsid = $urandom;
    cmd.prp1 = {$urandom, $urandom};
    submit(cmd, ring);
  endtask

  task automatic test_admin();
    /*verilator no_inline_task*/
    bit [31:0] status;
    basic_setup();
    lite_write(FwIrqMask, 3);
    env.admin_status[8'h06] = 0;
    env.admin_dw0[8'h06] = 32'h1234_5678;
    env.admin_status[8'h09] = {1'b1, 3'b000, 3'd0, 8'h02};
    env.admin_status[8'h0C] = {1'b0, 3'b000, 3'd1, 8'h01};
    env.admin_dw0[8'h0C] = 32'hCAFE_0001;

    env.note("admin commands through the mailbox");
    admin_command(8'h06);
    admin_command(8'h09);
    admin_command(8'h0C);
    wait_idle();

    env.note("mailbox full");
    admin_serve = 0;
    for (int i = 0; i < 20; i++) admin_command(8'h06, i == 19);
    repeat (3000) @(posedge clk);
    lite_read(FwAdmStatus, status);
    if (status[4:0] != 16 || !status[31])
      env.fail($sformatf("ADM_STATUS %08h with 20 admin commands waiting, expected 16 entries", status));
    lite_read(FwEvtStatus, status);
    if (!status[16]) env.fail("EVT_STATUS does not show an admin command waiting");
    if (fw_irq !== 1'b1) env.fail("fw_irq low with admin commands waiting and enabled");
    admin_serve = 1;
    wait_idle();
    repeat (200) @(posedge clk);
    lite_read(FwAdmStatus, status);
    if (status[31] || status[4:0] != 0) env.fail($sformatf("ADM_STATUS %08h after the mailbox emptied", status));
    write_read(1, 1, 0, 1);
  endtask

  task automatic test_sq_delete();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd batch[$];
    env.note("queue operations before the controller is ready");
    qcmd(QopCreateCq, 1, 15, 0, 0, QstNotReady);
    basic_setup(0, 0, 0, 64);
    env.preload_blocks(0, 0, 512);

    env.note("queue operation errors");
    qcmd(QopCreateCq, 0, 15, env.alloc_pages(1), 0, QstBadQid);
    qcmd(QopCreateCq, 129, 15, env.alloc_pages(1), 0, QstBadQid);
    qcmd(QopDeleteSq, 0, 0, 0, 0, QstBadQid);
    qcmd(QopCreateCq, 1, 15, env.alloc_pages(1), 0, QstExists);
    qcmd(QopDeleteSq, 7, 0, 0, 0, QstMissing);
    qcmd(QopDeleteCq, 1, 0, 0, 0, QstCqInUse);
    qcmd(QopCreateSq, 7, 15, env.alloc_pages(1), 9, QstNoCq);
    qcmd(QopCreateCq, 7, 0, env.alloc_pages(1), 0, QstBadSize);
    qcmd(QopCreateCq, 7, 15, env.alloc_pages(1) + 'h100, 0, QstBadBase);

    env.note("delete an SQ with commands outstanding");
    for (int i = 0; i < 40; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 8 * i, 7);
      submit(cmd, i % 8 == 7);
      cmd.allowed.push_back(StAbortSqDeletion);
      cmd.may_vanish = 1;
      batch.push_back(cmd);
    end
    delete_sq(1);
    expect_event(EvSqDeleted, 1);
    foreach (batch[i]) begin
      if (!batch[i].done && batch[i].sq_position < env.sqs[1].head_count)
        env.fail($sformatf("%s was fetched (SQ head %0d) but had no CQE when the delete ended",
                           batch[i].describe(), env.sqs[1].head));
      if (!batch[i].done) env.outstanding.delete(env.command_key(1, batch[i].cid));
    end
    env.note($sformatf("%0d of %0d commands completed before the delete ended", env.completions,
                       batch.size()));
    repeat (3000) @(posedge clk);
    delete_cq(1);

    env.note("queues made again");
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 1000;
    write_read(1, 1, 0, 7);
  endtask

  task automatic test_ctrl_disable();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    bit [31:0] status;
    int polls = 0;
    basic_setup();
    env.preload_blocks(0, 0, 512);
    for (int i = 0; i < 24; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 8 * i, 7);
      submit(cmd, i % 6 == 5);
      cmd.may_vanish = 1;
    end
    repeat (600) @(posedge clk);

    env.note("disable with commands outstanding");
    consumer_enable = 0;
    lite_write(RegCc, 32'h0046_0000);
    repeat (env.host_write_latency + 100) @(posedge clk);
    env.discard_completions = 1;
    do begin
      lite_read(RegCsts, status);
      polls++;
      repeat (20) @(posedge clk);
    end while (status[0] && polls < 3000);
    if (status[0]) env.fail("CSTS.RDY did not clear after CC.EN cleared");
    expect_event(EvCtrlStopped, 0);
    expect_event(EvCtrlCleared, 0);
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    lite_write(RegDoorbell + 8, 1);
    expect_event(EvDbInvalidReg, 2);

    env.note("enable again");
    consumer_enable = 1;
    host_enable();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 2000;
    write_read(1, 1, 0, 7);

    env.note("shutdown notification");
    lite_write(RegCc, 32'h0046_4001);
    polls = 0;
    do begin
      lite_read(RegCsts, status);
      polls++;
    end while (status[3:2] != 2'b10 && polls < 500);
    if (status[3:2] != 2'b10) env.fail($sformatf("CSTS %08h after CC.SHN was set, expected SHST 10b", status));
    write_read(1, 1, 8, 7);
    lite_write(RegCc, 32'h0046_0001);
    lite_expect(RegCsts, 32'h1, 32'hD);
  endtask

  // Issue a write and a read in the same cycle
  task automatic lite_write_read_together(int unsigned address, bit [31:0] data,
                                          output bit [31:0] read_data);
    /*verilator no_inline_task*/
    bit write_done = 0;
    bit read_done = 0;
    lite_lock();
    @(posedge clk);
    lite_awvalid = 1;
    s_axil_awaddr <= address[16:0];
    s_axil_awprot <= 0;
    lite_wvalid = 1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hF;
    lite_bready = 1;
    lite_arvalid = 1;
    s_axil_araddr <= address[16:0];
    s_axil_arprot <= 0;
    lite_rready = 1;
    while (!(write_done && read_done)) begin
      lite_wait_edge();
      if (lite_aw_fire) lite_awvalid = 0;
      if (lite_w_fire) lite_wvalid = 0;
      if (lite_ar_fire) lite_arvalid = 0;
      if (lite_b_fire) begin
        write_done = 1;
        lite_bready = 0;
      end
      if (lite_r_fire) begin
        read_done = 1;
        read_data = lite_rdata;
        lite_rready = 0;
      end
    end
    lite_busy = 0;
  endtask

  task automatic test_lite_responses();
    /*verilator no_inline_task*/
    bit [31:0] data;
    int unsigned addresses[3] = '{'h4000, 'h8000, 'hFFFC};
    env.note("reset values");
    lite_expect(RegCap, 32'h2803_FFFF);
    lite_expect(RegCapHigh, 32'h0000_0020);
    lite_expect(RegVs, 32'h0001_0400);
    lite_expect(RegIntms, 0);
    lite_expect(RegIntmc, 0);
    lite_expect(RegCc, 0);
    lite_expect(RegCsts, 0);
    lite_expect(FwVersion, 32'h0001_0000);
    lite_expect(FwCtrlState, 0);
    lite_expect(FwEvtStatus, 0);
    lite_expect(FwIrqMask, 0);
    lite_expect(FwIoCfg, 6, 32'hF);
    lite_expect(FwAdmitWindow, 32'h0010_0000);
    lite_expect(FwReadCap, 40960, 32'hF_FFFF);
    lite_expect(FwCoalTick, 45000, 32'hF_FFFF);
    lite_expect(FwArb, 3);
    lite_expect(FwTenant + 16 * 5, 16, 32'h3FF);
    lite_expect(FwTenant + 16 * 5 + 4, 512, 32'h3FF);
    lite_expect(FwTenant + 16 * 5 + 8, 40960, 32'hF_FFFF);
    lite_expect(FwTenant + 16 * 5 + 12, 131072, 32'h1F_FFFF);
    lite_expect(FwNamespace + 64 * 3, 0);
    lite_expect(RegMsixTable + 16 * 7, 0);
    lite_expect(RegMsixTable + 16 * 7 + 8, 0);
    lite_expect(RegMsixTable + 16 * 7 + 12, 1);
    lite_expect(RegMsixTable + 16 * 255 + 12, 0);
    lite_expect(RegMsixPba, 0);
    if (fw_irq !== 1'b0) env.fail("fw_irq high after reset");

    env.note("host window words that are not mapped or are write-only");
    lite_expect(RegDoorbell, 0);
    lite_expect(RegDoorbell + 4, 0);
    lite_expect('h0018, 0);
    lite_expect('h0038, 0);
    lite_expect('h3FFC, 0);
    lite_write('h0038, 32'hFFFF_FFFF);
    lite_expect('h0038, 0);

    env.note("decode error range");
    foreach (addresses[i]) begin
      lite_read(addresses[i], data);
      lite_write(addresses[i], 32'hFFFF_FFFF);
    end

    env.note("privileged accesses to the firmware window");
    lite_read(FwVersion, data, 3'b010);
    lite_write(FwIrqMask, 3, 4'hF, 3'b010);
    lite_expect(FwIrqMask, 0);
    lite_write(FwIrqMask, 1, 4'hF, 3'b001);
    lite_expect(FwIrqMask, 1);
    lite_write(FwIrqMask, 0);

    env.note("unmapped firmware words");
    lite_read(FwBase + 'h0028, data);
    lite_read(FwBase + 'h0300, data);
    lite_read(FwBase + 'h1028, data);
    lite_read(FwBase + 'hFFFC, data);
    lite_write(FwBase + 'h0028, 1);

    env.note("byte strobes");
    lite_write(FwArb, 32'hFFFF_FFFF, 4'b0010);
    lite_expect(FwArb, 32'h0000_FF03);
    lite_write(FwArb, 32'h1122_3344, 4'b1001);
    lite_expect(FwArb, 32'h1100_FF04, 32'hFFFF_FF07);
    lite_write(FwArb, 3);
    lite_write(RegMsixTable + 16 * 2 + 8, 32'hAABB_CCDD, 4'b0100);
    lite_expect(RegMsixTable + 16 * 2 + 8, 32'h00BB_0000);

    env.note("write and read issued together");
    lite_write_read_together(FwCoalTick, 1234, data);
    if (data[19:0] != 1234)
      env.fail($sformatf("read issued with a write returned %0d, expected the written 1234", data));
    lite_write(FwCoalTick, 45000);
  endtask

  task automatic test_reset_traffic();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    bit saw_write_burst = 0;
    bit saw_packet = 0;
    bit [31:0] data;
    longint unsigned limit;
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.preload_blocks(0, 0, 1024);
    env.preload_blocks(1, 0, 256);
    env.host_read_latency = 200;

    env.note("traffic before the reset");
    for (int i = 0; i < 30; i++) begin
      cmd = make_io(1, i % 3 == 0 ? OpWrite : OpRead, 1 + i % 2, 16 * i % 200, 15);
      submit(cmd, i % 5 == 4);
    end
    consumer_enable = 0;
    admin_serve = 0;
    limit = env.cycle + 20000;
    while (env.cycle < limit && !(saw_write_burst && saw_packet)) begin
      @(posedge clk);
      if (m_axi_wvalid && !m_axi_wlast) saw_write_burst = 1;
      if (med_rd_tvalid && !med_rd_tlast && saw_write_burst) saw_packet = 1;
    end
    if (!saw_packet) env.note("no open packet seen before the reset");
    do @(posedge clk); while (lite_busy);

    // Assert the reset just after a rising edge, as a reset launched from a clk flop is
    env.note("reset in mid-traffic");
    #0.3 rst_n = 0;
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    foreach (env.msix_masked[v]) env.msix_masked[v] = 1;
    foreach (env.namespaces[n]) env.namespaces[n].valid = 0;
    repeat (4) @(posedge clk);

    // Offer a read in the very cycle the reset is released
    #0.3;
    rst_n = 1;
    lite_arvalid = 1;
    s_axil_araddr = RegVs;
    s_axil_arprot = 0;
    lite_rready = 1;
    lite_busy = 1;
    limit = env.cycle + 100;
    while (env.cycle < limit) begin
      lite_wait_edge();
      if (lite_ar_fire) lite_arvalid = 0;
      if (lite_r_fire) begin
        if (lite_rdata != 32'h0001_0400 || lite_rresp != RespOkay)
          env.fail($sformatf("first read after reset returned %08h response %0d", lite_rdata,
                             lite_rresp));
        lite_rready = 0;
        break;
      end
    end
    if (env.cycle >= limit) env.fail("first read after reset was never answered");
    lite_busy = 0;
    lite_expect(RegCsts, 0);

    env.note("normal operation after the reset");
    env.host_read_latency = 450;
    consumer_enable = 1;
    admin_serve = 1;
    env.sqs[1].next_cid = 3000;
    basic_setup();
    write_read(1, 1, 0, 7);
  endtask

  // Mixed traffic from several tenants with errors
  task automatic test_random(int count);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    longint unsigned next_lba[4];
    longint unsigned fault_lba[4] = '{216, 216, 56, 216};
    int sq_of_tenant[3][2];
    bit sgl_off = $test$plusargs("sgl_off");
    bit weighted = $urandom_range(0, 1);
    env.host_ready_percent = 70;
    env.media_ready_percent = 70;
    msix.ready_percent = 60;
    lite_gap_max = 6;
    for (int v = 0; v < 8; v++) set_vector(v, 64'hFEE0_0000 + 'h1000 * v, 32'h100 + v);
    host_enable(32, 32, weighted);
    set_arbitration($urandom_range(0, 7), $urandom_range(0, 3), $urandom_range(0, 3),
                    $urandom_range(0, 3));
    for (int t = 0; t < 3; t++) set_tenant(t, 8 + 4 * t);
    set_namespace(0, 0, 0, 0, 0, 1 << 20);
    set_namespace(1, 0, 8, 0, 1, 1 << 20, 1);
    set_namespace(2, 1, 8, 1, 2, 1 << 18);
    set_namespace(3, 1, 0, 0, 0, 1 << 18, 0, 32'h0BAD_F00D);
    for (int q = 1; q <= 3; q++) begin
      create_cq(q, 32, q, 1);
      lite_write(FwVecCfg + 4 * q, {15'b0, 1'b0, 8'd2, 8'd3});
    end
    lite_write(FwCoalTick, 200);
    for (int t = 0; t < 3; t++)
    for (int k = 0; k < 2; k++) begin
      int qid = 1 + 2 * t + k;
      create_sq(qid, 32, 1 + (qid % 3), t, $urandom_range(0, 3));
      sq_of_tenant[t][k] = qid;
    end
    env.preload_blocks(0, 0, 256);
    env.preload_blocks(1, 0, 256);
    env.preload_blocks(2, 0, 64);
    foreach (next_lba[n]) next_lba[n] = 1024;

    env.note($sformatf("%0d random commands", count));
    for (int i = 0; i < count; i++) begin
      int tenant = $urandom_range(0, 2);
      int sqid = sq_of_tenant[tenant][$urandom_range(0, 1)];
      int ns_index = (tenant == 0) ? ($urandom_range(0, 1) ? 0 : 3) : tenant;
      int kind = $urandom_range(0, 99);
      int nlb = $urandom_range(0, ns_index >= 2 ? 3 : 15);
      bit [7:0] opcode = kind < 45 ? OpRead : (kind < 90 ? OpWrite : OpFlush);
      longint unsigned slba;
      if (opcode == OpRead && $urandom_range(0, 1)) slba = $urandom_range(0, ns_index == 2 ? 40 : 200);
      else begin
        slba = next_lba[ns_index];
        next_lba[ns_index] += nlb + 1;
      end
      cmd = make_io(sqid, opcode, ns_index + 1, slba, nlb, 4 * $urandom_range(0, 1023));
      cmd.fua = $urandom_range(0, 3) == 0;
      cmd.limited_retry = $urandom_range(0, 3) == 0;
      case ($urandom_range(0, 19))
        0: cmd.nsid = 2 + ((tenant + 1) % 3);
        1: cmd.slba = env.namespaces[ns_index].nsze - nlb;
        2: if (opcode != OpFlush) begin
          addr_t beat = cmd.data_address($urandom_range(0, 511));
          if (opcode == OpWrite) env.host_read_errors.push_back(make_range(beat, beat + 1, -1, 1));
          else env.host_write_errors.push_back(make_range(beat, beat + 1, -1, 1));
          if (env.verbosity > 1)
            env.note($sformatf("host error at %0h for SQ %0d CID %0d", beat, sqid, env.sqs[sqid].next_cid));
        end
        3: if (opcode == OpWrite) env.arm_media_fault(ns_index, slba, MediaWriteFault, MediaWrite);
        else if (opcode == OpRead && ns_index != 3 && fault_lba[ns_index] < (ns_index == 2 ? 64 : 256)) begin
          cmd.slba = fault_lba[ns_index]++;
          cmd.nlb = 0;
          env.arm_media_fault(ns_index, cmd.slba, MediaUnrecoveredRead, MediaRead);
        end
        4: cmd.psdt = 2'b11;
        default: ;
      endcase
      submit(cmd, $urandom_range(0, 3) == 0);
      if ($urandom_range(0, 3) == 0) ring_sq(sqid);
      if (i % 50 == 49) env.note($sformatf("%0d commands submitted, %0d completed", i + 1,
                                           env.completions));
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(10, 400)) @(posedge clk);
    end
    for (int q = 1; q <= 6; q++) ring_sq(q);
    wait_idle(300000);
  endtask

  // Report a measured figure, and keep a miss for the end of the run
  task automatic figure(string name, real value, string unit, string target, bit met);
    /*verilator no_inline_task*/
    $display("FIGURE %s %0.2f %s %s", name, value, unit, target);
    if (!met)
      missed_figures.push_back($sformatf("%s is %0.2f %s, target %s", name, value, unit, target));
  endtask

  task automatic test_perf_random_read();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int total = 1600;
    int queues = 8;
    int submitted = 0;
    longint unsigned start_cycle;
    int start_count;
    real rate;
    env.verbosity = 0;
    for (int v = 0; v <= queues; v++) set_vector(v, 64'hFEE0_0000 + 'h1000 * v, 32'h100 + v);
    host_enable();
    set_arbitration(7, 0, 0, 0);
    for (int t = 0; t < queues; t++) set_tenant(t, 64);
    for (int q = 1; q <= queues; q++) begin
      set_namespace(q - 1, 0, 8, 0, q - 1, 1 << 16);
      set_protection(q - 1, 1);
      env.preload_pi_blocks(q - 1, 0, 512);
      create_cq(q, 256, q, 1);
      create_sq(q, 256, q, q - 1);
    end
    $display("submitting %0d 512-byte reads with Type 1 PI checked over %0d queues", total, queues);
    while (submitted < total) begin
      for (int q = 1; q <= queues && submitted < total; q++) begin
        fxn_tb_sq sq = env.sqs[q];
        int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
        if (in_queue > 200) continue;
        for (int k = 0; k < 16; k++) begin
          longint unsigned slba = $urandom_range(0, 511);
          cmd = make_io(q, OpRead, q, slba, 0, 4 * $urandom_range(0, 1023), 0, 4'b0111);
          cmd.cdw14 = slba[31:0];
          cmd.cdw15 = {16'hFFFF, 16'h5A3C};
          submit(cmd, k == 15);
          submitted++;
        end
      end
      if (submitted == 400) begin
        start_cycle = env.cycle;
        start_count = env.completions;
      end
      @(posedge clk);
      if (submitted % 400 == 0) $display("[%0d] %0d submitted, %0d completed", env.cycle, submitted,
                                         env.completions);
    end
    wait_idle(200000);
    rate = real'(env.cycle - start_cycle) / real'(env.completions - start_count);
    figure("random_read_512_cycles_per_completion", rate, "cycles", "<=24", rate <= 24.0);
  endtask

  // One tenant and one namespace with Type 1 PI for the sequential runs, and one queue pair
  task automatic perf_seq_setup(bit lba4k, int unsigned md_bytes);
    /*verilator no_inline_task*/
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(0, 64, 1023, 1 << 19);
    lite_write(FwReadCap, 1 << 19);
    lite_write(FwAdmitWindow, 32'h0100_0000);
    set_namespace(0, lba4k, md_bytes, 0, 0, 1 << 16);
    set_protection(0, 1);
    // Give the only namespace every lock bucket, as firmware would for one tenant
    set_buckets(0, 0, 10);
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
  endtask

  // Count the commands of a batch that have completed
  function automatic int batch_completed(fxn_tb_cmd batch[$]);
    int done = 0;
    foreach (batch[i]) if (batch[i].done) done++;
    return done;
  endfunction

  // Host port beats per cycle between completions first and last of a batch, numbered in the order
  // they arrive
  task automatic seq_port_utilization(fxn_tb_cmd batch[$], bit host_reads, int first, int last,
                                      output real utilization);
    /*verilator no_inline_task*/
    longint unsigned beats_before;
    longint unsigned cycle_before;
    longint unsigned beats;
    while (batch_completed(batch) < first) @(posedge clk);
    beats_before = host_reads ? host.read_beats : host.write_beats;
    cycle_before = env.cycle;
    $display("[%0d] completion %0d of %0d, measuring host %s beats", env.cycle, first, batch.size(),
             host_reads ? string'("read") : string'("write"));
    while (batch_completed(batch) < last) @(posedge clk);
    beats = (host_reads ? host.read_beats : host.write_beats) - beats_before;
    utilization = 100.0 * real'(beats) / real'(env.cycle - cycle_before);
    $display("[%0d] completion %0d of %0d, %0d beats in %0d cycles", env.cycle, last, batch.size(), beats,
             env.cycle - cycle_before);
  endtask

  // Print each command's completion cycle, and note completions out of submission order
  task automatic seq_completion_order(fxn_tb_cmd batch[$]);
    /*verilator no_inline_task*/
    foreach (batch[i]) begin
      $display("%s completed at cycle %0d", batch[i].describe(), batch[i].done_cycle);
      if (i > 0 && batch[i].done_cycle < batch[i-1].done_cycle)
        $display("note: command %0d of the batch completed before command %0d", i + 1, i);
    end
  endtask

  // Sequential 128 KiB Reads and Writes, or one direction alone, measured from completion first to
  // the last but one. With ring_each set every command has its own SQ tail doorbell, otherwise the
  // batch goes behind one doorbell.
  task automatic test_perf_sequential(bit lba4k, int count = 12, int first = 2, bit ring_each = 0,
                                      int direction_only = -1);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int blocks = lba4k ? 32 : 256;
    string format = lba4k ? "4k" : "512";
    string batch_label = (count == 12) ? "" : $sformatf("_x%0d", count);
    int md_bytes;
    env.verbosity = 0;
    if (!$value$plusargs("md_bytes=%d", md_bytes)) md_bytes = 8;
    perf_seq_setup(lba4k, md_bytes);
    env.preload_pi_blocks(0, 0, blocks * count);
    for (int direction = 0; direction < 2; direction++) begin
      fxn_tb_cmd batch[$];
      real utilization;
      string name = $sformatf("seq_%s_%s_128k%s_port_utilization",
                              direction ? string'("write") : string'("read"), format, batch_label);
      if (direction_only >= 0 && direction != direction_only) continue;
      $display("%0d sequential 128 KiB %s with Type 1 PI checked, %s", count, direction ? "Writes" : "Reads",
               ring_each ? string'("one doorbell each") : string'("behind one doorbell"));
      for (int i = 0; i < count; i++) begin
        cmd = pi_io(direction ? OpWrite : OpRead, 1, blocks * i, blocks - 1, 4'b0111);
        if (direction) env.host_valid_pi(cmd);
        submit(cmd, ring_each);
        batch.push_back(cmd);
      end
      if (!ring_each) ring_sq(1);
      $display("[%0d] %0d commands submitted", env.cycle, count);
      seq_port_utilization(batch, direction, first, count - 1, utilization);
      figure(name, utilization, "percent", ">=90", utilization >= 90.0);
      wait_idle();
      if (ring_each) seq_completion_order(batch);
    end
  endtask

  // Sequential 128 KiB Reads or Writes, five by default, whose data lists are 32 Data Blocks of one
  // page each, or Data Blocks of block_bytes, with the metadata at MPTR or, with meta_list set,
  // behind a list of one Data Block per block. The namespace has lock granules of
  // 2^granule_shift blocks, and a segment_offset of 0 or more starts each data segment at that byte
  // of its page. The port is measured from completion first to the last but one, and ring_each
  // gives every command its own doorbell.
  task automatic test_perf_seq_sgl(bit write, bit meta_list, int unsigned block_bytes = PageBytes,
                                   int unsigned granule_shift = 0, int segment_offset = -1,
                                   int count = 5, int first = 2, bit ring_each = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd batch[$];
    int blocks = 32;
    real utilization;
    string name = $sformatf("seq_sgl_%s%s%s%s_4k_128k%s_port_utilization",
                            block_bytes < PageBytes ? $sformatf("%0db_", block_bytes) : "",
                            segment_offset >= 0 ? string'("edge_") : string'(""),
                            meta_list ? string'("meta_") : string'(""), write ? string'("write") : string'("read"),
                            (count == 5) ? "" : $sformatf("_x%0d", count));
    env.verbosity = 0;
    perf_seq_setup(1, 8);
    if (granule_shift != 0) set_atomicity(0, granule_shift, 0);
    env.preload_pi_blocks(0, 0, blocks * count);

    // Queue the batch
    $display("%0d sequential 128 KiB %s with Type 1 PI checked, data in SGLs of %0d-byte Data Blocks, metadata %s",
             count, write ? string'("Writes") : string'("Reads"), block_bytes,
             meta_list ? string'("in SGLs of one Data Block a block") : string'("contiguous at MPTR"));
    $display("Lock granules of %0d blocks, data segments at %s, %s", 1 << granule_shift,
             segment_offset >= 0 ? $sformatf("page offset %0h", segment_offset) : "random places",
             ring_each ? string'("one doorbell each") : string'("behind one doorbell"));
    for (int i = 0; i < count; i++) begin
      fxn_tb_cmd cmd = page_sgl_io(write ? OpWrite : OpRead, 1, blocks * i, blocks - 1,
                                   meta_list ? 2'b10 : 2'b01, 4'b0111, block_bytes, segment_offset);
      if (write) env.host_valid_pi(cmd);
      submit(cmd, ring_each);
      batch.push_back(cmd);
    end
    if (!ring_each) ring_sq(1);
    $display("[%0d] %0d commands submitted", env.cycle, count);

    // Measure the port between two completions
    seq_port_utilization(batch, write, first, count - 1, utilization);
    figure(name, utilization, "percent", ">=90", utilization >= 90.0);
    wait_idle();
    seq_completion_order(batch);
  endtask

  // Overlapping Reads and Writes on a few granules of one namespace
  task automatic test_atomic(int unsigned granule_shift, int unsigned awun, bit boundary_en, bit mam,
                             int unsigned rounds);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int unsigned span = 4 << granule_shift;
    int unsigned nabo = boundary_en ? 3 : 0;
    int unsigned atomic_count = 0;
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, granule_shift, awun, boundary_en, mam, nabo, awun);
    env.preload_blocks(1, 0, span + 32);
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    env.note($sformatf("granule %0d blocks, AWUN %0d, boundaries %0d, MAM %0d, %0d rounds",
                       1 << granule_shift, awun, boundary_en, mam, rounds));

    // Run a multi-piece Read beside an atomic Write across a granule edge, at staggered times
    if (awun >= 7 && !boundary_en) begin
      env.note("Read of LBA 0 to 31 beside an atomic Write of LBA 4 to 11");
      for (int delay = 0; delay < 8; delay++) begin
        io(cmd, 1, OpRead, 2, 0, 31, 0, 0, 0);
        io(cmd, 2, OpWrite, 2, 4, 7, 0, 0, 0);
        ring_sq(1);
        repeat (40 * delay) @(posedge clk);
        ring_sq(2);
        wait_idle();
      end
    end

    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 16; i++) begin
        int kind = $urandom_range(0, 9);
        bit [7:0] opcode = kind < 6 ? OpWrite : OpRead;
        int unsigned nlb;
        longint unsigned slba;
        if (opcode == OpWrite) nlb = (kind < 5) ? $urandom_range(0, awun) : $urandom_range(0, 2 * awun + 1);
        else nlb = $urandom_range(0, span / 2);
        slba = $urandom_range(0, span - 1 - (nlb < span ? nlb : 0));
        cmd = make_io(1 + i % 2, opcode, 2, slba, nlb, 4 * $urandom_range(0, 1023));
        submit(cmd, 0);
        if (cmd.unit_first.size() > 0) atomic_count++;
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();
      if (round % 8 == 7)
        env.note($sformatf("%0d rounds done, %0d commands completed, %0d atomic Writes", round + 1,
                           env.completions, atomic_count));
    end
  endtask

  // Read or Write with PRINFO, the Type 1 initial tag at SLBA and the tag compared in full
  function automatic fxn_tb_cmd pi_io(bit [7:0] opcode, int unsigned nsid, longint unsigned slba,
                                      int unsigned nlb, bit [3:0] prinfo,
                                      bit [15:0] app_tag = 16'h5A3C, int unsigned first_offset = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = make_io(1, opcode, nsid, slba, nlb, first_offset, 0, prinfo);
    env.set_initial_ref(env.namespaces[nsid-1], cmd, 80'(slba));
    cmd.cdw15 = {16'hFFFF, app_tag};
    return cmd;
  endfunction

  // Compare whose host buffer holds what a Write left on the media
  function automatic fxn_tb_cmd compare_of(fxn_tb_cmd written, int unsigned sqid = 1);
    fxn_tb_cmd cmd = make_io(sqid, OpCompare, written.nsid, written.slba, written.nlb, 'h40);
    bytes_t image;
    for (int unsigned b = 0; b <= written.nlb; b++) begin
      image = written.write_image[b];
      for (int unsigned i = 0; i < cmd.block_bytes; i++) env.host_write_byte(cmd.block_data_address(b, i), image[i]);
      for (int unsigned i = 0; i < cmd.md_bytes; i++)
      env.host_write_byte(cmd.block_meta_address(b, i), image[cmd.block_bytes+i]);
    end
    return cmd;
  endfunction

  // Compare whose host buffer holds the media as it stands
  function automatic fxn_tb_cmd compare_media(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                                              int unsigned nlb);
    fxn_tb_cmd cmd = make_io(sqid, OpCompare, nsid, slba, nlb);
    for (int unsigned b = 0; b <= nlb; b++) begin
      bytes_t image = env.media_block(nsid - 1, slba + b);
      for (int unsigned i = 0; i < cmd.block_bytes; i++) env.host_write_byte(cmd.block_data_address(b, i), image[i]);
      for (int unsigned i = 0; i < cmd.md_bytes; i++)
      env.host_write_byte(cmd.block_meta_address(b, i), image[cmd.block_bytes+i]);
    end
    return cmd;
  endfunction

  // Flip one byte of a command's host buffer
  function automatic void flip_byte(fxn_tb_cmd cmd, int unsigned block, int unsigned index);
    addr_t address = (index < cmd.block_bytes) ? cmd.block_data_address(block, index) :
        cmd.block_meta_address(block, index - cmd.block_bytes);
    env.host_write_byte(address, env.host_byte(address) ^ 8'h10);
  endfunction

  task automatic test_compare();
    /*verilator no_inline_task*/
    fxn_tb_cmd written;
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 1, 0, 4096);
    set_namespace(2, 1, 8, 0, 0, 4096);
    set_namespace(3, 0, 16, 1, 0, 4096);
    set_protection(3, 1);
    for (int nsid = 2; nsid <= 3; nsid++) begin
      env.note($sformatf("Compare on %s metadata", nsid == 2 ? "extended" : "separate"));
      io(written, 1, OpWrite, nsid, 40, 5);
      wait_idle();
      cmd = compare_of(written);
      submit_expect(cmd, StSuccess);
      cmd = compare_of(written);
      flip_byte(cmd, 4, 100);
      submit_expect(cmd, StCompareFailure);
      cmd = compare_of(written);
      flip_byte(cmd, 0, cmd.block_bytes + 7);
      submit_expect(cmd, StCompareFailure);
      cmd = make_io(1, OpCompare, nsid, 40, 5);
      submit_expect(cmd, StCompareFailure);
      wait_idle();
    end

    env.note("Compare leaves the PI out of the metadata it compares");
    written = pi_io(OpWrite, 4, 64, 3, 4'b1000);
    submit_expect(written, StSuccess);
    wait_idle();
    cmd = compare_of(written);
    flip_byte(cmd, 2, 512 + 12);
    submit_expect(cmd, StSuccess);
    cmd = compare_of(written);
    flip_byte(cmd, 1, 512 + 3);
    submit_expect(cmd, StCompareFailure);
    cmd = compare_of(written);
    cmd.prinfo = 4'b1000;
    submit_expect(cmd, StInvalidPi);
    wait_idle();
  endtask

  // Compare followed by the Write it pairs with
  task automatic caw(output fxn_tb_cmd first, output fxn_tb_cmd second, input int unsigned sqid,
                     input int unsigned nsid, input longint unsigned slba, input int unsigned nlb,
                     input bit matching, input bit racing = 0, input bit ring = 1);
    /*verilator no_inline_task*/
    first = matching ? compare_media(sqid, nsid, slba, nlb) : make_io(sqid, OpCompare, nsid, slba, nlb);
    first.fuse = 2'b01;
    first.racing = racing;
    second = make_io(sqid, OpWrite, nsid, slba, nlb);
    second.fuse = 2'b10;
    submit(first, 0);
    submit(second, ring);
  endtask

  task automatic test_caw();
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd cmd;
    basic_setup(0, 0, 0, 128);
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 3, 7, 0, 0, 0, 7);
    env.preload_blocks(1, 0, 64);

    env.note("Compare-and-Write that matches");
    caw(first, second, 1, 2, 8, 3, 1);
    if (!first.allows(StSuccess) || !second.allows(StSuccess)) env.fail("model does not predict a matching pair");
    wait_idle();

    env.note("Compare-and-Write that miscompares writes nothing");
    caw(first, second, 1, 2, 16, 7, 0);
    if (!first.allows(StCompareFailure) || !second.allows(StFailedFused))
      env.fail("model does not predict a miscomparing pair");
    wait_idle();
    io(cmd, 1, OpRead, 2, 16, 7);
    wait_idle();

    env.note("Compare-and-Write past ACWU");
    caw(first, second, 1, 2, 24, 8, 1);
    if (!first.allows(StAtomicUnit) || !second.allows(StAtomicUnit))
      env.fail("model does not refuse a pair past ACWU");
    wait_idle();

    env.note("Compare-and-Write pairs meeting overlapping Writes and Reads");
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 4; i++) begin
        longint unsigned slba = $urandom_range(0, 24);
        caw(first, second, 1, 2, slba, $urandom_range(0, 7), $urandom_range(0, 3) != 0, 1, 0);
        cmd = make_io(2, $urandom_range(0, 2) ? OpWrite : OpRead, 2, $urandom_range(0, 28),
                      $urandom_range(0, 3));
        submit(cmd, 0);
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();
    end
  endtask

  task automatic test_pi_type1();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_protection(1, 1);

    env.note("Write and Read 8 blocks with every check on");
    cmd = pi_io(OpWrite, 2, 16, 7, 4'b0111);
    env.host_valid_pi(cmd);
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 2, 16, 7, 4'b0111);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Write with a wrong Reference Tag on block 5 of 8");
    env.preload_blocks(1, 32, 8);
    cmd = pi_io(OpWrite, 2, 32, 7, 4'b0111);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 5, 16'h5A3C, 80'(32 + 5 + 1000));
    submit_expect(cmd, StRefTagCheck);
    wait_idle();

    env.note("Read with a wrong Reference Tag on block 5 of 8");
    cmd = pi_io(OpWrite, 2, 48, 7, 4'b0000);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 5, 16'h5A3C, 80'(48 + 5 + 1000));
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 2, 48, 7, 4'b0111);
    submit_expect(cmd, StRefTagCheck);
    cmd = pi_io(OpRead, 2, 48, 7, 4'b0110);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 2, 48, 7, 4'b0111);
    cmd.cdw14 = 0;
    submit_expect(cmd, StInvalidPi);
    wait_idle();

    env.note("Application Tag FFFFh turns off the checks of a block with a wrong Guard");
    cmd = pi_io(OpWrite, 2, 64, 7, 4'b0111);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 3, 16'hFFFF, 80'(64 + 3), 1);
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 2, 64, 7, 4'b0111);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpWrite, 2, 80, 7, 4'b0111);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 3, 16'h5A3C, 80'(80 + 3), 1);
    submit_expect(cmd, StGuardCheck);
    wait_idle();

    env.note("Application Tag under its mask");
    cmd = pi_io(OpRead, 2, 16, 7, 4'b0010, 16'h5A00);
    cmd.cdw15[31:16] = 16'hFF00;
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 2, 16, 7, 4'b0010, 16'h5A00);
    submit_expect(cmd, StAppTagCheck);
    wait_idle();
  endtask

  task automatic test_pi_pract();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 16, 1, 0, 4096);
    set_protection(1, 1);
    set_namespace(2, 1, 64, 0, 0, 4096);
    set_protection(2, 1, 1);
    set_namespace(3, 0, 8, 0, 0, 4096);
    set_protection(3, 1);
    set_namespace(4, 1, 16, 1, 0, 4096);
    set_protection(4, 1, 1);
    for (int nsid = 2; nsid <= 5; nsid++) begin
      env.note($sformatf("PRACT with %0d B blocks, %0d B metadata, %0d B PI, %s",
                         env.namespaces[nsid-1].block_bytes(), env.namespaces[nsid-1].md_bytes,
                         env.namespaces[nsid-1].pi_bytes(), env.namespaces[nsid-1].extended ? "extended" : "separate"));
      cmd = pi_io(OpWrite, nsid, 8, 3, 4'b1000, 16'h0F0F, 'h80);
      submit_expect(cmd, StSuccess);
      wait_idle();
      cmd = pi_io(OpRead, nsid, 8, 3, 4'b0111, 16'h0F0F);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpRead, nsid, 8, 3, 4'b1111, 16'h0F0F, 'h200);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpWrite, nsid, 20, 1, 4'b1111, 16'h0F0F);
      submit_expect(cmd, StSuccess);
      wait_idle();
      cmd = pi_io(OpRead, nsid, 20, 1, 4'b1111, 16'h0F0E);
      submit_expect(cmd, StAppTagCheck);
      wait_idle();
    end
  endtask

  task automatic test_pi_types();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 1, 0, 4096);
    set_protection(1, 2);
    set_namespace(2, 0, 16, 0, 0, 4096);
    set_protection(2, 3, 1);
    set_namespace(3, 1, 32, 0, 0, 4096);
    set_protection(3, 2, 1);

    env.note("Type 2 with an initial Reference Tag");
    cmd = pi_io(OpWrite, 2, 100, 7, 4'b1000);
    cmd.cdw14 = 32'h0001_0000;
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 2, 100, 7, 4'b0111);
    cmd.cdw14 = 32'h0001_0000;
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 2, 102, 3, 4'b0111);
    cmd.cdw14 = 32'h0001_0002;
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 2, 100, 7, 4'b0111);
    cmd.cdw14 = 32'h0002_0000;
    submit_expect(cmd, StRefTagCheck);
    wait_idle();

    env.note("Type 3 with the 32b Guard");
    cmd = pi_io(OpWrite, 3, 10, 5, 4'b0110);
    cmd.cdw14 = 32'h00C0_FFEE;
    env.host_valid_pi(cmd);
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 3, 10, 5, 4'b0110);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 3, 10, 5, 4'b0110, 16'h1111);
    submit_expect(cmd, StAppTagCheck);
    cmd = pi_io(OpRead, 3, 10, 5, 4'b0111);
    submit_expect(cmd, StInvalidPi);
    wait_idle();

    env.note("Type 3 disable values: Application Tag FFFFh and an all-ones Reference Tag");
    cmd = pi_io(OpWrite, 3, 30, 3, 4'b0110);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 1, 16'hFFFF, '1, 1);
    env.host_set_pi(cmd, 2, 16'hFFFF, 80'h1234, 1);
    submit_expect(cmd, StGuardCheck);
    wait_idle();
    cmd = pi_io(OpWrite, 3, 40, 3, 4'b0110);
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 1, 16'hFFFF, '1, 1);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Type 2 with the 32b Guard and an 80-bit initial tag");
    cmd = pi_io(OpWrite, 4, 0, 3, 4'b1000);
    cmd.cdw14 = 32'hFFFF_FFFE;
    cmd.cdw2 = 32'h0000_0007;
    cmd.cdw3 = 32'h0000_00AB;
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 4, 0, 3, 4'b0111);
    cmd.cdw14 = 32'hFFFF_FFFE;
    cmd.cdw2 = 32'h0000_0007;
    cmd.cdw3 = 32'h0000_00AB;
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 4, 0, 3, 4'b0111);
    cmd.cdw14 = 32'hFFFF_FFFE;
    cmd.cdw2 = 32'h0000_0007;
    submit_expect(cmd, StRefTagCheck);
    wait_idle();
  endtask

  task automatic test_pi_pieces();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_protection(1, 1);
    set_atomicity(1, 3, 7);
    set_namespace(2, 1, 16, 1, 0, 4096);
    set_protection(2, 1, 1);
    set_atomicity(2, 1, 1);
    env.preload_blocks(1, 128, 32);
    env.preload_blocks(2, 0, 8);
    for (int nsid = 2; nsid <= 3; nsid++) begin
      int unsigned nlb = (nsid == 2) ? 31 : 7;
      int unsigned bad = (nsid == 2) ? 20 : 5;
      longint unsigned slba = (nsid == 2) ? 128 : 0;
      env.note($sformatf("Guard error on block %0d of %0d, in a later piece", bad, nlb + 1));
      cmd = pi_io(OpWrite, nsid, slba, nlb, 4'b0111);
      env.host_valid_pi(cmd);
      env.host_set_pi(cmd, bad, 16'h5A3C, 80'(slba + bad), 1);
      submit_expect(cmd, StGuardCheck);
      wait_idle();
      cmd = pi_io(OpWrite, nsid, slba, nlb, 4'b0000);
      env.host_valid_pi(cmd);
      env.host_set_pi(cmd, bad, 16'h5A3C, 80'(slba + bad), 1);
      submit_expect(cmd, StSuccess);
      wait_idle();
      cmd = pi_io(OpRead, nsid, slba, nlb, 4'b0100);
      submit_expect(cmd, StGuardCheck);
      cmd = pi_io(OpRead, nsid, slba, bad - 1, 4'b0111);
      submit_expect(cmd, StSuccess);
      wait_idle();
    end
  endtask

  // Two namespaces with the same bucket layout, one of them on slow media
  task automatic test_locks_namespaces();
    /*verilator no_inline_task*/
    fxn_tb_cmd slow;
    fxn_tb_cmd cmd;
    fxn_tb_cmd fast[$];
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_namespace(2, 0, 8, 0, 0, 4096);
    set_atomicity(1, 3, 7, 0, 0, 0, 7);
    set_atomicity(2, 3, 7, 0, 0, 0, 7);
    set_buckets(1, 128, 2);
    set_buckets(2, 132, 2);
    env.preload_blocks(1, 0, 64);
    env.preload_blocks(2, 0, 64);

    env.note("a slow Write holds its lock while the other namespace runs the same LBAs");
    env.media_ns_latency[1] = 20000;
    io(slow, 1, OpWrite, 2, 0, 7);
    repeat (2000) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      io(cmd, 2, i % 2 ? OpRead : OpWrite, 3, 2 * i, 5);
      fast.push_back(cmd);
    end
    repeat (6000) @(posedge clk);
    foreach (fast[i]) if (!fast[i].done) env.fail($sformatf("%s waited on a lock of another namespace",
                                                             fast[i].describe()));
    if (slow.done) env.fail("the slow Write ended before its media response");
    wait_idle(60000);
    env.media_ns_latency[1] = 0;

    env.note("random overlapping traffic on both namespaces");
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    for (int round = 0; round < 16; round++) begin
      for (int i = 0; i < 16; i++) begin
        bit [7:0] opcode = $urandom_range(0, 2) ? OpWrite : OpRead;
        cmd = make_io(1 + i % 2, opcode, 2 + $urandom_range(0, 1), $urandom_range(0, 24),
                      $urandom_range(0, opcode == OpWrite ? 7 : 15), 4 * $urandom_range(0, 1023));
        submit(cmd, 0);
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();
    end
  endtask

  // Give a command its PI fields: PRINFO, CDW15 and the initial reference tag
  function automatic void set_pi_fields(fxn_tb_cmd cmd, bit [3:0] prinfo, bit [15:0] app_tag,
                                        bit [15:0] app_mask, bit [79:0] initial_ref);
    cmd.prinfo = prinfo;
    cmd.cdw15 = {app_mask, app_tag};
    env.set_initial_ref(env.namespaces[cmd.nsid-1], cmd, initial_ref);
  endfunction

  // Make a Read or Write on a PI namespace with the host metadata that its PRACT implies
  function automatic fxn_tb_cmd make_pi_io(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                           longint unsigned slba, int unsigned nlb, bit [3:0] prinfo,
                                           bit [15:0] app_tag, bit [15:0] app_mask,
                                           bit [79:0] initial_ref);
    fxn_tb_cmd cmd = make_io(sqid, opcode, nsid, slba, nlb, 4 * $urandom_range(0, 1023), 0, prinfo);
    set_pi_fields(cmd, prinfo, app_tag, app_mask, initial_ref);
    return cmd;
  endfunction

  // Spoil one field of the PI that the host sends with one block of a Write
  function automatic string spoil_pi(fxn_tb_cmd cmd, int unsigned block, int unsigned field);
    fxn_tb_namespace space = env.namespaces[cmd.nsid-1];
    bit [79:0] ref_tag = (space.pi_type == 1) ? 80'(cmd.slba + block) :
        env.initial_ref_of(space, cmd) + 80'(block);
    case (field)
      0: begin
        env.host_set_pi(cmd, block, cmd.cdw15[15:0], ref_tag, 1);
        return "Guard";
      end
      1: begin
        env.host_set_pi(cmd, block, cmd.cdw15[15:0] ^ 16'h0100, ref_tag);
        return "Application Tag";
      end
      2: begin
        env.host_set_pi(cmd, block, cmd.cdw15[15:0], ref_tag + 80'd1000);
        return "Reference Tag";
      end
      default: begin
        env.host_set_pi(cmd, block, 16'hFFFF, (space.pi_type == 3) ? '1 : ref_tag, 1);
        return "Guard under the disable value";
      end
    endcase
  endfunction

  // Random traffic over every PI format, with checks failing on purpose
  task automatic test_random_pi(int count);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd writes[$];
    longint unsigned next_lba[6];
    int unsigned preloaded[6];
    int unsigned fault_lba[6];
    int ns_of_tenant[3][2] = '{'{0, 1}, '{2, 3}, '{4, 5}};
    int sq_of_tenant[3][2];
    int spoiled = 0;
    bit sgl_off = $test$plusargs("sgl_off");
    env.host_ready_percent = 70;
    env.media_ready_percent = 70;
    msix.ready_percent = 60;
    lite_gap_max = 6;
    for (int v = 0; v < 8; v++) set_vector(v, 64'hFEE0_0000 + 'h1000 * v, 32'h100 + v);
    host_enable(32, 32, $urandom_range(0, 1));
    set_arbitration($urandom_range(0, 7), $urandom_range(0, 3), $urandom_range(0, 3),
                    $urandom_range(0, 3));
    for (int t = 0; t < 3; t++) set_tenant(t, 8 + 4 * t);

    // Set Types 1 to 3 with both Guards, extended and separate metadata
    set_namespace(0, 0, 8, 0, 0, 64'h1_0000_1000);
    set_protection(0, 1);
    set_namespace(1, 0, 16, 1, 0, 1 << 20);
    set_protection(1, 2);
    set_namespace(2, 1, 16, 0, 1, 1 << 18);
    set_protection(2, 3, 1);
    set_namespace(3, 0, 64, 1, 1, 64'h100_0000_1000);
    set_protection(3, 1, 1);
    set_namespace(4, 1, 8, 1, 2, 1 << 18);
    set_protection(4, 2);
    set_namespace(5, 0, 32, 0, 2, 1 << 20);
    set_protection(5, 2, 1);
    for (int q = 1; q <= 3; q++) begin
      create_cq(q, 32, q, 1);
      lite_write(FwVecCfg + 4 * q, {15'b0, 1'b0, 8'd2, 8'd3});
    end
    lite_write(FwCoalTick, 200);
    for (int t = 0; t < 3; t++)
    for (int k = 0; k < 2; k++) begin
      int qid = 1 + 2 * t + k;
      create_sq(qid, 32, 1 + (qid % 3), t, $urandom_range(0, 3));
      sq_of_tenant[t][k] = qid;
    end

    // Preload valid PI, and start the written ranges where the reference tag carries
    foreach (next_lba[n]) begin
      preloaded[n] = env.namespaces[n].lba4k ? 64 : 256;
      fault_lba[n] = preloaded[n] - 16;
      env.preload_pi_blocks(n, 0, preloaded[n]);
      next_lba[n] = 1024;
    end
    next_lba[0] = 64'h1_0000_0000 - 40;
    next_lba[3] = 64'h100_0000_0000 - 40;

    env.note($sformatf("%0d random commands on six PI formats", count));
    for (int i = 0; i < count; i++) begin
      int tenant = $urandom_range(0, 2);
      int sqid = sq_of_tenant[tenant][$urandom_range(0, 1)];
      int ns = ns_of_tenant[tenant][$urandom_range(0, 1)];
      fxn_tb_namespace space = env.namespaces[ns];
      int kind = $urandom_range(0, 99);
      int unsigned nlb = $urandom_range(0, space.lba4k ? 3 : 15);
      bit [3:0] prinfo = 4'($urandom_range(0, 15));
      bit [15:0] app_tag = 16'h5A3C;
      bit [15:0] app_mask = ($urandom_range(0, 3) == 0) ? 16'($urandom) : 16'hFFFF;
      longint unsigned slba;
      fxn_tb_cmd written = null;

      // Leave the Type 3 reference check and a wrong initial tag to a few commands
      if (space.pi_type == 3 && $urandom_range(0, 15) != 0) prinfo[0] = 0;
      if (kind < 40) begin
        bit [79:0] initial_ref;
        slba = next_lba[ns];
        next_lba[ns] += nlb + 1;
        prinfo[3] = $urandom_range(0, 2) == 0;
        if ($urandom_range(0, 3) == 0) app_tag = 16'($urandom_range(0, 16'hFFFE));
        initial_ref = (space.pi_type == 1) ? 80'(slba) : {16'($urandom), 32'($urandom), 32'($urandom)};
        if (space.pi_type == 1 && $urandom_range(0, 15) == 0) initial_ref += 7;
        cmd = make_pi_io(sqid, OpWrite, ns + 1, slba, nlb, prinfo, app_tag, app_mask, initial_ref);
        if (!prinfo[3]) begin
          env.host_valid_pi(cmd);
          if ($urandom_range(0, 3) == 0) begin
            int unsigned block = $urandom_range(0, nlb);
            string field = spoil_pi(cmd, block, $urandom_range(0, 3));
            spoiled++;
            if (env.verbosity > 1)
              env.note($sformatf("%s spoiled on block %0d of SQ %0d CID %0d", field, block, sqid,
                                 env.sqs[sqid].next_cid));
          end
        end
        writes.push_back(cmd);
      end else if (kind < 75) begin
        // Read back part of a finished Write with its own tags, or the preloaded blocks
        foreach (writes[w]) begin
          int pick = $urandom_range(0, writes.size() - 1);
          if (writes[pick].done && writes[pick].validated && writes[pick].nsid == ns + 1) begin
            written = writes[pick];
            break;
          end
        end
        if (written != null && kind < 65) begin
          int unsigned offset = $urandom_range(0, written.nlb);
          slba = written.slba + offset;
          nlb = $urandom_range(0, written.nlb - offset);
          if ($urandom_range(0, 9) == 0) app_tag = written.cdw15[15:0] ^ 16'h0800;
          else app_tag = written.cdw15[15:0];
          cmd = make_pi_io(sqid, OpRead, ns + 1, slba, nlb, prinfo, app_tag, app_mask,
                           env.initial_ref_of(space, written) + 80'(offset));
        end else if (written != null) begin
          // Compare a finished Write's range against its host data
          cmd = make_io(sqid, OpCompare, ns + 1, written.slba, written.nlb,
                        4 * $urandom_range(0, 1023));
          set_pi_fields(cmd, {1'b0, prinfo[2:0]}, written.cdw15[15:0], app_mask,
                        env.initial_ref_of(space, written));
          for (int unsigned b = 0; b <= written.nlb; b++) begin
            bytes_t image = written.write_image[b];
            for (int unsigned k = 0; k < cmd.block_bytes; k++)
            env.host_write_byte(cmd.block_data_address(b, k), image[k]);
            for (int unsigned k = 0; k < cmd.md_bytes; k++)
            env.host_write_byte(cmd.block_meta_address(b, k), image[cmd.block_bytes+k]);
          end
          if ($urandom_range(0, 3) == 0) flip_byte(cmd, $urandom_range(0, cmd.nlb),
                                                   $urandom_range(0, cmd.block_bytes - 1));
        end else begin
          slba = $urandom_range(0, preloaded[ns] - 24 - nlb);
          if ($urandom_range(0, 9) == 0) app_tag = 16'h5A3D;
          cmd = make_pi_io(sqid, OpRead, ns + 1, slba, nlb, prinfo, app_tag, app_mask, 80'(slba));
        end
      end else if (kind < 92) begin
        slba = next_lba[ns];
        next_lba[ns] += nlb + 1;
        cmd = make_pi_io(sqid, OpRead, ns + 1, slba, nlb, prinfo, app_tag, app_mask, 80'(slba));
      end else begin
        cmd = make_io(sqid, OpFlush, $urandom_range(0, 3) == 0 ? 32'hFFFF_FFFF : ns + 1, 0, 0);
      end

      cmd.fua = $urandom_range(0, 3) == 0;
      cmd.limited_retry = $urandom_range(0, 3) == 0;
      case ($urandom_range(0, 19))
        0: cmd.nsid = 1 + ns_of_tenant[(tenant + 1) % 3][$urandom_range(0, 1)];
        1: if (cmd.opcode != OpFlush) cmd.slba = space.nsze - cmd.nlb;
        2: if (cmd.opcode != OpFlush) begin
          addr_t beat = cmd.data_address($urandom_range(0, 511));
          if (cmd.opcode == OpRead) env.host_write_errors.push_back(make_range(beat, beat + 1, -1, 1));
          else env.host_read_errors.push_back(make_range(beat, beat + 1, -1, 1));
        end
        3: if (cmd.opcode == OpWrite) env.arm_media_fault(ns, cmd.slba, MediaWriteFault, MediaWrite);
        else if (cmd.opcode == OpRead && fault_lba[ns] < preloaded[ns]) begin
          cmd.slba = fault_lba[ns]++;
          cmd.nlb = 0;
          env.set_initial_ref(space, cmd, 80'(cmd.slba));
          env.arm_media_fault(ns, cmd.slba, MediaUnrecoveredRead, MediaRead);
        end
        4: cmd.psdt = 2'b11;
        default: ;
      endcase
      submit(cmd, $urandom_range(0, 3) == 0);
      if ($urandom_range(0, 3) == 0) ring_sq(sqid);
      if (i % 100 == 99) env.note($sformatf("%0d commands submitted, %0d completed", i + 1,
                                            env.completions));
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(10, 400)) @(posedge clk);
    end
    for (int q = 1; q <= 6; q++) ring_sq(q);
    wait_idle(300000);
    env.note($sformatf("%0d Writes carried a spoiled PI", spoiled));
  endtask

  // Overlapping traffic on four namespaces with different atomic write units and boundaries
  task automatic test_random_atomic(int rounds);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    int unsigned span[4];
    int unsigned atomic_count = 0;
    int unsigned host_errors = 0;
    for (int v = 0; v < 3; v++) set_vector(v, 64'hFEE0_0000 + 'h1000 * v, 32'h100 + v);
    host_enable();
    set_tenant(0, 32);
    set_tenant(1, 32);

    // Set granules of 8, 16, 8 and 1 blocks, with and without boundaries and MAM
    set_namespace(0, 0, 8, 0, 0, 4096);
    set_atomicity(0, 3, 7);
    set_namespace(1, 1, 0, 0, 0, 4096);
    set_atomicity(1, 4, 15, 1, 1, 5);
    set_namespace(2, 0, 8, 1, 1, 4096);
    set_protection(2, 1);
    set_atomicity(2, 3, 7, 1, 0, 3);
    set_namespace(3, 0, 16, 0, 1, 4096);
    set_atomicity(3, 0, 0);
    create_cq(1, 64, 1, 1);
    create_cq(2, 64, 2, 1);
    for (int q = 1; q <= 4; q++) create_sq(q, 64, q <= 2 ? 1 : 2, q <= 2 ? 0 : 1);
    foreach (span[n]) begin
      span[n] = 4 << env.namespaces[n].granule_shift;
      if (span[n] < 16) span[n] = 16;
      if (env.namespaces[n].pi_type != 0) env.preload_pi_blocks(n, 0, span[n] + 32);
      else env.preload_blocks(n, 0, span[n] + 32);
    end
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    env.release_buffers = 1;
    env.note($sformatf("%0d rounds of 16 overlapping commands on four namespaces", rounds));

    for (int round = 0; round < rounds; round++) begin
      // Slow one namespace now and then, so its pieces meet more of the others
      foreach (span[n]) env.media_ns_latency[n] = ($urandom_range(0, 3) == 0) ? $urandom_range(200, 2000) : 0;
      for (int i = 0; i < 16; i++) begin
        int sqid = 1 + i % 4;
        int ns = (sqid <= 2 ? 0 : 2) + $urandom_range(0, 1);
        fxn_tb_namespace space = env.namespaces[ns];
        int kind = $urandom_range(0, 9);
        bit [7:0] opcode = kind < 6 ? OpWrite : OpRead;
        int unsigned nlb;
        longint unsigned slba;
        if (opcode == OpWrite) nlb = (kind < 5) ? $urandom_range(0, space.awun) :
            $urandom_range(0, 2 * space.awun + 1);
        else nlb = $urandom_range(0, span[ns] / 2);
        slba = $urandom_range(0, span[ns] - 1 - (nlb < span[ns] ? nlb : 0));

        // Generate the PI on half of the Writes, and check it on every Read
        if (space.pi_type != 0) begin
          bit [3:0] prinfo = (opcode == OpWrite) ? ($urandom_range(0, 1) ? 4'b1000 : 4'b0111) :
              {1'($urandom_range(0, 1)), 3'b111};
          cmd = make_pi_io(sqid, opcode, ns + 1, slba, nlb, prinfo, 16'h5A3C, 16'hFFFF, 80'(slba));
          if (opcode == OpWrite && !prinfo[3]) env.host_valid_pi(cmd);
        end else cmd = make_io(sqid, opcode, ns + 1, slba, nlb, 4 * $urandom_range(0, 1023));

        // Fail one host beat of a few commands
        if ($urandom_range(0, 29) == 0) begin
          addr_t beat = cmd.data_address($urandom_range(0, nlb * cmd.block_bytes / 64) * 64);
          if (opcode == OpRead) env.host_write_errors.push_back(make_range(beat, beat + 1, -1, 1));
          else env.host_read_errors.push_back(make_range(beat, beat + 1, -1, 1));
          host_errors++;
        end
        submit(cmd, 0);
        if (cmd.unit_first.size() > 0) atomic_count++;
      end
      for (int q = 1; q <= 4; q++) ring_sq(q);
      wait_idle();
      if (round % 10 == 9)
        env.note($sformatf("%0d rounds done, %0d commands completed, %0d atomic Writes, %0d host errors",
                           round + 1, env.completions, atomic_count, host_errors));
    end
  endtask

  // Compare and fused Compare-and-Write among overlapping Reads and Writes
  task automatic test_random_compare(int rounds);
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd cmd;
    int unsigned span[4];
    int outcomes[string];
    int counted = env.finished.size();
    for (int v = 0; v < 2; v++) set_vector(v, 64'hFEE0_0000 + 'h1000 * v, 32'h100 + v);
    host_enable();
    set_tenant(0, 48);

    // Set plain and PI formats with their compare and write units
    set_namespace(0, 0, 8, 0, 0, 4096);
    set_atomicity(0, 3, 7, 0, 0, 0, 7);
    set_namespace(1, 1, 16, 1, 0, 4096);
    set_atomicity(1, 2, 3, 0, 0, 0, 3);
    set_namespace(2, 0, 16, 0, 0, 4096);
    set_protection(2, 1);
    set_atomicity(2, 3, 7, 1, 1, 3, 7);
    set_namespace(3, 0, 64, 1, 0, 4096);
    set_protection(3, 2, 1);
    set_atomicity(3, 4, 15, 0, 0, 0, 15);
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    create_sq(2, 64, 1, 0);
    foreach (span[n]) begin
      span[n] = 4 << env.namespaces[n].granule_shift;
      if (env.namespaces[n].pi_type != 0) env.preload_pi_blocks(n, 0, span[n] + 32);
      else env.preload_blocks(n, 0, span[n] + 32);
    end
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    env.note($sformatf("%0d rounds of Compare, Compare-and-Write, Read and Write", rounds));

    for (int round = 0; round < rounds; round++) begin
      int kinds[$];
      int spaces[$];
      longint unsigned slbas[$];
      int unsigned nlbs[$];

      // Plan the round so that a Compare meeting a Write of the round may see either version
      for (int i = 0; i < 12; i++) begin
        int ns = $urandom_range(0, 3);
        int kind = $urandom_range(0, 9);
        int unsigned limit = env.namespaces[ns].acwu;
        int unsigned nlb;
        kind = kind < 3 ? 0 : (kind < 6 ? 1 : (kind < 8 ? 2 : 3));
        if (kind == 1 && $urandom_range(0, 7) == 0) nlb = limit + $urandom_range(1, 3);
        else nlb = $urandom_range(0, limit);
        kinds.push_back(kind);
        spaces.push_back(ns);
        nlbs.push_back(nlb);
        slbas.push_back($urandom_range(0, span[ns] - 1 - nlb));
      end
      foreach (kinds[i]) begin
        int ns = spaces[i];
        fxn_tb_namespace space = env.namespaces[ns];
        int sqid = 1 + $urandom_range(0, 1);
        bit racing = 0;
        bit matching = $urandom_range(0, 3) != 0;
        bit [3:0] check = (space.pi_type != 0) ? 4'($urandom_range(0, 7)) : 4'b0;
        bit [3:0] write_prinfo = (space.pi_type != 0 && $urandom_range(0, 1)) ? 4'b1000 : check;
        foreach (kinds[j])
        if (j != i && kinds[j] inside {1, 2} && spaces[j] == ns &&
            slbas[j] <= slbas[i] + nlbs[i] && slbas[i] <= slbas[j] + nlbs[j])
          racing = 1;
        case (kinds[i])
          0, 1: begin
            first = matching ? compare_media(sqid, ns + 1, slbas[i], nlbs[i]) :
                make_io(sqid, OpCompare, ns + 1, slbas[i], nlbs[i]);
            set_pi_fields(first, check, 16'h5A3C, 16'hFFFF, 80'(slbas[i]));
            if (!matching && $urandom_range(0, 1)) begin
              first = compare_media(sqid, ns + 1, slbas[i], nlbs[i]);
              set_pi_fields(first, check, 16'h5A3C, 16'hFFFF, 80'(slbas[i]));
              flip_byte(first, $urandom_range(0, nlbs[i]), $urandom_range(0, first.block_bytes - 1));
            end
            first.racing = racing;
            if (kinds[i] == 0) submit(first, 0);
            else begin
              first.fuse = 2'b01;
              second = make_pi_io(sqid, OpWrite, ns + 1, slbas[i], nlbs[i], write_prinfo, 16'h5A3C,
                                  16'hFFFF, 80'(slbas[i]));
              if (space.pi_type != 0 && !write_prinfo[3]) env.host_valid_pi(second);
              second.fuse = 2'b10;
              submit(first, 0);
              submit(second, 0);
            end
          end
          2: begin
            cmd = make_pi_io(sqid, OpWrite, ns + 1, slbas[i], nlbs[i], write_prinfo, 16'h5A3C, 16'hFFFF,
                             80'(slbas[i]));
            if (space.pi_type != 0 && !write_prinfo[3]) env.host_valid_pi(cmd);
            submit(cmd, 0);
          end
          default: begin
            cmd = make_pi_io(sqid, OpRead, ns + 1, slbas[i], nlbs[i], check, 16'h5A3C, 16'hFFFF,
                             80'(slbas[i]));
            submit(cmd, 0);
          end
        endcase
      end
      ring_sq(1);
      ring_sq(2);
      wait_idle();

      // Count the outcomes of the round
      for (; counted < env.finished.size(); counted++) begin
        fxn_tb_cmd done = env.finished[counted];
        string name = $sformatf("%s%s %s", done.fuse != 0 ? "fused " : "",
                                done.opcode == OpCompare ? "Compare" : (done.opcode == OpWrite ? "Write" : "Read"),
                                status_name(done.status));
        outcomes[name] = outcomes.exists(name) ? outcomes[name] + 1 : 1;
      end
      if (round % 10 == 9) env.note($sformatf("%0d rounds done, %0d commands completed", round + 1,
                                              env.completions));
    end
    foreach (outcomes[name]) env.note($sformatf("%6d %s", outcomes[name], name));
  endtask

  // One-block commands and ranges at the end of PI namespaces
  task automatic test_pi_edges();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_protection(1, 1);
    set_namespace(2, 0, 32, 1, 0, 64'h1_0000_0008);
    set_protection(2, 1, 1);
    set_namespace(3, 1, 16, 0, 0, 64'h1_0000_0008);
    set_protection(3, 1);
    set_namespace(4, 0, 16, 1, 0, 4096);
    set_protection(4, 2, 1);

    env.note("NLB = 0 with PI checked and with PI generated");
    for (int nsid = 2; nsid <= 5; nsid++) begin
      longint unsigned slba = (nsid == 3 || nsid == 4) ? 64'hFFFF_FFF0 : 12;
      cmd = pi_io(OpWrite, nsid, slba, 0, 4'b0111);
      if (env.namespaces[nsid-1].pi_type == 2) env.set_initial_ref(env.namespaces[nsid-1], cmd, 80'h77_0000_0000_FFFF_FFFF);
      env.host_valid_pi(cmd);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpWrite, nsid, slba + 1, 0, 4'b1000, 16'h1234);
      submit_expect(cmd, StSuccess);
      wait_idle();
      cmd = pi_io(OpRead, nsid, slba + 1, 0, 4'b1111, 16'h1234);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpRead, nsid, slba + 1, 0, 4'b0111, 16'h1235);
      submit_expect(cmd, StAppTagCheck);
      wait_idle();
    end

    env.note("range ending at NSZE - 1 with PI, and one block past it");
    for (int nsid = 2; nsid <= 5; nsid++) begin
      longint unsigned nsze = env.namespaces[nsid-1].nsze;
      cmd = pi_io(OpWrite, nsid, nsze - 8, 7, 4'b0111);
      env.host_valid_pi(cmd);
      submit_expect(cmd, StSuccess);
      wait_idle();
      cmd = pi_io(OpRead, nsid, nsze - 8, 7, 4'b0111);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpRead, nsid, nsze - 1, 0, 4'b1111);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpWrite, nsid, nsze - 7, 7, 4'b1000);
      submit_expect(cmd, StLbaRange);
      cmd = pi_io(OpRead, nsid, nsze, 0, 4'b0111);
      submit_expect(cmd, StLbaRange);
      wait_idle();
    end

    env.note("Type 1 reference tags carried past 2^32 blocks");
    cmd = pi_io(OpWrite, 3, 64'hFFFF_FFFC, 7, 4'b1000);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpWrite, 4, 64'hFFFF_FFFC, 3, 4'b1000);
    submit_expect(cmd, StSuccess);
    wait_idle();
    cmd = pi_io(OpRead, 3, 64'hFFFF_FFFC, 7, 4'b0111);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 4, 64'hFFFF_FFFC, 3, 4'b0111);
    submit_expect(cmd, StSuccess);
    cmd = pi_io(OpRead, 3, 64'h1_0000_0001, 3, 4'b0111);
    cmd.cdw3 = 0;
    submit_expect(cmd, StInvalidPi);
    cmd = pi_io(OpRead, 3, 64'h1_0000_0001, 3, 4'b0110);
    cmd.cdw3 = 0;
    submit_expect(cmd, StSuccess);
    wait_idle();
  endtask

  // Rate limiter targets

  localparam int HardWindow = 200000;
  localparam int HardWarmup = 20000;
  localparam real HardTolerancePct = 3.0;

  // Count media bytes of reads and writes as they are requested
  longint unsigned media_read_bytes;
  longint unsigned media_write_bytes;

  always @(posedge clk) begin
    if (med_req_valid && med_req_ready) begin
      if (med_req_op == 4'(MediaRead)) media_read_bytes += 4096 * (longint'(med_req_nlb) + 1);
      if (med_req_op == 4'(MediaWrite)) media_write_bytes += 4096 * (longint'(med_req_nlb) + 1);
    end
  end

  task automatic set_rate(int unsigned index, bit hard, int unsigned wrbwr, int unsigned wriops,
                          int unsigned bw, int unsigned iops);
    /*verilator no_inline_task*/
    int unsigned base = FwNamespace + 64 * index;
    lite_write(base + 'h1C, bw);
    lite_write(base + 'h20, iops);
    lite_write(base + 'h18, {8'b0, 8'(wriops), 8'(wrbwr), 6'b0, hard, 1'b1});
  endtask

  // 128 KiB commands of a Hard run that are submitted and not yet complete
  localparam int HardLargeOpen = 8;
  fxn_tb_cmd hard_large_open[$];

  // Keep one SQ supplied with commands of one size, reads with probability read_pct.
  // At most eight 128 KiB commands are open, three of them waiting in the SQ. Each holds 32
  // pieces, so the limiter always has pieces to send, and the drain after the window is a
  // megabyte where 64 slots of the tenant held 8 MiB.
  task automatic hard_flood(int unsigned blocks, int read_pct, longint unsigned stop_cycle);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    while (env.cycle < stop_cycle) begin
      fxn_tb_sq sq = env.sqs[1];
      int in_queue = (sq.tail + sq.entries - sq.head) % sq.entries;
      for (int i = hard_large_open.size() - 1; i >= 0; i--)
      if (hard_large_open[i].done) hard_large_open.delete(i);
      if ((blocks == 1) ? in_queue < 48 : (in_queue < 3 && hard_large_open.size() < HardLargeOpen)) begin
        for (int k = 0; k < ((blocks == 1) ? 8 : 1); k++) begin
          bit is_read = ($urandom_range(1, 100) <= read_pct);
          cmd = make_io(1, is_read ? OpRead : OpWrite, 1, blocks * $urandom_range(0, 2047),
                        blocks - 1);
          submit(cmd, k == ((blocks == 1) ? 7 : 0));
          if (blocks != 1) hard_large_open.push_back(cmd);
        end
      end
      @(posedge clk);
    end
  endtask

  // Run one Hard namespace at its ceiling and report the error of the charged amount
  task automatic hard_run(string name, bit by_commands, int unsigned limit, int unsigned ratio,
                          int unsigned blocks, int read_pct);
    /*verilator no_inline_task*/
    longint unsigned start_cycle;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    real charged;
    real ceiling;
    real error_pct;
    if (by_commands) set_rate(0, 1, 16, ratio, 0, limit);
    else set_rate(0, 1, ratio, 16, limit, 0);
    $display("[%0d] %s: %0d KiB commands, %0d%% reads, limit %0d, ratio %0d/16", env.cycle, name,
             4 * blocks, read_pct, limit, ratio);
    hard_flood(blocks, read_pct, env.cycle + HardWarmup);
    read_bytes = media_read_bytes;
    write_bytes = media_write_bytes;
    start_cycle = env.cycle;
    hard_flood(blocks, read_pct, env.cycle + HardWindow);
    read_bytes = media_read_bytes - read_bytes;
    write_bytes = media_write_bytes - write_bytes;
    if (by_commands) begin
      real reads = real'(read_bytes) / (4096.0 * blocks);
      real writes = real'(write_bytes) / (4096.0 * blocks);
      charged = reads + writes * real'(ratio) / 16.0;
      ceiling = real'(limit) * real'(env.cycle - start_cycle) / 1048576.0;
    end else begin
      charged = real'(read_bytes) + real'(write_bytes) * real'(ratio) / 16.0;
      ceiling = real'(limit) * real'(env.cycle - start_cycle) / 1024.0;
    end
    error_pct = 100.0 * (charged - ceiling) / ceiling;
    $display("[%0d] %s: read %0d bytes, wrote %0d bytes, charged %0.1f against a ceiling of %0.1f",
             env.cycle, name, read_bytes, write_bytes, charged, ceiling);
    figure(name, error_pct, "percent", "within 3", error_pct <= HardTolerancePct &&
           error_pct >= -HardTolerancePct);

    // Lift the limit for the drain, which is not measured. A Soft namespace with both limits at
    // zero takes its queued pieces at once, where the Hard ceiling would hold them for up to
    // 575,000 cycles.
    set_rate(0, 0, 16, 16, 0, 0);
    wait_idle(1000000);
  endtask

  // One 4 KiB block is the lock granule, so every piece is 4 KiB, over 32 lock buckets
  task automatic hard_setup();
    /*verilator no_inline_task*/
    env.verbosity = 0;
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    set_tenant(0, 64, 1023, 1 << 19);
    set_namespace(0, 1, 0, 0, 0, 1 << 16);
    lite_write(FwNamespace + 'h10, {4'd5, 2'b0, 10'd0, 16'd0});
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
  endtask

  // RATE_BW 2276 is 1 GB/s and 18204 is 8 GB/s at 450 MHz, WRBWR 24 is 1.5
  task automatic test_hard_bytes();
    /*verilator no_inline_task*/
    hard_setup();
    hard_run("hard_bytes_1g_4k_read_error", 0, 2276, 24, 1, 100);
    hard_run("hard_bytes_1g_128k_write_error", 0, 2276, 24, 32, 0);
    hard_run("hard_bytes_8g_128k_mix_error", 0, 18204, 24, 32, 50);
    hard_run("hard_bytes_8g_4k_write_error", 0, 18204, 24, 1, 0);
  endtask

  // RATE_IOPS 569 is 1 GB/s of 4 KiB commands, 142 is 8 GB/s of 128 KiB commands and 4551 is
  // 8 GB/s of 4 KiB commands, WRIOPSR 32 is 2
  task automatic test_hard_commands();
    /*verilator no_inline_task*/
    hard_setup();
    hard_run("hard_commands_1g_4k_mix_error", 1, 569, 32, 1, 50);
    hard_run("hard_commands_8g_4k_write_error", 1, 4551, 32, 1, 0);
    hard_run("hard_commands_8g_128k_read_error", 1, 142, 32, 32, 100);
  endtask
