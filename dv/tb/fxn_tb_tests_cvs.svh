// Copy, Verify and space management tests

`include "fxn_tb_copy_bringup.svh"

  // Cycle budget of a test of this file
  function automatic bit budget_cvs(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "copy_fail_pi", "copy_fail_read", "copy_fail_nsze", "copy_fail_write": budget = 200000;
      "copy_128", "copy_128_f1", "copy_pi", "copy_limits": budget = 300000;
      "copy_isolation": budget = 400000;
      "copy_bringup_mix": budget = 1500000;
      "copy_small_cap": budget = 250000;
      "copy_cap_two_ns": budget = 400000;
      "copy_sources": budget = 200000;
      "copy_atomic_overlap", "barrier_write_dealloc", "barrier_order": budget = 300000;
      "verify", "write_zeroes", "write_uncorr", "dsm_dealloc", "space_errors": budget = 200000;
      "dsm_large", "space_charges": budget = 300000;
      "random_cvs": budget = 1000000;
      "space_bringup_dsm": budget = 1500000;
      "copy_many": budget = 1500000;
      "copy_read_backlog": budget = 200000;
      "copy_read_shortage": budget = 400000;
      "wz_pract", "caw_write_pract": budget = 300000;
      "dsm_ring": budget = 400000;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic run_test_cvs(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "copy_bringup_checks": test_copy_bringup_checks();
      "space_bringup_dsm": test_space_bringup_dsm();
      "dsm_ring": test_dsm_ring();
      "copy_bringup_cuts": test_copy_bringup_cuts();
      "copy_bringup_mix": test_copy_bringup_mix(500);
      "copy_fail_pi": test_copy_fail(0);
      "copy_fail_read": test_copy_fail(1);
      "copy_fail_nsze": test_copy_fail(2);
      "copy_fail_write": test_copy_fail(3);
      "copy_128": test_copy_many(0);
      "copy_128_f1": test_copy_many(1);
      "copy_pi": test_copy_pi();
      "copy_limits": test_copy_limits();
      "copy_isolation": test_copy_isolation();
      "copy_small_cap": test_copy_small_cap();
      "copy_cap_two_ns": test_copy_cap_two_ns();
      "copy_sources": test_copy_sources();
      "copy_atomic_overlap": test_copy_atomic_overlap();
      "verify": test_verify();
      "write_zeroes": test_write_zeroes();
      "write_uncorr": test_write_uncorr();
      "dsm_dealloc": test_dsm_dealloc();
      "dsm_large": test_dsm_large();
      "barrier_write_dealloc": test_barrier_write_dealloc();
      "barrier_order": test_barrier_order();
      "space_errors": test_space_errors();
      "space_charges": test_space_charges();
      "random_cvs": test_random_cvs(300);
      "copy_many": test_copy_crowd(150);
      "copy_read_backlog": test_copy_read_backlog();
      "copy_read_shortage": test_copy_read_shortage();
      "wz_pract": test_wz_pract();
      "caw_write_pract": test_caw_write_pract();
      "barrier_dsm_write": test_barrier_dsm_write();
      "barrier_reads_writes": test_barrier_reads_writes();
      "barrier_matrix": test_barrier_matrix();
      default: found = 0;
    endcase
  endtask

  // Make a Verify, Write Zeroes or Write Uncorrectable
  function automatic fxn_tb_cmd make_blocks(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                            longint unsigned slba, int unsigned nlb, bit deac = 0,
                                            bit [3:0] prinfo = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.prinfo = prinfo;
    cmd.detail = new();
    cmd.detail.deac = deac;
    return cmd;
  endfunction

  // Make a Dataset Management command with its range list
  function automatic fxn_tb_cmd make_dsm(int unsigned sqid, int unsigned nsid,
                                         fxn_tb_source_range ranges[$], bit deallocate = 1,
                                         int unsigned first_offset = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = OpDsm;
    cmd.nsid = nsid;
    cmd.detail = new();
    cmd.detail.ranges = ranges;
    cmd.detail.deallocate = deallocate;
    cvs.place_list(cmd, cvs.dsm_list(cmd.detail), first_offset);
    return cmd;
  endfunction

  // Make a Copy with its source range list
  function automatic fxn_tb_cmd make_copy(int unsigned sqid, int unsigned nsid, longint unsigned sdlba,
                                          fxn_tb_source_range ranges[$], int unsigned format = 0,
                                          bit [3:0] prinfor = 0, bit [3:0] prinfow = 0,
                                          int unsigned first_offset = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    cmd.sqid = sqid;
    cmd.opcode = OpCopy;
    cmd.nsid = nsid;
    cmd.slba = sdlba;
    cmd.detail = new();
    cmd.detail.ranges = ranges;
    cmd.detail.format = format;
    cmd.detail.prinfor = prinfor;
    cmd.detail.prinfow = prinfow;
    cvs.place_list(cmd, cvs.copy_list(cmd.detail), first_offset);
    return cmd;
  endfunction

  // Ranges of the given block counts, each source at its own place
  function automatic void source_ranges(ref fxn_tb_source_range ranges[$], input longint unsigned first,
                                        input int unsigned counts[$], input int unsigned gap = 3,
                                        input bit [15:0] app_tag = 16'h5A3C);
    /*verilator no_inline_task*/
    longint unsigned lba = first;
    ranges.delete();
    foreach (counts[i]) begin
      ranges.push_back(cvs.source_range(lba, counts[i], 80'(lba), app_tag, 16'hFFFF));
      lba += counts[i] + gap;
    end
  endfunction

  // Fill media blocks with data and a valid PI whose reference tags start at a given value
  function automatic void preload_pi_tags(int unsigned ns, longint unsigned lba, int unsigned count,
                                          bit [15:0] app_tag, bit [79:0] ref_base);
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[ns];
    env.preload_blocks(ns, lba, count);
    for (int unsigned b = 0; b < count; b++) begin
      bytes_t image = env.media_blocks[env.block_key(ns, lba + b)];
      fxn_tb_pi_ref_pkg::pi_byte_q_t data;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
      fxn_tb_pi_ref_pkg::pi_fields_t fields;
      for (int unsigned i = 0; i < space.block_bytes(); i++) data.push_back(image[i]);
      for (int unsigned i = 0; i < space.md_bytes; i++) meta.push_back(image[space.block_bytes()+i]);
      fields.guard = fxn_tb_pi_ref_pkg::pi_guard(data, meta, space.guard32);
      fields.app_tag = app_tag;
      fields.ref_tag = ref_base + 80'(b);
      fxn_tb_pi_ref_pkg::pi_pack(meta, fields, space.guard32);
      for (int unsigned i = 0; i < space.md_bytes; i++) image[space.block_bytes()+i] = meta[i];
      env.media_blocks[env.block_key(ns, lba + b)] = image;
    end
  endfunction

  // Spoil the stored Guard of one media block
  function automatic void spoil_media_guard(int unsigned ns, longint unsigned lba);
    fxn_tb_namespace space = env.namespaces[ns];
    bytes_t image = env.media_blocks[env.block_key(ns, lba)];
    image[space.block_bytes()+space.md_bytes-space.pi_bytes()] ^= 8'h40;
    env.media_blocks[env.block_key(ns, lba)] = image;
  endfunction

  // Spoil the stored reference tag of one media block
  function automatic void spoil_media_ref(int unsigned ns, longint unsigned lba);
    fxn_tb_namespace space = env.namespaces[ns];
    bytes_t image = env.media_blocks[env.block_key(ns, lba)];
    image[space.block_bytes()+space.md_bytes-1] ^= 8'h01;
    env.media_blocks[env.block_key(ns, lba)] = image;
  endfunction

  // Submit and check that the model predicts exactly one status and DW0
  task automatic submit_cvs(fxn_tb_cmd cmd, bit [14:0] status, bit [31:0] dw0 = 0, bit ring = 1);
    /*verilator no_inline_task*/
    submit(cmd, ring);
    if (!cmd.allows(status) || cmd.allowed.size() != 1)
      env.fail($sformatf("model predicts %s for %s, the test expects %s", cmd.allowed_text(),
                         cmd.describe(), status_name(status)));
    if (cmd.dw0 != dw0)
      env.fail($sformatf("model predicts DW0 %0d for %s, the test expects %0d", cmd.dw0,
                         cmd.describe(), dw0));
  endtask

  // Namespace 2: 512-byte blocks, 8 bytes of metadata, granules of 8 blocks, PI as asked
  task automatic cvs_setup(int unsigned pi_type = 0, bit guard32 = 0, int unsigned md_bytes = 8);
    /*verilator no_inline_task*/
    basic_setup();
    set_namespace(1, 0, md_bytes, 0, 0, 4096);
    env.namespaces[1].granule_shift = 3;
    if (pi_type != 0) set_protection(1, pi_type, guard32);
    else write_namespace(1);
  endtask

  // Copy failing at range 3 of 8, ranges in one destination granule and then spread over four
  task automatic test_copy_fail(int cause);
    /*verilator no_inline_task*/
    string causes[4] = '{"protection error", "media read error", "source past NSZE", "media write fault"};
    int unsigned one_granule[$] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int unsigned spread[$] = '{3, 5, 6, 2, 7, 1, 4, 4};
    int unsigned aligned[$] = '{3, 5, 8, 8, 1, 2, 3, 2};
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    cvs_setup(cause == 0 ? 1 : 0);
    env.media_write_latency = 80;
    for (int layout = 0; layout < 2; layout++) begin
      int unsigned counts[$] = (layout == 0) ? one_granule : ((cause == 3) ? aligned : spread);
      longint unsigned sdlba = 64 + 256 * layout;
      longint unsigned source = 1024 + 256 * layout;
      bit [14:0] status;
      int unsigned dw0 = 3;
      source_ranges(ranges, source, counts);
      if (cause == 0) begin
        preload_pi_tags(1, source, 128, 16'h5A3C, 80'(source));
        env.preload_pi_blocks(1, sdlba, 64);
      end else begin
        env.preload_blocks(1, source, 128);
        env.preload_blocks(1, sdlba, 64);
      end
      env.note($sformatf("Copy of 8 ranges %s to LBA %0d, range 3 fails by %s",
                         layout == 0 ? "of 1 block in one granule" : "spread over four granules", sdlba,
                         causes[cause]));
      case (cause)
        0: begin
          spoil_media_guard(1, ranges[3].slba + ranges[3].blocks - 1);
          status = StGuardCheck;
        end
        1: begin
          env.arm_media_fault(1, ranges[3].slba + ranges[3].blocks - 1, MediaUnrecoveredRead, MediaRead);
          status = StUnrecoveredRead;
        end
        2: begin
          ranges[3].slba = env.namespaces[1].nsze - 1;
          ranges[3].blocks = 2;
          status = StLbaRange;
        end
        default: begin
          longint unsigned first_dest = 0;
          for (int r = 0; r < 3; r++) first_dest += ranges[r].blocks;
          env.arm_media_fault(1, sdlba + first_dest, MediaWriteFault, MediaWrite);
          status = StWriteFault;

          // The whole piece fails, and it starts with range 0 when all ranges share one granule
          if (layout == 0) dw0 = 0;
        end
      endcase
      cmd = make_copy(1, 2, sdlba, ranges, 0, (cause == 0) ? 4'b0100 : 4'b0000);
      submit_cvs(cmd, status, dw0);
      wait_idle();

      // Show the destination afterwards
      env.note($sformatf("destination kept old data from block %0d to %0d", cmd.detail.keep_old_first,
                         cmd.detail.keep_old_last));
    end
  endtask

  // Copy of 128 ranges, format 0h on Type 1 or format 1h on Type 2 with the 32b Guard
  task automatic test_copy_many(int unsigned format);
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    longint unsigned lba = 2048;
    if (format == 0) cvs_setup(1);
    else cvs_setup(2, 1, 16);
    env.namespaces[1].nsze = 8192;
    write_namespace(1);
    env.host_ready_percent = 80;
    env.media_ready_percent = 80;
    for (int r = 0; r < 128; r++) begin
      int unsigned count = $urandom_range(1, 4);
      bit [79:0] tag = (format == 1) ? {16'hA5C3, 32'h0102_0304, 32'(lba * 3)} : 80'(lba);
      ranges.push_back(cvs.source_range(lba, count, tag, 16'h1234 + 16'(r), 16'hFFFF));
      preload_pi_tags(1, lba, count, 16'h1234 + 16'(r), (format == 1) ? tag : 80'(lba));
      lba += count + $urandom_range(0, 5);
    end
    env.preload_pi_blocks(1, 64, 600);
    env.note($sformatf("Copy of 128 ranges in format %0dh, every read check on and PRACT of PRINFOR ignored, PI generated on write",
                       format));
    cmd = make_copy(1, 2, 64, ranges, format, 4'b1111, 4'b1000, 4 * $urandom_range(0, 1023));
    cmd.cdw15 = {16'hFFFF, 16'h7E57};
    if (format == 1) env.set_initial_ref(env.namespaces[1], cmd, {16'h0001, 32'hFFFF_FFF0, 32'h0});
    submit_cvs(cmd, StSuccess);
    wait_idle(200000);

    env.note("read the destination back with every check on");
    for (int part = 0; part * 64 < cmd.detail.total_blocks; part++) begin
      longint unsigned left = cmd.detail.total_blocks - 64 * part;
      fxn_tb_cmd read = make_io(1, OpRead, 2, 64 + 64 * part, (left > 64) ? 63 : left - 1, 0, 0, 4'b0111);
      read.cdw15 = {16'hFFFF, 16'h7E57};
      if (format == 1)
        env.set_initial_ref(env.namespaces[1], read, {16'h0001, 32'hFFFF_FFF0, 32'h0} + 80'(64 * part));
      else read.cdw14 = 32'(64 + 64 * part);
      submit(read);
    end
    wait_idle();
  endtask

  // PRINFOR and PRINFOW checks and PI generation
  task automatic test_copy_pi();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int unsigned counts[$] = '{4, 9, 3};
    cvs_setup(1);
    source_ranges(ranges, 1024, counts);
    preload_pi_tags(1, 1024, 32, 16'h5A3C, 80'(1024));
    env.preload_pi_blocks(1, 64, 256);

    env.note("read side checked, PI generated on write");
    cmd = make_copy(1, 2, 64, ranges, 0, 4'b0111, 4'b1111);
    cmd.cdw14 = 64;
    cmd.cdw15 = {16'hFFFF, 16'hBEEF};
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 2, 64, 15, 0, 0, 4'b0111);
    cmd.cdw14 = 64;
    cmd.cdw15 = {16'hFFFF, 16'hBEEF};
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("PI kept from the source, write side checks the Guard and Application Tag");
    cmd = make_copy(1, 2, 128, ranges, 0, 4'b0111, 4'b0110);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("write side Application Tag differs, so range 0 fails and nothing is written");
    cmd = make_copy(1, 2, 192, ranges, 0, 4'b0000, 4'b0010);
    cmd.cdw15 = {16'hFFFF, 16'h1111};
    submit_cvs(cmd, StAppTagCheck, 0);
    wait_idle();

    env.note("write side Reference Tag check against the destination fails at range 0");
    cmd = make_copy(1, 2, 448, ranges, 0, 4'b0000, 4'b0001);
    cmd.cdw14 = 448;
    submit_cvs(cmd, StRefTagCheck, 0);
    wait_idle();

    env.note("read side Reference Tag of block 2 of range 1 fails");
    spoil_media_ref(1, 1024 + 4 + 3 + 2);
    cmd = make_copy(1, 2, 256, ranges, 0, 4'b0001, 4'b0000);
    submit_cvs(cmd, StRefTagCheck, 1);
    wait_idle();

    env.note("the Application Tag mask of range 2 hides a difference");
    ranges[2].app_tag = 16'h5A00;
    ranges[2].app_mask = 16'hFF00;
    cmd = make_copy(1, 2, 320, ranges, 0, 4'b0010, 4'b1000);
    submit_cvs(cmd, StSuccess);
    ranges[2].app_mask = 16'hFFFF;
    cmd = make_copy(1, 2, 384, ranges, 0, 4'b0010, 4'b1000);
    submit_cvs(cmd, StAppTagCheck, 2);
    wait_idle();

    env.note("initial reference tag that differs from SDLBA, and a format for the other Guard");
    cmd = make_copy(1, 2, 448, ranges, 0, 4'b0000, 4'b0001);
    cmd.cdw14 = 447;
    submit_cvs(cmd, StInvalidPi);
    cmd = make_copy(1, 2, 448, ranges, 1, 4'b0000, 4'b0000);
    submit_cvs(cmd, StInvalidField);
    wait_idle();
  endtask

  // MSRC, MSSRL and MCL exceeded, each by one, and a Copy at every limit
  task automatic test_copy_limits();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int unsigned eight[$] = '{8, 8, 8, 8, 8, 8, 8, 8};
    cvs_setup(0, 0, 0);
    env.namespaces[1].msrc = 7;
    env.namespaces[1].mssrl = 16;
    env.namespaces[1].mcl = 64;
    write_namespace(1);
    env.preload_blocks(1, 0, 1024);

    env.note("8 ranges of 8 blocks meet MSRC, MSSRL and MCL");
    source_ranges(ranges, 512, eight, 1);
    cmd = make_copy(1, 2, 64, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("9 ranges exceed MSRC");
    ranges.push_back(cvs.source_range(700, 1));
    cmd = make_copy(1, 2, 200, ranges);
    submit_cvs(cmd, StCmdSizeLimit);
    wait_idle();

    env.note("a range of 17 blocks exceeds MSSRL");
    ranges.delete();
    ranges.push_back(cvs.source_range(512, 4));
    ranges.push_back(cvs.source_range(600, 17));
    cmd = make_copy(1, 2, 200, ranges);
    submit_cvs(cmd, StCmdSizeLimit);
    wait_idle();

    env.note("5 ranges of 13 blocks exceed MCL");
    ranges.delete();
    for (int r = 0; r < 5; r++) ranges.push_back(cvs.source_range(512 + 16 * r, 13));
    cmd = make_copy(1, 2, 200, ranges);
    submit_cvs(cmd, StCmdSizeLimit);
    wait_idle();

    env.note("destination ending one block past NSZE - 1, and ending at it");
    ranges.delete();
    ranges.push_back(cvs.source_range(512, 8));
    cmd = make_copy(1, 2, env.namespaces[1].nsze - 7, ranges);
    submit_cvs(cmd, StLbaRange);
    cmd = make_copy(1, 2, env.namespaces[1].nsze - 8, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("descriptor format 2h, and a list pointer with bits 1:0 set");
    cmd = make_copy(1, 2, 200, ranges, 2);
    submit_cvs(cmd, StInvalidField);
    cmd = make_copy(1, 2, 200, ranges, 0, 0, 0, 2);
    submit_cvs(cmd, StPrpOffset);
    wait_idle();

    env.note("MSSRL of zero refuses every Copy");
    env.namespaces[1].mssrl = 0;
    write_namespace(1);
    cmd = make_copy(1, 2, 200, ranges);
    submit_cvs(cmd, StCmdSizeLimit);
    wait_idle();
  endtask

  // A slow Hard-limited 128-range Copy of one tenant beside another tenant's one-range Copy
  task automatic test_copy_isolation();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd slow;
    fxn_tb_cmd quick;
    longint unsigned start;
    basic_setup();
    set_tenant(1, 16);
    set_namespace(1, 0, 0, 0, 1, 4096);
    env.namespaces[1].granule_shift = 3;
    write_namespace(1);
    create_sq(2, 64, 1, 1);
    env.preload_blocks(0, 0, 2048);
    env.preload_blocks(1, 0, 1024);

    // Allow 2 bytes a cycle, so 64 KiB of destination, read and written, takes about 65,000 cycles
    set_rate(0, 1, 16, 16, 2048, 0);
    for (int r = 0; r < 128; r++) ranges.push_back(cvs.source_range(1024 + 3 * r, 1));
    slow = make_copy(1, 1, 128, ranges);
    submit_cvs(slow, StSuccess);
    repeat (3000) @(posedge clk);

    env.note("tenant 1 copies one range while tenant 0's Copy waits for tokens");
    ranges.delete();
    ranges.push_back(cvs.source_range(16, 8));
    start = env.cycle;
    quick = make_copy(2, 2, 512, ranges);
    submit_cvs(quick, StSuccess);
    wait (quick.done);
    env.note($sformatf("one-range Copy took %0d cycles", env.cycle - start));
    if (slow.done)
      env.fail("the Hard-limited Copy finished before the other tenant's Copy, so the test shows nothing");
    if (env.cycle - start > 10000)
      env.fail($sformatf("the one-range Copy of another tenant took %0d cycles", env.cycle - start));
    wait_idle(300000);

    // A destination piece is charged B x (1 + WRBWR) for its source reads and its write, so
    // 64 KiB at 2 bytes a cycle with WRBWR 1.0 takes 65,536 cycles, give or take the 1,024
    // cycles of tokens a bucket holds and one piece
    env.note($sformatf("Hard-limited Copy took %0d cycles", slow.done_cycle - slow.submit_cycle));
    if (slow.done_cycle - slow.submit_cycle < 62000 || slow.done_cycle - slow.submit_cycle > 70000)
      env.fail($sformatf("Hard-limited Copy of 64 KiB at 2 bytes a cycle took %0d cycles, expected 62,000 to 70,000",
                         slow.done_cycle - slow.submit_cycle));
  endtask

  // Copies whose source reads pile up behind a stopped media port
  task automatic test_copy_read_backlog();
    /*verilator no_inline_task*/
    localparam int unsigned Copies = 16;
    localparam int unsigned StopCycles = 8000;
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd copies[$];
    fxn_tb_cmd cmd;
    cvs_setup();
    env.preload_blocks(1, 0, 512);

    // Give every Copy its own destination and source granule, so no lock waits on another
    env.note($sformatf("media stopped, %0d one-range Copies submitted behind one doorbell", Copies));
    env.media_ready_percent = 0;
    for (int unsigned c = 0; c < Copies; c++) begin
      ranges.delete();
      ranges.push_back(cvs.source_range(128 + 8 * c + c % 4, 1 + c % 3));
      cmd = make_copy(1, 2, 8 * c + 2, ranges);
      submit_cvs(cmd, StSuccess, 0, 0);
      copies.push_back(cmd);
    end
    ring_sq(1);
    repeat (StopCycles) @(posedge clk);

    // Restart the media and let every Copy finish
    foreach (copies[c]) if (copies[c].done) env.fail($sformatf("%s completed with the media stopped", copies[c].describe()));
    env.note("media restarted");
    env.media_ready_percent = 100;
    wait_idle(60000);

    // Read every destination back
    env.note("read the destinations back");
    for (int unsigned c = 0; c < Copies; c++) submit(make_io(1, OpRead, 2, 8 * c, 7));
    wait_idle();
  endtask

  // Copies already walking whose next source reads pile up while the media takes few requests.
  // The reads in flight still return, so every Copy reaches its next read during the shortage.
  task automatic test_copy_read_shortage();
    /*verilator no_inline_task*/
    localparam int unsigned Copies = 16;
    localparam int unsigned Ranges = 12;
    localparam int unsigned ShortageCycles = 6000;
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd copies[$];
    fxn_tb_cmd cmd;
    cvs_setup();
    set_tenant(0, 32);

    // Granules of 64 blocks, so each Copy locks one destination and one source bucket of its own
    env.namespaces[1].granule_shift = 6;
    write_namespace(1);
    env.media_read_latency = 1200;
    env.preload_blocks(1, 0, 64 * 2 * Copies);

    // Submit every Copy with the media open, one read a range
    env.note($sformatf("%0d Copies of %0d ranges of 4 blocks", Copies, Ranges));
    for (int unsigned c = 0; c < Copies; c++) begin
      ranges.delete();
      for (int unsigned r = 0; r < Ranges; r++) ranges.push_back(cvs.source_range(64 * (Copies + c) + 5 * r, 4));
      cmd = make_copy(1, 2, 64 * c + 8, ranges);
      submit_cvs(cmd, StSuccess, 0, 0);
      copies.push_back(cmd);
    end
    ring_sq(1);

    // Starve the media of requests once every Copy is walking
    repeat (9000) @(posedge clk);
    foreach (copies[c]) if (copies[c].done) env.fail($sformatf("%s completed before the shortage", copies[c].describe()));
    env.note($sformatf("media takes one block of requests per 1,000 cycles for %0d cycles", ShortageCycles));
    env.media_shortage_bytes = 512;
    repeat (ShortageCycles) @(posedge clk);
    env.media_shortage_bytes = 0;
    env.note("media open again");
    wait_idle(150000);

    // Read every destination back
    env.note("read the destinations back");
    for (int unsigned c = 0; c < Copies; c++) submit(make_io(1, OpRead, 2, 64 * c, 63));
    wait_idle();
  endtask

  // Sources that are deallocated, uncorrectable or overlapping, a list that fails to arrive,
  // a list in three pages, and a block that fails both its read and its write check
  task automatic test_copy_sources();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int unsigned counts[$] = '{2, 3, 2, 4};
    cvs_setup(1);
    set_namespace(2, 0, 0, 0, 0, 4096, 1);
    env.namespaces[2].granule_shift = 2;
    write_namespace(2);
    set_namespace(3, 0, 0, 0, 0, 4096, 0, 32'h0F1E_2D3C);
    preload_pi_tags(1, 1024, 64, 16'h5A3C, 1024);
    env.preload_blocks(2, 0, 256);
    env.preload_blocks(3, 0, 256);

    env.note("deallocated sources: the read pattern with DULBE clear, an error at range 2 with DULBE set");
    source_ranges(ranges, 250, counts);
    cmd = make_copy(1, 4, 64, ranges);
    cmd.fua = 1;
    cmd.limited_retry = 1;
    submit_cvs(cmd, StSuccess);
    source_ranges(ranges, 244, counts);
    cmd = make_copy(1, 3, 64, ranges);
    submit_cvs(cmd, StDeallocated, 2);
    wait_idle();

    env.note("an uncorrectable source block in range 1, then ranges that overlap each other");
    env.media_uncorr[env.block_key(2, 16)] = 1;
    source_ranges(ranges, 10, counts);
    cmd = make_copy(1, 3, 128, ranges);
    submit_cvs(cmd, StUnrecoveredRead, 1);
    ranges.delete();
    ranges.push_back(cvs.source_range(20, 6));
    ranges.push_back(cvs.source_range(22, 6));
    ranges.push_back(cvs.source_range(20, 1));
    ranges.push_back(cvs.source_range(21, 8));
    cmd = make_copy(1, 3, 160, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("range 0 past NSZE refuses the whole Copy");
    ranges.delete();
    ranges.push_back(cvs.source_range(4095, 2));
    ranges.push_back(cvs.source_range(20, 4));
    cmd = make_copy(1, 3, 192, ranges);
    submit_cvs(cmd, StLbaRange, 0);
    wait_idle();

    env.note("a host error on the list read");
    source_ranges(ranges, 30, counts);
    cmd = make_copy(1, 3, 224, ranges);
    env.host_read_errors.push_back(make_range(cmd.prp1 + 40, cmd.prp1 + 41, -1, 1));
    submit_cvs(cmd, StDataTransfer, 0);
    wait_idle();

    env.note("128 ranges in format 1h whose list crosses two page edges");
    ranges.delete();
    for (int r = 0; r < 128; r++) ranges.push_back(cvs.source_range(64 + r % 32, 1));
    cmd = make_copy(1, 3, 512, ranges, 1, 0, 0, 3968);
    if (cmd.prp2 == 0 || cmd.pages.size() != 3) env.fail("the list does not span three pages");
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("a block failing its Guard on the read side and its Application Tag on the write side");
    preload_pi_tags(1, 1030, 1, 16'h1111, 1030);
    spoil_media_guard(1, 1030);
    source_ranges(ranges, 1024, counts, 0);
    cmd = make_copy(1, 2, 64, ranges, 0, 4'b0100, 4'b0010);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StGuardCheck, 2);
    wait_idle();
  endtask

  // Copies of a tenant whose CREDIT_CAP is smaller than a list and a piece together.
  // The caps go from large to small, because a Copy that hangs holds up the ones behind it.
  task automatic test_copy_small_cap();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int unsigned caps[3] = '{12, 4, 1};
    basic_setup();
    env.preload_blocks(0, 0, 4096);
    foreach (caps[c]) begin
      set_tenant(0, 16, caps[c]);
      env.note($sformatf("CREDIT_CAP of %0d chunks: a Copy of 128 ranges, whose list takes 9 chunks, in pieces of 1 chunk",
                         caps[c]));
      ranges.delete();
      for (int r = 0; r < 128; r++) ranges.push_back(cvs.source_range(2048 + 3 * r, 1 + r % 2));
      cmd = make_copy(1, 1, 128 + 512 * c, ranges);
      submit_cvs(cmd, StSuccess);
      wait_idle(60000);
      if (!cmd.done) break;
      env.note($sformatf("done in %0d cycles", cmd.done_cycle - cmd.submit_cycle));
    end
  endtask

  // Lists of one tenant at CREDIT_CAP 4 in two namespaces, each kept while the other command's
  // pieces need credit, beside another tenant's Reads: two Copies, then a Copy and a deallocate
  task automatic test_copy_cap_two_ns();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd copies[2];
    fxn_tb_cmd reads[$];
    basic_setup();
    set_tenant(0, 32, 4);
    set_namespace(1, 0, 0, 0, 0, 4096);
    set_namespace(2, 0, 0, 0, 1, 4096);
    create_sq(2, 64, 1, 0);
    create_sq(3, 64, 1, 1);
    env.preload_blocks(0, 0, 4096);
    env.preload_blocks(1, 0, 4096);
    env.preload_blocks(2, 0, 1024);

    env.note("tenant 0 starts a Copy of 128 ranges in namespace 1 and another in namespace 2");
    foreach (copies[c]) begin
      ranges.delete();
      for (int r = 0; r < 128; r++) ranges.push_back(cvs.source_range(2048 + 3 * r, 1 + (r + c) % 2));
      copies[c] = make_copy(c + 1, c + 1, 128, ranges);
      submit_cvs(copies[c], StSuccess);
    end

    env.note("tenant 1 reads 4 KiB at a time from namespace 3 meanwhile");
    for (int r = 0; r < 32; r++) begin
      fxn_tb_cmd read = make_io(3, OpRead, 3, 8 * (r % 128), 7);
      reads.push_back(read);
      submit(read);
      repeat (200) @(posedge clk);
    end

    wait_idle(150000);
    foreach (copies[c])
      if (copies[c].done)
        env.note($sformatf("Copy in namespace %0d done in %0d cycles", c + 1,
                           copies[c].done_cycle - copies[c].submit_cycle));

    env.note("a Copy in namespace 1, then a deallocate of 256 ranges in namespace 2 while its sources are read");
    ranges.delete();
    for (int r = 0; r < 128; r++) ranges.push_back(cvs.source_range(2048 + 3 * r, 1 + r % 2));
    copies[0] = make_copy(1, 1, 1024, ranges);
    submit_cvs(copies[0], StSuccess);
    repeat (3000) @(posedge clk);
    ranges.delete();
    for (int r = 0; r < 256; r++) ranges.push_back(cvs.source_range(3000 + 4 * r, 3));
    copies[1] = make_dsm(2, 2, ranges);
    submit_cvs(copies[1], StSuccess);
    for (int r = 0; r < 16; r++) begin
      fxn_tb_cmd read = make_io(3, OpRead, 3, 8 * r, 7);
      submit(read);
      repeat (200) @(posedge clk);
    end
    wait_idle(150000);
    if (copies[1].done)
      env.note($sformatf("deallocate done in %0d cycles", copies[1].done_cycle - copies[1].submit_cycle));
  endtask

  // A Copy whose source overlaps a granule-spanning atomic Write, with the destination checked for tearing
  task automatic test_copy_atomic_overlap();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd copy;
    fxn_tb_cmd write;
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 3, 7);
    env.media_read_latency = 120;
    env.media_write_latency = 80;
    for (int round = 0; round < 12; round++) begin
      int torn = 0;
      int newer = 0;
      longint unsigned dest = 256 + 32 * round;
      env.preload_blocks(1, 0, 16);
      env.preload_blocks(1, dest, 16);
      ranges.delete();
      ranges.push_back(cvs.source_range(0, 16));
      copy = make_copy(1, 2, dest, ranges);
      write = make_io(2, OpWrite, 2, 4, 7);
      if (round % 2 == 0) begin
        submit(copy);
        repeat (30 * round) @(posedge clk);
        submit(write);
      end else begin
        submit(write);
        repeat (30 * round) @(posedge clk);
        submit(copy);
      end
      wait_idle();

      // Destination blocks 4 to 11 are all before the Write or all after it
      for (int b = 4; b <= 11; b++) begin
        bytes_t now = env.media_block(1, dest + b);
        if (env.same_bytes(now, write.write_image[b-4])) newer++;
        else if (!env.same_bytes(now, copy.detail.dest_new[b])) torn++;
      end
      if (torn > 0 || (newer != 0 && newer != 8))
        env.fail($sformatf("round %0d: Copy destination holds %0d blocks of the atomic Write, %0d of neither",
                           round, newer, torn));
      env.note($sformatf("round %0d: destination holds %s", round, newer == 8 ? "the Write" : "the old source"));
    end
  endtask

  // Watch the host data ports while only Verifies run
  int host_data_reads;
  int host_data_writes;
  bit watch_host;
  always @(posedge clk) begin
    if (watch_host && m_axi_arvalid && m_axi_arready && m_axi_arid >= 16) host_data_reads++;
    if (watch_host && m_axi_awvalid && m_axi_awready) begin
      automatic bit cq_write = 0;
      foreach (env.cqs[q])
      if (env.cqs[q].exists && m_axi_awaddr >= env.cqs[q].base &&
          m_axi_awaddr < env.cqs[q].base + 16 * env.cqs[q].entries)
        cq_write = 1;
      if (!cq_write) host_data_writes++;
    end
  end

  task automatic test_verify();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    cvs_setup(1);
    set_namespace(2, 0, 0, 0, 0, 4096, 1);
    preload_pi_tags(1, 0, 256, 16'h5A3C, 0);
    env.preload_blocks(2, 0, 64);
    watch_host = 1;

    env.note("Verify of 16 blocks, every check on");
    cmd = make_blocks(1, OpVerify, 2, 40, 15, 0, 4'b0111);
    cmd.cdw14 = 40;
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("Reference Tag error on block 13 of 16, and the same range without the check");
    spoil_media_ref(1, 53);
    cmd = make_blocks(1, OpVerify, 2, 40, 15, 0, 4'b0111);
    cmd.cdw14 = 40;
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StRefTagCheck);
    cmd = make_blocks(1, OpVerify, 2, 40, 15, 0, 4'b0110);
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("Guard error under Application Tag FFFFh is not checked");
    preload_pi_tags(1, 100, 1, 16'hFFFF, 100);
    spoil_media_guard(1, 100);
    cmd = make_blocks(1, OpVerify, 2, 98, 3, 0, 4'b0100);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("deallocated blocks with DULBE clear and set, and an uncorrectable block");
    cmd = make_blocks(1, OpVerify, 2, 250, 20, 0, 4'b0100);
    submit_cvs(cmd, StSuccess);
    cmd = make_blocks(1, OpVerify, 3, 60, 7);
    submit_cvs(cmd, StDeallocated);
    env.media_uncorr[env.block_key(2, 30)] = 1;
    cmd = make_blocks(1, OpVerify, 3, 24, 15);
    submit_cvs(cmd, StUnrecoveredRead);
    wait_idle();

    env.note("media read error, and a Verify past the largest transfer");
    env.arm_media_fault(2, 5, MediaUnrecoveredRead, MediaRead);
    cmd = make_blocks(1, OpVerify, 3, 0, 7);
    submit_cvs(cmd, StUnrecoveredRead);
    env.preload_blocks(0, 0, 2048);
    cmd = make_blocks(1, OpVerify, 1, 0, 2047);
    submit_cvs(cmd, StSuccess);
    wait_idle(100000);

    env.note("PRACT, Type 1 initial tag and range checks");
    cmd = make_blocks(1, OpVerify, 2, 40, 7, 0, 4'b1000);
    submit_cvs(cmd, StInvalidPi);
    cmd = make_blocks(1, OpVerify, 2, 40, 7, 0, 4'b0001);
    cmd.cdw14 = 41;
    submit_cvs(cmd, StInvalidPi);
    cmd = make_blocks(1, OpVerify, 2, 4089, 7);
    submit_cvs(cmd, StLbaRange);
    cmd = make_blocks(1, OpVerify, 2, 4088, 7);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    watch_host = 0;
    env.note($sformatf("%0d host data reads and %0d host data writes seen during Verify",
                       host_data_reads, host_data_writes));
    if (host_data_reads != 0 || host_data_writes != 0)
      env.fail($sformatf("Verify moved host data: %0d reads and %0d writes", host_data_reads,
                         host_data_writes));
  endtask

  // Write Zeroes with and without DEAC, read back with and without PI
  task automatic test_write_zeroes();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    cvs_setup(1);
    set_namespace(2, 0, 0, 0, 0, 4096, 1);
    env.preload_blocks(0, 0, 256);
    env.preload_blocks(2, 0, 256);
    preload_pi_tags(1, 0, 256, 16'h5A3C, 0);

    env.note("Write Zeroes of 16 blocks, then a Read across its edges");
    cmd = make_blocks(1, OpWriteZeroes, 1, 16, 15);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 1, 12, 23);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Write Zeroes with DEAC reads back zero with DULBE clear and set");
    cmd = make_blocks(1, OpWriteZeroes, 1, 64, 7, 1);
    submit_cvs(cmd, StSuccess);
    cmd = make_blocks(1, OpWriteZeroes, 3, 64, 7, 1);
    cmd.fua = 1;
    cmd.limited_retry = 1;
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 1, 60, 15);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 3, 64, 7);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Write Zeroes with PRACT clear on Type 1 leaves zero PI, read without checks");
    cmd = make_blocks(1, OpWriteZeroes, 2, 32, 7);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 2, 30, 11, 0, 0, 4'b0000);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("zero PI against the checks: Guard passes, Reference Tag fails past block 0");
    cmd = make_io(1, OpRead, 2, 32, 7, 0, 0, 4'b0100);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 2, 32, 7, 0, 0, 4'b0111);
    cmd.cdw14 = 32;
    cmd.cdw15 = {16'hFFFF, 16'h0000};
    submit_expect(cmd, StRefTagCheck);
    wait_idle();
    cmd = make_blocks(1, OpWriteZeroes, 2, 0, 3);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 2, 0, 0, 0, 0, 4'b0111);
    cmd.cdw14 = 0;
    cmd.cdw15 = {16'hFFFF, 16'h0000};
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Write Zeroes with PRACT clear ignores PRCHK on a PI namespace");
    cmd = make_blocks(1, OpWriteZeroes, 2, 96, 7, 0, 4'b0111);
    cmd.cdw14 = 5;
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("Write Zeroes over an uncorrectable block, and past NSZE");
    env.media_uncorr[env.block_key(0, 130)] = 1;
    cmd = make_blocks(1, OpWriteZeroes, 1, 128, 3);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 1, 128, 3);
    submit_expect(cmd, StSuccess);
    cmd = make_blocks(1, OpWriteZeroes, 1, 4095, 1);
    submit_cvs(cmd, StLbaRange);
    wait_idle();

    env.note("write fault on Write Zeroes");
    env.arm_media_fault(0, 200, MediaWriteFault, MediaWriteZeroes);
    cmd = make_blocks(1, OpWriteZeroes, 1, 200, 3);
    submit_cvs(cmd, StWriteFault);
    wait_idle();
  endtask

  // Write Uncorrectable, then Reads, a Verify and a Write over the blocks
  task automatic test_write_uncorr();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    env.preload_blocks(0, 0, 64);

    env.note("Write Uncorrectable of LBA 8 to 11");
    cmd = make_blocks(1, OpWriteUncorr, 1, 8, 3);
    submit_cvs(cmd, StSuccess);
    wait_idle();

    env.note("Reads across and beside the blocks");
    cmd = make_io(1, OpRead, 1, 6, 7);
    submit_expect(cmd, StUnrecoveredRead);
    cmd = make_io(1, OpRead, 1, 0, 7);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 1, 12, 3);
    submit_expect(cmd, StSuccess);
    cmd = make_blocks(1, OpVerify, 1, 10, 0);
    submit_cvs(cmd, StUnrecoveredRead);
    wait_idle();

    env.note("a Write clears LBA 8 and 9, LBA 10 stays uncorrectable");
    write_read(1, 1, 8, 1);
    cmd = make_io(1, OpRead, 1, 10, 0);
    submit_expect(cmd, StUnrecoveredRead);
    wait_idle();

    env.note("Write Uncorrectable past NSZE, and a write fault");
    cmd = make_blocks(1, OpWriteUncorr, 1, 4094, 2);
    submit_cvs(cmd, StLbaRange);
    env.arm_media_fault(0, 40, MediaWriteFault, MediaWriteUncorr);
    cmd = make_blocks(1, OpWriteUncorr, 1, 40, 0);
    submit_cvs(cmd, StWriteFault);
    wait_idle();
  endtask

  // Deallocate, then Reads with DULBE set and clear
  task automatic test_dsm_dealloc();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096, 1);
    set_namespace(2, 0, 8, 1, 0, 4096, 0, 32'h1357_9BDF);
    for (int n = 0; n < 3; n++) env.preload_blocks(n, 0, 512);

    ranges.push_back(cvs.source_range(10, 4));
    ranges.push_back(cvs.source_range(100, 16));
    ranges.push_back(cvs.source_range(300, 0));
    ranges.push_back(cvs.source_range(400, 1));
    for (int n = 1; n <= 3; n++) begin
      env.note($sformatf("deallocate 3 ranges of namespace %0d", n));
      cmd = make_dsm(1, n, ranges, 1, 16 * $urandom_range(0, 255));
      submit_cvs(cmd, StSuccess);
      wait_idle();
    end

    env.note("Reads of deallocated blocks");
    cmd = make_io(1, OpRead, 1, 8, 7);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 2, 8, 7);
    submit_expect(cmd, StDeallocated);
    cmd = make_io(1, OpRead, 2, 14, 7);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 3, 96, 23, 'h40);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 2, 400, 0);
    submit_expect(cmd, StDeallocated);
    wait_idle();

    env.note("Dataset Management without the deallocate attribute changes nothing");
    ranges.delete();
    ranges.push_back(cvs.source_range(200, 8));
    cmd = make_dsm(1, 2, ranges, 0);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 2, 200, 7);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("deallocate of an uncorrectable block, then Read");
    env.media_uncorr[env.block_key(0, 250)] = 1;
    ranges.delete();
    ranges.push_back(cvs.source_range(248, 4));
    cmd = make_dsm(1, 1, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    cmd = make_io(1, OpRead, 1, 248, 3);
    submit_expect(cmd, StSuccess);
    wait_idle();

    env.note("Write after deallocate, then Read");
    write_read(1, 2, 100, 7);
  endtask

  // Range and list errors of Dataset Management, media errors of the barrier commands, and
  // Verify on a Type 2 format with the 32b Guard
  task automatic test_space_errors();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int sent_before;
    int sent;
    basic_setup();
    set_namespace(1, 0, 0, 0, 0, 4096, 1);
    set_namespace(2, 1, 16, 0, 0, 1024);
    set_protection(2, 2, 1);
    env.preload_blocks(1, 0, 1024);
    preload_pi_tags(2, 0, 64, 16'hC0DE, 80'h1234_5678_9ABC_0000_0000);

    env.note("a range ending at NSZE, and ranges past it, one of them empty");
    ranges.push_back(cvs.source_range(4090, 6));
    cmd = make_dsm(1, 2, ranges);
    submit_cvs(cmd, StSuccess);
    ranges.delete();
    ranges.push_back(cvs.source_range(100, 4));
    ranges.push_back(cvs.source_range(4090, 7));
    cmd = make_dsm(1, 2, ranges);
    submit_cvs(cmd, StLbaRange);
    ranges.delete();
    ranges.push_back(cvs.source_range(200, 4));
    ranges.push_back(cvs.source_range(4097, 0));
    cmd = make_dsm(1, 2, ranges);
    submit_cvs(cmd, StLbaRange);
    wait_idle();
    if (env.block_deallocated(1, 100) || env.block_deallocated(1, 200))
      env.fail("a deallocate refused for its range changed blocks");

    env.note("a list pointer with bits 1:0 set, with AD and without it, and a host error on the list");
    ranges.delete();
    ranges.push_back(cvs.source_range(300, 4));
    cmd = make_dsm(1, 2, ranges, 1, 2);
    submit_cvs(cmd, StPrpOffset);
    cmd = make_dsm(1, 2, ranges, 0, 2);
    submit_cvs(cmd, StSuccess);
    cmd = make_dsm(1, 2, ranges, 1, 64);
    env.host_read_errors.push_back(make_range(cmd.prp1, cmd.prp1 + 1, -1, 1));
    submit_cvs(cmd, StDataTransfer);
    wait_idle();
    if (env.block_deallocated(1, 300)) env.fail("a deallocate with a failed list changed blocks");

    // Range 2 may go to the media before the fault of range 1 is answered, and then it is kept
    env.note("a write fault on the second of three ranges stops the deallocate there");
    ranges.delete();
    ranges.push_back(cvs.source_range(400, 4));
    ranges.push_back(cvs.source_range(500, 4));
    ranges.push_back(cvs.source_range(600, 4));
    env.arm_media_fault(1, 502, MediaWriteFault, MediaDeallocate);
    sent_before = cvs.media_requests.exists(MediaDeallocate) ? cvs.media_requests[MediaDeallocate] : 0;
    cmd = make_dsm(1, 2, ranges);
    submit_cvs(cmd, StWriteFault);
    wait_idle();
    sent = cvs.media_requests[MediaDeallocate] - sent_before;
    env.note($sformatf("%0d of 3 deallocate requests sent", sent));
    if (!env.block_deallocated(1, 400) || env.block_deallocated(1, 500) ||
        (env.block_deallocated(1, 600) != (sent == 3)))
      env.fail("a deallocate stopped at range 1 did not keep what was answered OK and only that");
    cmd = make_io(1, OpRead, 2, 400, 3);
    submit_expect(cmd, StDeallocated);
    cmd = make_io(1, OpRead, 2, 600, 3);
    submit_expect(cmd, (sent == 3) ? StDeallocated : StSuccess);
    wait_idle();

    env.note("aborted and internal responses to Write Zeroes and Write Uncorrectable");
    env.arm_media_fault(1, 700, MediaAborted, MediaWriteZeroes);
    cmd = make_blocks(1, OpWriteZeroes, 2, 700, 3);
    submit_cvs(cmd, StInternal);
    env.arm_media_fault(1, 710, MediaInternal, MediaWriteUncorr);
    cmd = make_blocks(1, OpWriteUncorr, 2, 710, 3);
    submit_cvs(cmd, StInternal);
    wait_idle();

    env.note("Verify on Type 2 with the 32b Guard: Reference Tag error on block 5, and a masked Application Tag");
    spoil_media_ref(2, 13);
    cmd = make_blocks(1, OpVerify, 3, 8, 7, 0, 4'b0111);
    env.set_initial_ref(env.namespaces[2], cmd, 80'h1234_5678_9ABC_0000_0008);
    cmd.cdw15 = {16'hFFFF, 16'hC0DE};
    cmd.fua = 1;
    submit_cvs(cmd, StRefTagCheck);
    cmd = make_blocks(1, OpVerify, 3, 16, 15, 0, 4'b0111);
    env.set_initial_ref(env.namespaces[2], cmd, 80'h1234_5678_9ABC_0000_0010);
    cmd.cdw15 = {16'hFF00, 16'hC000};
    cmd.limited_retry = 1;
    submit_cvs(cmd, StSuccess);
    cmd = make_blocks(1, OpVerify, 3, 16, 15, 0, 4'b0010);
    cmd.cdw15 = {16'hFFFF, 16'hC000};
    submit_cvs(cmd, StAppTagCheck);
    wait_idle();
  endtask

  // Rate charges: Verify as a Read, the barrier commands as a Write of no bytes
  task automatic test_space_charges();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    fxn_tb_cmd first;
    longint unsigned took;
    basic_setup();
    env.preload_blocks(0, 0, 4096);

    // RATE_BW 64 allows 64 bytes per 1,024 cycles
    env.note("a Hard byte limit of 64 bytes per 1,024 cycles");
    set_rate(0, 1, 16, 16, 64, 0);
    repeat (200) @(posedge clk);
    cmd = make_blocks(1, OpWriteZeroes, 1, 0, 65535 % 4096);
    submit_cvs(cmd, StSuccess);
    cmd = make_blocks(1, OpWriteUncorr, 1, 100, 7);
    submit_cvs(cmd, StSuccess);
    ranges.push_back(cvs.source_range(200, 300));
    cmd = make_dsm(1, 1, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle(20000);
    if (env.cycle - cmd.submit_cycle > 10000)
      env.fail("barrier commands under a byte limit were held as if they carried bytes");

    env.note("two Verifies of one block under that limit: the second waits for 512 bytes of tokens");
    first = make_blocks(1, OpVerify, 1, 1000, 0);
    submit_cvs(first, StSuccess);
    cmd = make_blocks(1, OpVerify, 1, 1001, 0);
    submit_cvs(cmd, StSuccess);
    wait_idle(30000);
    took = cmd.done_cycle - first.done_cycle;
    env.note($sformatf("the second Verify completed %0d cycles after the first", took));
    if (took < 6000 || took > 10000)
      env.fail($sformatf("a Verify of 512 bytes at 64 bytes per 1,024 cycles came %0d cycles after the one before, expected about 8,192",
                         took));

    // RATE_IOPS 256 allows one command per 4,096 cycles, and WRIOPSR 32 charges two
    env.note("a Hard command limit of one command per 4,096 cycles, WRIOPSR 2.0");
    set_rate(0, 1, 16, 32, 0, 256);
    repeat (9000) @(posedge clk);
    first = make_blocks(1, OpWriteZeroes, 1, 2000, 7);
    submit_cvs(first, StSuccess);
    for (int i = 1; i < 4; i++) begin
      cmd = make_blocks(1, OpWriteZeroes, 1, 2000 + 8 * i, 7);
      submit_cvs(cmd, StSuccess);
    end
    wait_idle(60000);
    took = cmd.done_cycle - first.done_cycle;
    env.note($sformatf("the fourth Write Zeroes completed %0d cycles after the first", took));
    if (took < 22000 || took > 28000)
      env.fail($sformatf("three Write Zeroes charged 2 commands each at one per 4,096 cycles took %0d cycles, expected about 24,576",
                         took));
  endtask

  // A deallocate of more than 65,536 blocks, split into media requests
  task automatic test_dsm_large();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int earlier;
    basic_setup();
    set_namespace(1, 0, 0, 0, 0, 400000, 1);
    env.preload_blocks(1, 0, 16);
    env.preload_blocks(1, 65530, 16);
    env.preload_blocks(1, 199990, 20);
    earlier = cvs.media_requests.exists(MediaDeallocate) ? cvs.media_requests[MediaDeallocate] : 0;

    env.note("deallocate 200,000 blocks from LBA 3");
    ranges.push_back(cvs.source_range(3, 200000));
    cmd = make_dsm(1, 2, ranges);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    if (!cvs.media_requests.exists(MediaDeallocate)) cvs.media_requests[MediaDeallocate] = 0;
    env.note($sformatf("%0d media deallocate requests, the largest %0d blocks",
                       cvs.media_requests[MediaDeallocate] - earlier, cvs.largest_deallocate));
    if (cvs.media_requests[MediaDeallocate] - earlier != 4 || cvs.largest_deallocate != MediaMaxBlocks)
      env.fail("200,000 blocks did not go to the media as 4 deallocate requests of at most 65,536 blocks");

    env.note("Reads at the edges of the range");
    cmd = make_io(1, OpRead, 2, 0, 7);
    submit_expect(cmd, StDeallocated);
    cmd = make_io(1, OpRead, 2, 0, 2);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 2, 65534, 0);
    submit_expect(cmd, StDeallocated);
    cmd = make_io(1, OpRead, 2, 200003, 3);
    submit_expect(cmd, StSuccess);
    cmd = make_io(1, OpRead, 2, 200002, 0);
    submit_expect(cmd, StDeallocated);
    wait_idle();
  endtask

  // A Write of LBA 4 to 11 meeting a deallocate, no atomic boundaries, granules of 8 blocks
  task automatic test_barrier_write_dealloc();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd write;
    fxn_tb_cmd dsm;
    int orders[2];
    int delays[$];
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 0, 0, 0, 4096);
    set_atomicity(1, 3, 7);
    env.media_read_latency = 120;
    env.media_write_latency = 150;
    ranges.push_back(cvs.source_range(0, 16));

    // Sweep the start of one against the other, one cycle at a time near the point where
    // the order turns, so that some round raises the barrier while the Write holds only
    // its first lock
    for (int delay = -96; delay < -16; delay += 8) delays.push_back(delay);
    for (int delay = -16; delay <= 16; delay++) delays.push_back(delay);
    for (int delay = 24; delay <= 96; delay += 8) delays.push_back(delay);
    foreach (delays[round]) begin
      int written = 0;
      int deallocated = 0;
      int delay = delays[round];
      env.preload_blocks(1, 0, 16);
      write = make_io(1, OpWrite, 2, 4, 7);
      dsm = make_dsm(2, 2, ranges);
      if (delay >= 0) begin
        submit(write);
        repeat (delay) @(posedge clk);
        submit(dsm);
      end else begin
        submit(dsm);
        repeat (-delay) @(posedge clk);
        submit(write);
      end
      wait_idle(50000);
      if (write.status != StSuccess || dsm.status != StSuccess)
        env.fail($sformatf("round %0d: Write ended with %s and deallocate with %s", round,
                           status_name(write.status), status_name(dsm.status)));

      // Blocks 4 to 11 hold the whole Write or are all deallocated
      for (int b = 4; b <= 11; b++) begin
        if (env.block_deallocated(1, b)) deallocated++;
        else if (env.same_bytes(env.media_block(1, b), write.write_image[b-4])) written++;
      end
      if (!(written == 8 || deallocated == 8))
        env.fail($sformatf("round %0d: blocks 4 to 11 hold %0d blocks of the Write and %0d deallocated",
                           round, written, deallocated));
      for (int b = 0; b < 16; b++)
      if ((b < 4 || b > 11) && !env.block_deallocated(1, b))
        env.fail($sformatf("round %0d: block %0d outside the Write is still allocated", round, b));
      orders[written == 8]++;
      env.note($sformatf("round %0d, Write %0d cycles after the deallocate: %s", round, -delay,
                         written == 8 ? "Write after the deallocate" : "deallocate after the Write"));
    end
    env.note($sformatf("%0d rounds with the deallocate last, %0d with the Write last", orders[0],
                       orders[1]));
  endtask

  // Barrier commands of one namespace in arrival order, beside Reads of another namespace
  task automatic test_barrier_order();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    fxn_tb_cmd reads[$];
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 0, 0, 0, 4096);
    env.media_write_latency = 200;
    env.preload_blocks(0, 0, 512);
    for (int round = 0; round < 4; round++) begin
      longint unsigned base = 64 * round;
      env.note($sformatf("round %0d: Write Uncorrectable, Write Zeroes and deallocate of LBA %0d on, behind one doorbell",
                         round, base + 8));
      env.preload_blocks(1, base, 32);
      cmd = make_blocks(1, OpWriteUncorr, 2, base + 8, 7);
      submit_cvs(cmd, StSuccess, 0, 0);
      cmd = make_blocks(1, OpWriteZeroes, 2, base + 8, 7, round % 2);
      submit_cvs(cmd, StSuccess, 0, 0);
      ranges.delete();
      ranges.push_back(cvs.source_range(base + 12, 2));
      cmd = make_dsm(1, 2, ranges);
      submit_cvs(cmd, StSuccess, 0, 0);
      cmd = make_blocks(1, OpWriteUncorr, 2, base + 15, 0);
      submit_cvs(cmd, StSuccess, 0, 0);
      ring_sq(1);

      // Keep Reads of namespace 1 going while the barriers run
      for (int i = 0; i < 6; i++) begin
        cmd = make_io(2, OpRead, 1, 64 * i, 31);
        submit_expect(cmd, StSuccess);
        reads.push_back(cmd);
      end
      wait_idle();

      // Each block shows the last command on it
      for (longint unsigned b = base + 8; b < base + 16; b++) begin
        addr_t key = env.block_key(1, b);
        string state = env.media_uncorr.exists(key) ? "uncorrectable" :
            (env.block_deallocated(1, b) ? "deallocated" : "zero");
        string expected = (b == base + 15) ? "uncorrectable" :
            ((b == base + 12 || b == base + 13) ? "deallocated" : "zero");
        if (state == "zero" && !cvs.zero_block(env.media_block(1, b))) state = "written";
        if (state != expected)
          env.fail($sformatf("round %0d: block %0d is %s, expected %s", round, b, state, expected));
      end
      cmd = make_io(1, OpRead, 2, base + 6, 9);
      submit_expect(cmd, StUnrecoveredRead);
      cmd = make_io(1, OpRead, 2, base + 8, 6);
      submit_expect(cmd, StSuccess);
      wait_idle();
    end
  endtask

  // Random mix of these commands with Reads and Writes on three namespaces
  task automatic test_random_cvs(int count);
    /*verilator no_inline_task*/
    localparam int unsigned SlotBlocks = 64;
    localparam int unsigned SlotCount = 24;
    fxn_tb_cmd holder[3][SlotCount];
    fxn_tb_cmd cmd;
    int kinds[8];
    int spoiled = 0;
    int allowed_kinds[$];

    // Leave out Copy, or Verify and the barrier commands, for bring-up
    for (int kind = 0; kind < 8; kind++) begin
      if (kind == 7 && $test$plusargs("no_copy")) continue;
      if (kind inside {[4 : 6]} && $test$plusargs("no_space")) continue;
      allowed_kinds.push_back(kind);
    end
    env.host_ready_percent = 70;
    env.media_ready_percent = 70;
    basic_setup();
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096, 1);
    set_protection(1, 1);
    set_namespace(2, 1, 8, 1, 0, 4096, 0, 32'h2468_ACE0);
    env.namespaces[2].granule_shift = 2;
    write_namespace(2);
    env.preload_blocks(0, 0, SlotBlocks * SlotCount);
    preload_pi_tags(1, 0, SlotBlocks * SlotCount, 16'h5A3C, 0);
    env.preload_blocks(2, 0, SlotBlocks * SlotCount);

    env.note($sformatf("%0d random commands over three namespaces", count));
    for (int i = 0; i < count; i++) begin
      int ns = $urandom_range(0, 2);
      int slot = $urandom_range(0, SlotCount - 1);
      int kind = allowed_kinds[$urandom_range(0, allowed_kinds.size() - 1)];
      int sqid = 1 + $urandom_range(0, 1);
      longint unsigned base = SlotBlocks * slot;
      int max_blocks = (ns == 2) ? 8 : 32;
      int unsigned nlb = $urandom_range(0, max_blocks - 1);
      longint unsigned slba = base + $urandom_range(0, SlotBlocks - 1 - nlb);
      bit pi = ns == 1;

      // Wait for the slot to be free, so commands in flight never share blocks
      if (holder[ns][slot] != null && !holder[ns][slot].done) begin
        ring_sq(1);
        ring_sq(2);
        while (!holder[ns][slot].done) @(posedge clk);
      end
      case (kind)
        0, 1: begin
          cmd = make_io(sqid, OpRead, ns + 1, slba, nlb, 4 * $urandom_range(0, 1023), 0, pi ? 4'b0100 : 4'b0000);
        end
        2, 3: begin
          cmd = make_io(sqid, OpWrite, ns + 1, slba, nlb, 4 * $urandom_range(0, 1023), 0, pi ? 4'b1000 : 4'b0000);
          if (pi) cmd.cdw15 = {16'hFFFF, 16'h5A3C};
        end
        4: begin
          cmd = make_blocks(sqid, $urandom_range(0, 2) == 0 ? OpWriteUncorr : OpWriteZeroes, ns + 1, slba, nlb,
                            $urandom_range(0, 1));
        end
        5: cmd = make_blocks(sqid, OpVerify, ns + 1, slba, nlb, 0, pi ? 4'b0100 : 4'b0000);
        6: begin
          fxn_tb_source_range ranges[$];
          int pieces = $urandom_range(1, 4);
          for (int r = 0; r < pieces; r++) begin
            int unsigned blocks = $urandom_range(1, 8);
            ranges.push_back(cvs.source_range(base + $urandom_range(0, SlotBlocks - 1 - blocks), blocks));
          end
          cmd = make_dsm(sqid, ns + 1, ranges, $urandom_range(0, 3) != 0, 16 * $urandom_range(0, 255));
        end
        default: begin
          fxn_tb_source_range ranges[$];
          int unsigned total = 0;
          int pieces = $urandom_range(1, 6);
          for (int r = 0; r < pieces; r++) begin
            int unsigned blocks = $urandom_range(1, 5);
            ranges.push_back(cvs.source_range(base + $urandom_range(0, SlotBlocks / 2 - 1 - blocks), blocks,
                                              0, 16'h5A3C, 16'hFFFF));
            total += blocks;
          end
          cmd = make_copy(sqid, ns + 1, base + SlotBlocks / 2 + $urandom_range(0, SlotBlocks / 2 - total),
                          ranges, 0, pi ? 4'b0100 : 4'b0000, pi ? 4'b1000 : 4'b0000,
                          4 * $urandom_range(0, 1023));
          if (pi) cmd.cdw15 = {16'hFFFF, 16'h5A3C};
        end
      endcase
      if (!(cmd.opcode inside {OpWriteUncorr, OpDsm})) begin
        if ($urandom_range(0, 3) == 0) cmd.fua = 1;
        if ($urandom_range(0, 3) == 0) cmd.limited_retry = 1;
      end
      kinds[kind]++;
      // Now and then spoil the Guard of a written block of the slot on the Type 1 namespace
      if (pi && $urandom_range(0, 7) == 0) begin
        longint unsigned lba = base + $urandom_range(0, SlotBlocks - 1);
        if (!env.block_deallocated(1, lba) && !env.media_uncorr.exists(env.block_key(1, lba))) begin
          spoil_media_guard(1, lba);
          spoiled++;
        end
      end
      holder[ns][slot] = cmd;
      submit(cmd, $urandom_range(0, 2) == 0);
      if ($urandom_range(0, 2) == 0) ring_sq(sqid);
      if (i % 50 == 49)
        env.note($sformatf("%0d commands submitted, %0d completed", i + 1, env.completions));
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(10, 300)) @(posedge clk);
    end
    ring_sq(1);
    ring_sq(2);
    wait_idle(400000);
    env.note($sformatf("%0d Guards spoiled on the media", spoiled));
    env.note($sformatf("kinds: %0d Reads, %0d Writes, %0d Write Zeroes or Uncorrectable, %0d Verify, %0d DSM, %0d Copy",
                       kinds[0] + kinds[1], kinds[2] + kinds[3], kinds[4], kinds[5], kinds[6], kinds[7]));
  endtask

`include "fxn_tb_space_bringup.svh"
`include "fxn_tb_copy_many.svh"
`include "fxn_tb_pract.svh"
`include "fxn_tb_barrier.svh"
