// Space management bring-up tests

  // Ranges of a long list, some of them empty
  function automatic void space_bringup_ranges(ref fxn_tb_source_range ranges[$], input int count,
                                                input longint unsigned stride,
                                                input longint unsigned length);
    /*verilator no_inline_task*/
    ranges.delete();
    for (int r = 0; r < count; r++)
    ranges.push_back(cvs.source_range(stride * r, (r % 5 == 3) ? 0 : length));
  endfunction

  // Dataset Management lists that end lines and pages, failing ranges, media faults
  task automatic test_space_bringup_dsm();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    fxn_tb_cmd other;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096, 0);
    for (int n = 0; n < 2; n++) env.preload_blocks(n, 0, 2048);

    env.note("256 ranges from byte 4 of a page, so ranges cross lines and the list crosses a page");
    space_bringup_ranges(ranges, 256, 8, 3);
    cmd = make_dsm(1, 2, ranges, 1, 4);
    submit_cvs(cmd, StSuccess);
    wait_idle(400000);
    env.note($sformatf("256 ranges completed %0d cycles after the doorbell, with up to %0d deallocate requests outstanding",
                       cmd.done_cycle - cmd.submit_cycle, media.most_deallocates));

    env.note("range 5 of 8 past NSZE: nothing deallocated");
    env.preload_blocks(1, 0, 2048);
    space_bringup_ranges(ranges, 8, 100, 20);
    ranges[5] = cvs.source_range(4090, 7);
    cmd = make_dsm(1, 2, ranges, 1, 52);
    submit_cvs(cmd, StLbaRange);
    wait_idle();

    env.note("range that ends exactly at NSZE");
    ranges.delete();
    ranges.push_back(cvs.source_range(4090, 6));
    cmd = make_dsm(1, 2, ranges, 1, 36);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("internal error on range 2 of 4 stops the list there");
    env.preload_blocks(1, 0, 2048);
    space_bringup_ranges(ranges, 4, 200, 30);
    env.arm_media_fault(1, 410, MediaInternal, MediaDeallocate);
    cmd = make_dsm(1, 2, ranges, 1, 20);
    submit_cvs(cmd, StInternal);
    wait_idle();

    env.note("Write Zeroes with a write fault");
    env.arm_media_fault(0, 70, MediaWriteFault, MediaWriteZeroes);
    cmd = make_blocks(1, OpWriteZeroes, 1, 64, 15);
    submit_cvs(cmd, StWriteFault);
    wait_idle();

    env.note("two lists of one namespace and one of another, submitted together");
    env.preload_blocks(0, 0, 2048);
    env.preload_blocks(1, 0, 2048);
    space_bringup_ranges(ranges, 16, 64, 9);
    cmd = make_dsm(1, 2, ranges, 1, 8);
    submit_cvs(cmd, StSuccess);
    space_bringup_ranges(ranges, 16, 64, 40);
    other = make_dsm(1, 2, ranges, 1, 60);
    submit_cvs(other, StSuccess);
    other = make_dsm(1, 1, ranges, 1, 44);
    submit_cvs(other, StSuccess);
    wait_idle(400000);
  endtask

  // A long deallocate of one tenant while Reads of another tenant pass the whole buffer twice.
  // The deallocate's list must not hold the allocator's ring, so the Reads end well before it.
  task automatic test_dsm_ring();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd dsm;
    fxn_tb_cmd reads[$];
    longint unsigned start;
    basic_setup();
    set_tenant(1, 16);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_sq(2, 64, 1, 1);
    env.preload_blocks(0, 0, 1024);
    env.preload_blocks(1, 0, 1024);
    env.media_ns_latency[0] = 40000;

    env.note("tenant 0 deallocates 32 ranges on a namespace whose media answers after 40,000 cycles");
    space_bringup_ranges(ranges, 32, 16, 4);
    dsm = make_dsm(1, 1, ranges);
    submit_cvs(dsm, StSuccess);
    repeat (3000) @(posedge clk);

    env.note("tenant 1 reads 128 times 4 KiB, twice the buffer");
    start = env.cycle;
    for (int i = 0; i < 128; i++) begin
      fxn_tb_cmd cmd = make_io(2, OpRead, 2, 8 * i, 7);
      submit_expect(cmd, StSuccess);
      reads.push_back(cmd);
    end
    foreach (reads[i]) wait (reads[i].done);
    env.note($sformatf("the Reads took %0d cycles", env.cycle - start));
    if (dsm.done) env.fail("the deallocate finished before the Reads, so the test shows nothing");
    if (env.cycle - start > 40000)
      env.fail($sformatf("the Reads took %0d cycles beside the deallocate", env.cycle - start));
    wait_idle(200000);
    env.note($sformatf("the deallocate completed %0d cycles after its doorbell",
                       dsm.done_cycle - dsm.submit_cycle));
  endtask
