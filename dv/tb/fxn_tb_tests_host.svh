// SGL, admin data and reset tests

  `include "fxn_tb_sgl.svh"
  `include "fxn_tb_sgl_walk.svh"
  `include "fxn_tb_sgl_held.svh"

  // Cycle budget of a test of this file
  function automatic bit budget_host(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "sgl_segments", "sgl_bit_bucket", "sgl_metadata", "sgl_errors", "sgl_pi", "sgl_model": budget = 200000;
      "sgl_small_blocks": budget = 250000;
      "sgl_run_small_blocks": budget = 200000;
      "ctrl_reset_stages", "shutdown_stages", "sq_delete_stages", "sq_fetch_error_recreate": budget = 400000;
      "reset_instance": budget = 300000;
      "admin_data": budget = 300000;
      "cvs_ctrl_reset": budget = 600000;
      "stop_hard": budget = 400000;
      "stop_dsm": budget = 200000;
      default: return budget_sgl_held(name, budget);
    endcase
    return 1;
  endfunction

  task automatic run_test_host(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "sgl_segments": test_sgl_segments();
      "sgl_bit_bucket": test_sgl_bit_bucket();
      "sgl_metadata": test_sgl_metadata();
      "sgl_errors": test_sgl_errors();
      "sgl_small_blocks": test_sgl_small_blocks();
      "sgl_run_small_blocks": test_sgl_run_small_blocks();
      "sgl_pi": test_sgl_pi();
      "sgl_model": test_sgl_model();
      "sgl_behind_meta": test_sgl_behind_meta();
      "sgl_behind_data": test_sgl_behind_data();
      "sgl_behind_pieces": test_sgl_behind_pieces();
      "sgl_long_read": test_sgl_long_read(1024, 8);
      "sgl_long_read_16": test_sgl_long_read(2048, 16);
      "sgl_long_meta": test_sgl_long_read(1024, 1, 1);
      "sgl_long_uncorr": test_sgl_long_uncorr(1024, 8, 0, 1);
      "sgl_long_meta_uncorr": test_sgl_long_uncorr(1024, 1, 1, 0);
      "ctrl_reset_stages": test_ctrl_reset_stages();
      "shutdown_stages": test_shutdown_stages();
      "reset_instance": test_reset_instance();
      "sq_delete_stages": test_sq_delete_stages();
      "sq_fetch_error_recreate": test_sq_fetch_error_recreate();
      "admin_data": test_admin_data();
      "cvs_ctrl_reset": test_cvs_ctrl_reset();
      "stop_hard": test_stop_hard();
      "stop_dsm": test_stop_dsm();
      default: run_test_sgl_held(name, found);
    endcase
  endtask

  // Submit an SGL command and check that the model expects the given status
  task automatic sgl_submit(fxn_tb_cmd cmd, bit [14:0] status, bit ring = 1);
    /*verilator no_inline_task*/
    submit_expect(cmd, status, ring);
    env.note($sformatf("%s, PSDT %02b, %0d data descriptors, expecting %s", cmd.describe(), cmd.psdt,
                       sgl_descs.size(), status_name(status)));
  endtask

  // Write a range through one SGL shape and read it back through another
  task automatic sgl_write_read(int unsigned nsid, longint unsigned slba, int unsigned nlb,
                                int unsigned write_chunks[$], int unsigned read_chunks[$],
                                int unsigned per_segment = 16, bit [1:0] psdt = 2'b01,
                                int unsigned align = 4);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    cmd = make_sgl_io(1, OpWrite, nsid, slba, nlb, write_chunks, per_segment, psdt, 0, '{0}, 0, align);
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = make_sgl_io(1, OpRead, nsid, slba, nlb, read_chunks, per_segment, psdt, 0, '{0}, 0, align);
    sgl_submit(cmd, StSuccess);
    wait_idle();
  endtask

  task automatic test_sgl_segments();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 1, 0, 0, 0, 1024);

    env.note("one data block in SGL1");
    sgl_write_read(1, 16, 7, '{4096}, '{4096});
    sgl_write_read(1, 40, 0, '{512}, '{512});

    env.note("one last segment of eight data blocks");
    sgl_write_read(1, 64, 7, '{512}, '{1024});

    env.note("segments chained through Segment descriptors");
    sgl_write_read(1, 128, 63, '{1000, 36, 2060, 4}, '{4096, 12, 500}, 4);
    sgl_write_read(1, 256, 31, '{700}, '{64}, 3);

    env.note("data blocks that start and end inside 64-byte beats");
    sgl_write_read(1, 320, 15, '{100, 28, 300, 60, 4}, '{68, 196, 12}, 8, 2'b01, 4);

    env.note("data blocks of length zero in the lists");
    sgl_write_read(1, 400, 7, '{512, 0}, '{0, 1024}, 16);

    env.note("4 KiB blocks");
    sgl_write_read(2, 8, 3, '{3000, 5000, 1096}, '{16384});
    sgl_write_read(2, 20, 15, '{4100, 60}, '{8192, 1000, 92}, 5);

    env.note("SGL and PRP commands side by side");
    for (int i = 0; i < 8; i++) begin
      if (i % 2 == 0) cmd = make_sgl_io(1, i % 4 ? OpRead : OpWrite, 1, 512 + 8 * i, 7, '{200, 312}, 4);
      else cmd = make_io(1, i % 4 == 1 ? OpWrite : OpRead, 1, 512 + 8 * i, 7, 'h40);
      submit(cmd, i % 4 == 3);
    end
    wait_idle();
  endtask

  task automatic test_sgl_bit_bucket();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    env.preload_blocks(0, 0, 512);

    env.note("every third descriptor of a Read is a bit bucket");
    cmd = make_sgl_io(1, OpRead, 1, 0, 15, '{512, 300, 212}, 8, 2'b01, 3);
    sgl_submit(cmd, StSuccess);
    cmd = make_sgl_io(1, OpRead, 1, 32, 31, '{100, 1000, 60}, 4, 2'b01, 2);
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("bit buckets first and last");
    cmd = make_sgl_io(1, OpRead, 1, 64, 7, '{1024});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 1024));
    sgl_replace(cmd, 3, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 1024));
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("a Read that is all bit bucket");
    cmd = make_sgl_io(1, OpRead, 1, 80, 3, '{2048});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 2048));
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("one bit bucket in SGL1");
    cmd = make_sgl_io(1, OpRead, 1, 90, 0, '{512});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 512));
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("a Read with bit buckets beside Writes of the same blocks");
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) cmd = make_sgl_io(1, OpWrite, 1, 128 + 8 * i, 7, '{256, 768});
      else cmd = make_sgl_io(1, OpRead, 1, 128 + 8 * (i - 1), 7, '{128, 64, 320}, 4, 2'b01, 2);
      sgl_submit(cmd, StSuccess);
      wait_idle();
    end
  endtask

  task automatic test_sgl_metadata();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 1024);
    set_namespace(2, 1, 64, 0, 0, 256);
    set_namespace(3, 0, 16, 1, 0, 1024);

    env.note("separate metadata at a contiguous MPTR (PSDT 01b)");
    sgl_write_read(2, 0, 7, '{512, 100, 412}, '{4096}, 4, 2'b01);

    env.note("separate metadata behind its own SGL (PSDT 10b)");
    sgl_write_read(2, 16, 7, '{1024}, '{300, 724}, 4, 2'b10);
    cmd = make_sgl_io(1, OpWrite, 2, 32, 15, '{2048}, 4, 2'b10, 0, '{8, 24, 16, 4, 12});
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = make_sgl_io(1, OpRead, 2, 32, 15, '{1000, 3096}, 4, 2'b10, 0, '{40, 8, 80});
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("metadata lists over several segments");
    cmd = make_sgl_io(1, OpWrite, 2, 64, 31, '{4096}, 3, 2'b10, 0, '{8});
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = make_sgl_io(1, OpRead, 2, 64, 31, '{512}, 3, 2'b10, 0, '{16, 24});
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("4 KiB blocks with 64 bytes of metadata each way");
    cmd = make_sgl_io(1, OpWrite, 3, 4, 3, '{5000, 3192}, 4, 2'b10, 0, '{100, 28, 128});
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = make_sgl_io(1, OpRead, 3, 4, 3, '{16384}, 4, 2'b01);
    sgl_submit(cmd, StSuccess);
    cmd = make_sgl_io(1, OpRead, 3, 4, 3, '{1000, 500}, 4, 2'b10, 2, '{64});
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("extended blocks of 512 + 16 bytes over data blocks that split block and metadata");
    sgl_write_read(4, 0, 15, '{520, 8, 264}, '{528 * 4, 44, 16});
  endtask

  task automatic test_sgl_errors();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 1024);
    env.preload_blocks(0, 0, 512);
    env.preload_blocks(1, 0, 512);

    env.note("PSDT 11b");
    cmd = make_sgl_io(1, OpRead, 1, 0, 7, '{4096});
    cmd.psdt = 2'b11;
    sgl_submit(cmd, StInvalidField);
    wait_idle();

    env.note("SGL1 of a reserved type, a keyed data block and the offset subtype");
    cmd = make_sgl_io(1, OpRead, 1, 0, 7, '{4096});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(4'hF, cmd.prp1, 4096));
    sgl_submit(cmd, StSglType);
    cmd = make_sgl_io(1, OpWrite, 1, 8, 7, '{4096});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglKeyedDataBlock, cmd.prp1, 4096));
    sgl_submit(cmd, StSglType);
    cmd = make_sgl_io(1, OpRead, 1, 16, 7, '{4096});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, cmd.prp1, 4096, 4'h1));
    sgl_submit(cmd, StSglOffset);
    cmd = make_sgl_io(1, OpRead, 1, 24, 7, '{4096});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, cmd.prp1, 4096, 4'h2));
    sgl_submit(cmd, StSglType);
    wait_idle();

    env.note("a reserved descriptor type in the second segment");
    cmd = make_sgl_io(1, OpRead, 1, 32, 15, '{512}, 4);
    sgl_replace(cmd, 4, fxn_tb_sgl_pkg::sgl_pack(4'h7, 0, 512));
    sgl_submit(cmd, StSglType);
    wait_idle();

    env.note("a bit bucket in a Write");
    cmd = make_sgl_io(1, OpWrite, 1, 48, 7, '{1024});
    sgl_replace(cmd, 2, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 1024));
    sgl_submit(cmd, StSglType);
    wait_idle();

    env.note("a bit bucket in a Compare");
    cmd = make_sgl_io(1, OpCompare, 1, 56, 3, '{512});
    for (int unsigned b = 0; b <= cmd.nlb; b++) begin
      bytes_t image = env.media_block(0, cmd.slba + b);
      for (int unsigned i = 0; i < cmd.block_bytes; i++) env.host_write_byte(cmd.block_data_address(b, i), image[i]);
    end
    sgl_replace(cmd, 1, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 512));
    sgl_submit(cmd, StSglType);
    wait_idle();

    env.note("faults in descriptors past the end of the transfer are never reported");
    cmd = make_sgl_io(1, OpWrite, 1, 160, 7, '{512});
    cmd.nlb = 6;
    sgl_replace(cmd, 7, fxn_tb_sgl_pkg::sgl_pack(4'hF, 0, 0, 4'hF));
    sgl_submit(cmd, StSuccess);
    cmd = make_sgl_io(1, OpRead, 1, 160, 7, '{1024, 3072});
    cmd.nlb = 1;
    sgl_replace(cmd, 1, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglKeyedDataBlock, 0, 0));
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("a data list shorter than the transfer");
    cmd = make_sgl_io(1, OpRead, 1, 64, 7, '{1024});
    sgl_replace(cmd, 3, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock,
                                                 fxn_tb_sgl_pkg::sgl_address(sgl_descs[3]), 1020));
    sgl_submit(cmd, StDataSglLength);
    cmd = make_sgl_io(1, OpWrite, 1, 72, 0, '{512});
    sgl_replace(cmd, 0, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, cmd.prp1, 508));
    sgl_submit(cmd, StDataSglLength);
    wait_idle();

    env.note("a metadata list shorter than the transfer");
    cmd = make_sgl_io(1, OpWrite, 2, 0, 7, '{4096}, 16, 2'b10, 0, '{16});
    begin
      fxn_tb_sgl_pkg::sgl_desc_t link = env.read_sgl_desc(cmd.mptr);
      addr_t last = fxn_tb_sgl_pkg::sgl_address(link) + 16 * 3;
      fxn_tb_sgl_pkg::sgl_desc_t desc = env.read_sgl_desc(last);
      sgl_write_desc(last, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock,
                                                    fxn_tb_sgl_pkg::sgl_address(desc), 8));
    end
    sgl_submit(cmd, StMetaSglLength);
    wait_idle();

    env.note("a segment link that is not the last descriptor of its segment");
    cmd = make_sgl_io(1, OpRead, 1, 80, 15, '{512}, 5);
    sgl_replace(cmd, 1, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, sgl_segments[1], 5 * 16));
    sgl_submit(cmd, StSglCount);
    wait_idle();

    env.note("a last segment that links another segment");
    cmd = make_sgl_io(1, OpRead, 1, 96, 15, '{512}, 5);
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, sgl_segments[0], 5 * 16));
    sgl_submit(cmd, StSglSegment);
    wait_idle();

    env.note("segment links with a bad length or address");
    cmd = make_sgl_io(1, OpRead, 1, 112, 7, '{512});
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, sgl_segments[0], 8 * 16 + 8));
    sgl_submit(cmd, StSglSegment);
    cmd = make_sgl_io(1, OpWrite, 1, 120, 7, '{512});
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, sgl_segments[0], 0));
    sgl_submit(cmd, StSglSegment);
    cmd = make_sgl_io(1, OpRead, 1, 136, 7, '{512});
    for (int i = 7; i >= 0; i--) sgl_write_desc(sgl_segments[0] + 4 + 16 * i, sgl_descs[i]);
    sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, sgl_segments[0] + 4, 8 * 16));
    sgl_submit(cmd, StSglSegment);
    wait_idle();

    env.note("a last segment and a metadata SGL 8 bytes off a 16-byte boundary");
    cmd = make_sgl_io(1, OpRead, 1, 136, 7, '{64, 8, 440}, 8);
    begin
      addr_t moved = sgl_place(fxn_tb_sgl_pkg::SglDescBytes * sgl_descs.size() + 8, 16) + 8;
      foreach (sgl_descs[i]) sgl_write_desc(moved + fxn_tb_sgl_pkg::SglDescBytes * i, sgl_descs[i]);
      sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, moved,
                                                  32'(fxn_tb_sgl_pkg::SglDescBytes * sgl_descs.size())));
    end
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = make_sgl_io(1, OpRead, 2, 48, 7, '{4096}, 16, 2'b10);
    begin
      addr_t moved = sgl_place(fxn_tb_sgl_pkg::SglDescBytes + 8, 16) + 8;
      sgl_write_desc(moved, env.read_sgl_desc(cmd.mptr));
      cmd.mptr = moved;
    end
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("a segment reached through a Segment descriptor that ends in a data block");
    cmd = make_sgl_io(1, OpRead, 1, 144, 15, '{512}, 5);
    sgl_write_desc(sgl_segments[0] + 4 * 16, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock,
                                                                      sgl_place(512), 512));
    sgl_submit(cmd, StSglSegment);
    wait_idle();

    env.note("MPTR of a metadata SGL off an 8-byte boundary");
    cmd = make_sgl_io(1, OpRead, 2, 40, 7, '{4096}, 16, 2'b10);
    cmd.mptr += 4;
    sgl_submit(cmd, StInvalidField);
    wait_idle();

    // Fail every read of the descriptor's line until the command ends. A segment can share its
    // first line with the tail of the one before, and a piece that stops short of the descriptor
    // may read that line first and rightly ignore its error, so a one-shot error can be lost.
    env.note("host read errors on a segment and on the metadata descriptor");
    cmd = make_sgl_io(1, OpRead, 1, 128, 15, '{512}, 4);
    env.host_read_errors.push_back(make_range(sgl_segments[1], sgl_segments[1] + 16));
    sgl_submit(cmd, StDataTransfer);
    wait_idle();
    env.host_read_errors.delete();

    cmd = make_sgl_io(1, OpWrite, 2, 16, 7, '{4096}, 16, 2'b10, 0, '{16});
    env.host_read_errors.push_back(make_range(cmd.mptr, cmd.mptr + 16));
    sgl_submit(cmd, StDataTransfer);
    wait_idle();

    env.note("clean commands after the errors");
    env.host_read_errors.delete();
    sgl_write_read(1, 200, 7, '{1024}, '{512}, 4);
    sgl_write_read(2, 200, 7, '{1024}, '{512}, 4, 2'b10);
  endtask

  task automatic test_sgl_small_blocks();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();

    env.note("64 KiB Write of 8-byte data blocks at scattered addresses");
    cmd = make_sgl_io(1, OpWrite, 1, 256, 127, '{8}, 256, 2'b01, 0, '{0}, 0, 8);
    sgl_submit(cmd, StSuccess);
    wait_idle(120000);

    env.note("read back through PRPs and through an SGL of 4 KiB data blocks");
    cmd = make_io(1, OpRead, 1, 256, 127, 'h100);
    submit_expect(cmd, StSuccess);
    cmd = make_sgl_io(1, OpRead, 1, 256, 127, '{4096});
    sgl_submit(cmd, StSuccess);
    wait_idle(120000);

    env.note("64 KiB Read into 8-byte data blocks");
    cmd = make_sgl_io(1, OpRead, 1, 256, 127, '{8}, 256, 2'b01, 0, '{0}, 0, 8);
    sgl_submit(cmd, StSuccess);
    wait_idle(120000);
  endtask

  // One-block Write pieces of one command, with separate metadata at MPTR, go to the walker as
  // one run that asks for all its data before its metadata
  task automatic test_sgl_run_small_blocks();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup(0, 8);

    env.note("Write of 8 blocks in 8-byte data blocks, metadata at MPTR");
    cmd = make_sgl_io(1, OpWrite, 1, 0, 7, '{8}, 256, 2'b01, 0, '{0}, 0, 8);
    sgl_submit(cmd, StSuccess);
    wait_idle(60000);

    env.note("Write of 16 blocks in 64-byte data blocks, metadata at MPTR");
    cmd = make_sgl_io(1, OpWrite, 1, 8, 15, '{64}, 256, 2'b01, 0, '{0}, 0, 64);
    sgl_submit(cmd, StSuccess);
    wait_idle(60000);

    env.note("read both back through PRPs");
    cmd = make_io(1, OpRead, 1, 0, 23, 'h100);
    submit_expect(cmd, StSuccess);
    wait_idle(60000);
  endtask

  // Make an SGL command on a PI namespace with the Type 1 tag at SLBA
  function automatic fxn_tb_cmd sgl_pi_io(bit [7:0] opcode, int unsigned nsid, longint unsigned slba,
                                          int unsigned nlb, bit [3:0] prinfo, int unsigned chunks[$],
                                          bit [1:0] psdt = 2'b01, int unsigned bucket_every = 0);
    fxn_tb_cmd cmd = make_sgl_io(1, opcode, nsid, slba, nlb, chunks, 4, psdt, bucket_every, '{8, 40},
                                 prinfo);
    env.set_initial_ref(env.namespaces[nsid-1], cmd, 80'(slba));
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    return cmd;
  endfunction

  task automatic test_sgl_pi();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 1, 0, 1024);
    set_protection(1, 1);
    set_namespace(2, 0, 16, 0, 0, 1024);
    set_protection(2, 1);
    set_namespace(3, 1, 16, 1, 0, 256);
    set_protection(3, 1, 1);

    env.note("extended 512 + 8 with Type 1 PI, checked both ways");
    cmd = sgl_pi_io(OpWrite, 2, 16, 7, 4'b0111, '{260, 260, 100});
    env.host_valid_pi(cmd);
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = sgl_pi_io(OpRead, 2, 16, 7, 4'b0111, '{520, 4, 1000});
    sgl_submit(cmd, StSuccess);
    cmd = sgl_pi_io(OpRead, 2, 16, 7, 4'b0111, '{300, 220}, 2'b01, 2);
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("a wrong Guard on block 3 of an extended Write");
    env.preload_blocks(1, 32, 8);
    cmd = sgl_pi_io(OpWrite, 2, 32, 7, 4'b0111, '{1000, 64});
    env.host_valid_pi(cmd);
    env.host_set_pi(cmd, 3, 16'h5A3C, 80'(32 + 3), 1);
    sgl_submit(cmd, StGuardCheck);
    wait_idle();

    env.note("separate 16 bytes of metadata with Type 1 PI behind a metadata SGL");
    cmd = sgl_pi_io(OpWrite, 3, 8, 7, 4'b0111, '{2048, 2048}, 2'b10);
    env.host_valid_pi(cmd);
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = sgl_pi_io(OpRead, 3, 8, 7, 4'b0111, '{512}, 2'b10);
    sgl_submit(cmd, StSuccess);
    wait_idle();

    env.note("PRACT with 4 KiB + 16 B extended blocks and the 32b Guard");
    cmd = sgl_pi_io(OpWrite, 4, 4, 1, 4'b1000, '{100, 4000, 4092});
    sgl_submit(cmd, StSuccess);
    wait_idle();
    cmd = sgl_pi_io(OpRead, 4, 4, 1, 4'b1111, '{8192});
    sgl_submit(cmd, StSuccess);
    cmd = sgl_pi_io(OpRead, 4, 4, 1, 4'b0111, '{6000, 2224});
    sgl_submit(cmd, StSuccess);
    wait_idle();
  endtask

  // Port watches for stopped controllers and resets
  bit watch_sq_fetch;
  int unsigned late_sq_reads;
  bit watch_new_msix;
  bit watch_new_cqe;
  bit watch_quiet;
  bit msix_awvalid_before;
  int watch_faults;

  always @(posedge clk) begin
    if (rst_n && reset_checks) begin
      int cqid;
      int unsigned index;
      // Reads queued for the host port before the clear may still go, one per fetch buffer at most
      if (watch_sq_fetch && m_axi_arvalid && m_axi_arready && m_axi_arid < 16) begin
        late_sq_reads++;
        env.note($sformatf("SQ entry read at %0h issued after CC.EN cleared, %0d so far",
                           m_axi_araddr, late_sq_reads));
        if (late_sq_reads > 16 && watch_faults < 4) begin
          env.fail($sformatf("SQ entry read at %0h is read %0d after CC.EN cleared, past the 16 fetch buffers",
                             m_axi_araddr, late_sq_reads));
          watch_faults++;
        end
      end
      if (watch_new_msix && msix_awvalid && !msix_awvalid_before && watch_faults < 4) begin
        env.fail($sformatf("MSI-X message to %0h started after CC.EN cleared", msix_awaddr));
        watch_faults++;
      end
      if (watch_new_cqe && m_axi_awvalid && m_axi_awready && host.is_cq_address(m_axi_awaddr, cqid, index) &&
          watch_faults < 4) begin
        env.fail($sformatf("CQE write to CQ %0d entry %0d issued after CC.EN cleared", cqid, index));
        watch_faults++;
      end
      if (watch_quiet && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || msix_awvalid || msix_wvalid ||
                          med_req_valid || med_wr_tvalid) && watch_faults < 4) begin
        env.fail($sformatf("transfer started after CSTS.RDY cleared (ar %b aw %b w %b msix %b media %b %b)",
                           m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, msix_awvalid, med_req_valid,
                           med_wr_tvalid));
        watch_faults++;
      end
    end
    msix_awvalid_before <= msix_awvalid;
  end

  function automatic void clear_watches();
    watch_sq_fetch = 0;
    late_sq_reads = 0;
    watch_new_msix = 0;
    watch_new_cqe = 0;
    watch_quiet = 0;
  endfunction

  // Nothing outstanding on the host and media ports
  function automatic void expect_ports_idle(string when);
    int reads = 0;
    for (int i = 0; i < 64; i++) reads += host.read_addr[i].size();
    if (reads != 0 || host.write_addr.size() != 0 || host.response_addr.size() != 0)
      env.fail($sformatf("%s: %0d host reads, %0d writes and %0d write responses still outstanding", when, reads,
                         host.write_addr.size(), host.response_addr.size()));
    if (media.outstanding_count != 0 || media.write_order.size() != 0 || media.write_beat != 0)
      env.fail($sformatf("%s: %0d media requests outstanding, %0d writes waiting for data, %0d beats of one sent",
                         when, media.outstanding_count, media.write_order.size(), media.write_beat));
  endfunction

  // Every block of a Write holds its old or its new data, or that of another Write alive with it
  function automatic void expect_old_or_new(fxn_tb_cmd writes[$], string when);
    int wrong = 0;
    foreach (writes[w]) begin
      fxn_tb_cmd cmd = writes[w];
      if (!cmd.validated || cmd.opcode != OpWrite) continue;
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + b);
        bytes_t others[$];
        bit fits = env.same_bytes(now, cmd.write_image[b]) || env.same_bytes(now, cmd.old_image[b]);
        env.racing_images(cmd, cmd.slba + b, others);
        foreach (others[o]) if (env.same_bytes(now, others[o])) fits = 1;
        if (!fits && wrong < 4) begin
          env.fail($sformatf("%s: %s left block %0d holding neither old nor new data", when, cmd.describe(),
                             cmd.slba + b));
          wrong++;
        end
      end
    end
  endfunction

  // Wait for a CSTS value under a mask
  task automatic wait_csts(bit [31:0] expected, bit [31:0] mask, int polls = 3000, int gap = 20);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int count = 0;
    do begin
      lite_read(RegCsts, status);
      count++;
      if ((status & mask) != (expected & mask)) repeat (gap) @(posedge clk);
    end while ((status & mask) != (expected & mask) && count < polls);
    if ((status & mask) != (expected & mask))
      env.fail($sformatf("CSTS reads %08h, expected %08h under mask %08h", status, expected, mask));
  endtask

  // Make an admin command without data
  function automatic fxn_tb_cmd make_admin(bit [7:0] opcode);
    fxn_tb_cmd cmd = new();
    cmd.sqid = 0;
    cmd.opcode = opcode;
    cmd.nsid = 0;
    return cmd;
  endfunction

  // Fill every stage of the pipe: fetches in flight, decode, a held first fused command, Hard-limited
  // commands queued for admission, host and media transfers, completions parked on a full CQ and
  // CQEs whose messages are held by coalescing and by a mask
  task automatic fill_stages(ref fxn_tb_cmd commands[$]);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd second;
    set_tenant(0, 128);
    set_vector(2, 64'hFEE0_2000, 32'h102);
    set_vector(3, 64'hFEE0_3000, 32'h103, 1);
    set_namespace(1, 0, 0, 0, 0, 4096);
    set_rate(1, 1, 16, 16, 8192, 1 << 20);
    create_cq(2, 4, 2, 1);
    create_sq(2, 64, 2, 0);
    create_cq(3, 64, 3, 1);
    create_sq(3, 64, 3, 0);
    create_sq(4, 4, 3, 0);
    lite_write(FwVecCfg + 4 * 2, {15'b0, 1'b0, 8'd255, 8'd200});
    env.preload_blocks(0, 0, 1024);
    env.preload_blocks(1, 0, 1024);

    // Move SQ 4 to its last entry, so that a first fused command ends a fetch burst
    for (int i = 0; i < 3; i++) begin
      cmd = make_io(4, OpFlush, 1, 0, 0);
      submit(cmd, i == 2);
    end
    wait_idle();

    // Parked completions on CQ 2 and held messages on vectors 2 and 3
    env.cqs[2].hold = 1;
    for (int i = 0; i < 6; i++) begin
      cmd = make_io(2, OpRead, 1, 900 + i, 0);
      submit(cmd, i == 5);
      commands.push_back(cmd);
    end
    for (int i = 0; i < 3; i++) begin
      cmd = make_io(3, OpRead, 1, 920 + i, 0);
      submit(cmd, i == 2);
      commands.push_back(cmd);
    end

    // Hard-limited commands that wait in the tracker
    for (int i = 0; i < 6; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 2, 64 * i, 31);
      submit(cmd, i == 5);
      commands.push_back(cmd);
    end
    repeat (300) @(posedge clk);

    // Long transfers, and a first fused command that waits for the next fetch of its SQ
    env.host_read_latency = 1500;
    env.media_read_latency = 1200;
    for (int i = 0; i < 12; i++) begin
      cmd = make_io(1, i % 3 == 0 ? OpWrite : OpRead, 1, 16 * i, 15);
      submit(cmd, i == 11);
      commands.push_back(cmd);
    end
    cmd = make_io(4, OpCompare, 1, 700, 0);
    cmd.fuse = 2'b01;
    second = make_io(4, OpWrite, 1, 700, 0);
    second.fuse = 2'b10;
    submit(cmd, 0);
    submit(second, 1);
    commands.push_back(cmd);
    commands.push_back(second);
    repeat (env.host_read_latency + 200) @(posedge clk);
    env.note("fetch reads of the SQ 1 entries that follow go out now");
    for (int i = 0; i < 4; i++) begin
      cmd = make_io(1, OpRead, 1, 800 + i, 0);
      submit(cmd, i == 3);
      commands.push_back(cmd);
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic test_ctrl_reset_stages();
    /*verilator no_inline_task*/
    fxn_tb_cmd commands[$];
    fxn_tb_cmd writes[$];
    fxn_tb_cmd cmd;
    bit [31:0] status;
    basic_setup(0, 0, 0, 64);
    fill_stages(commands);
    foreach (commands[i]) begin
      commands[i].may_vanish = 1;
      if (commands[i].opcode == OpWrite) writes.push_back(commands[i]);
    end

    env.note("clear CC.EN with commands in every stage");
    lite_read(RegMsixPba, status);
    if (status[3:2] == 0) env.note("no PBA bit set before the reset on vectors 2 and 3");
    lite_write(RegCc, 32'h0046_0000);
    repeat (2) @(posedge clk);
    watch_sq_fetch = 1;
    watch_new_msix = 1;
    env.note("doorbell while CSTS.RDY is still set");
    cmd = make_io(1, OpRead, 1, 0, 0);
    submit(cmd, 1);
    cmd.may_vanish = 1;
    lite_expect(RegMsixPba, 0);
    repeat (env.host_write_latency + 100) @(posedge clk);
    watch_new_cqe = 1;
    env.discard_completions = 1;
    lite_expect(FwCtrlState, 2, 32'h3);
    expect_no_event(EvDbInvalidReg);

    env.note("wait for CSTS.RDY to clear");
    wait_csts(0, 1, 4000, 50);
    expect_event(EvCtrlStopped, 0, 20000);
    expect_event(EvCtrlCleared, 0, 20000);
    watch_quiet = 1;
    expect_ports_idle("CSTS.RDY clear");
    expect_old_or_new(writes, "controller reset");
    lite_expect(RegMsixPba, 0);
    lite_expect(FwCtrlState, 0, 32'h3);
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    repeat (500) @(posedge clk);
    clear_watches();

    env.note("enable again and ring the admin doorbell at once");
    env.host_read_latency = 60;
    env.media_read_latency = 200;
    env.discard_completions = 0;
    host_enable();
    lite_gap_max = 0;
    cmd = make_admin(8'h06);
    submit(cmd, 1);
    lite_gap_max = 3;
    wait_idle();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 4000;
    write_read(1, 1, 0, 7);
    write_read(1, 2, 0, 7);
  endtask

  task automatic test_shutdown_stages();
    /*verilator no_inline_task*/
    fxn_tb_cmd commands[$];
    fxn_tb_cmd cmd;
    bit [31:0] status;
    bytes_t buffers[int][$];
    basic_setup(0, 0, 0, 64);
    fill_stages(commands);

    // Every I/O command still running may be cut by the shutdown
    foreach (commands[i]) begin
      if (commands[i].done) continue;
      commands[i].allow(StAbortSqDeletion);
      if (commands[i].opcode == OpRead)
        for (int unsigned b = 0; b <= commands[i].nlb; b++) buffers[i].push_back(env.host_block(commands[i], b));
    end

    env.note("set CC.SHN with commands in every stage");
    lite_write(RegCc, 32'h0046_4001);
    lite_expect(RegCsts, 32'h5, 32'hD);
    repeat (3000) @(posedge clk);
    lite_read(RegCsts, status);
    if (status[3:2] != 2'b01)
      env.fail($sformatf("CSTS %08h with completions parked on a full CQ, expected SHST 01b", status));

    env.note("free the full CQ, then wait for shutdown complete");
    env.cqs[2].hold = 0;
    mask_vector(3, 0);
    lite_write(FwVecCfg + 4 * 2, {15'b0, 1'b0, 8'd0, 8'd0});
    wait_idle(200000);
    wait_csts(32'h9, 32'hD, 4000, 20);
    foreach (commands[i])
    if (!commands[i].done) env.fail($sformatf("%s has no CQE after shutdown", commands[i].describe()));
    foreach (buffers[i]) expect_untouched(commands[i], buffers[i]);
    foreach (commands[i]) if (commands[i].opcode == OpWrite) expect_untouched(commands[i], buffers[i]);
    env.note($sformatf("%0d commands aborted by the shutdown", env.status_count[StAbortSqDeletion]));

    env.note("doorbells after shutdown complete run normally and SHST stays 10b");
    env.host_read_latency = 60;
    env.media_read_latency = 200;
    write_read(1, 1, 0, 7);
    lite_expect(RegCsts, 32'h9, 32'hD);

    env.note("clear CC.SHN");
    lite_write(RegCc, 32'h0046_0001);
    lite_expect(RegCsts, 32'h1, 32'hD);
    write_read(1, 1, 8, 7);
  endtask

  // Offer an AXI-Lite read of VS in the cycle the reset is released
  task automatic release_with_read();
    /*verilator no_inline_task*/
    longint unsigned limit;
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
          env.fail($sformatf("first read after reset returned %08h response %0d", lite_rdata, lite_rresp));
        lite_rready = 0;
        break;
      end
    end
    if (env.cycle >= limit) env.fail("first read after reset was never answered");
    lite_busy = 0;
  endtask

  // Reset the instance alone, the backend running on
  // The reset falls just after a rising edge, as one launched from a clk flop does, so the caller
  // must stand at an edge, and instance_reset waits for one.
  task automatic reset_after_edge(int cycles);
    /*verilator no_inline_task*/
    #0.3 rst_n = 0;
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    foreach (env.msix_masked[v]) env.msix_masked[v] = 1;
    foreach (env.namespaces[n]) env.namespaces[n].valid = 0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic instance_reset(int cycles = 4);
    /*verilator no_inline_task*/
    do @(posedge clk); while (lite_busy);
    reset_after_edge(cycles);
  endtask

  // Wait for a read beat and a response offered together at an edge, then reset after it
  task automatic reset_on_offer();
    /*verilator no_inline_task*/
    longint unsigned limit = env.cycle + 30000;
    do @(posedge clk); while (env.cycle < limit && !(med_rd_tvalid && med_rsp_valid && !lite_busy));
    if (!(med_rd_tvalid && med_rsp_valid)) env.note("no cycle with a read beat and a response offered together");
    else env.note($sformatf("reset with read beat of tag %0d and response of tag %0d offered", med_rd_tid,
                            med_rsp_tag));
    while (lite_busy) @(posedge clk);
    reset_after_edge(4);
  endtask

  // Bring the namespaces of the traffic back after an instance reset
  task automatic setup_after_reset(int unsigned next_cid);
    /*verilator no_inline_task*/
    consumer_enable = 1;
    admin_serve = 1;
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.sqs[1].next_cid = next_cid;
  endtask

  task automatic test_reset_instance();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd writes[$];
    longint unsigned drain_end;
    if (!MediaDrainPort) env.fail("built without FXN_MEDIA_DRAIN, so the backend can't run on through an instance reset");
    basic_setup();
    set_namespace(1, 1, 8, 0, 0, 4096);
    env.preload_blocks(0, 0, 1024);
    env.preload_blocks(1, 0, 256);

    env.note("traffic, then an instance reset with a read beat and a response on offer");
    for (int i = 0; i < 30; i++) begin
      cmd = make_io(1, i % 3 == 0 ? OpWrite : OpRead, 1 + i % 2, 16 * i % 200, 15);
      submit(cmd, i % 5 == 4);
      if (cmd.opcode == OpWrite) writes.push_back(cmd);
    end
    consumer_enable = 0;
    admin_serve = 0;
    reset_on_offer();
    if (!media.rd_tvalid && !media.rsp_valid) env.note("the backend holds no offer across the reset");
    release_with_read();
    lite_expect(RegCsts, 0);

    env.note("the drain ends, then the blocks of cut-off writes are checked");
    wait (media.draining == 0 || env.cycle > 40000);
    if (media.draining) env.fail("the media drain did not end");
    expect_old_or_new(writes, "instance reset");

    env.note("normal operation after the reset");
    setup_after_reset(3000);
    write_read(1, 1, 0, 7);
    write_read(1, 2, 64, 7);

    env.note("a second reset with the acknowledge held back, commands waiting at its end");
    writes.delete();
    for (int i = 0; i < 12; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1 + i % 2, 8 * i, 7);
      submit(cmd, i % 4 == 3);
      if (cmd.opcode == OpWrite) writes.push_back(cmd);
    end
    repeat (400) @(posedge clk);
    env.media_drain_delay = 6000;
    env.media_drain_keep_reads = 1;
    instance_reset();
    release_with_read();
    setup_after_reset(3100);
    cmd = make_io(1, OpRead, 1, 0, 7);
    submit_expect(cmd, StSuccess);
    wait (!med_drain_req || env.cycle > 60000);
    drain_end = env.cycle;
    while (!med_req_valid && env.cycle < drain_end + 20) @(posedge clk);
    if (!med_req_valid) env.fail("no media request in the 20 cycles after the drain with a Read waiting");
    else env.note($sformatf("first media request %0d cycles after med_drain_req fell", env.cycle - drain_end));
    wait_idle();
    expect_old_or_new(writes, "held drain");

    env.note("a reset in the middle of a drain");
    env.media_drain_delay = 3000;
    env.media_drain_keep_reads = 0;
    for (int i = 0; i < 8; i++) begin
      cmd = make_io(1, OpWrite, 1 + i % 2, 8 * i, 7);
      submit(cmd, i % 4 == 3);
      writes.push_back(cmd);
    end
    repeat (300) @(posedge clk);
    instance_reset();
    release_with_read();
    wait (med_drain_req || env.cycle > 200000);
    repeat (100) @(posedge clk);
    instance_reset(6);
    release_with_read();
    env.media_drain_delay = 0;
    setup_after_reset(3200);
    wait (media.draining == 0 || env.cycle > 200000);
    expect_old_or_new(writes, "reset during a drain");
    write_read(1, 1, 100, 7);
  endtask

  // Start a queue operation without waiting for its end
  task automatic qcmd_start(int unsigned op, int unsigned qid);
    /*verilator no_inline_task*/
    lite_write(FwQcmdQid, qid);
    lite_write(FwQcmdOp, op);
  endtask

  // A command aborted for SQ deletion or a stop may have moved the blocks of the pieces it issued
  // before it was cut, which are a run from its first block. Every later block is untouched.
  function automatic void expect_untouched(fxn_tb_cmd cmd, bytes_t buffer[$]);
    int unsigned first_old = cmd.nlb + 1;
    if (!cmd.validated || cmd.status != StAbortSqDeletion) return;
    for (int unsigned b = 0; b <= cmd.nlb; b++) begin
      bit is_new = 0;
      if (cmd.opcode == OpWrite) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + b);
        bytes_t others[$];
        bit fits = env.same_bytes(now, cmd.old_image[b]);
        env.racing_images(cmd, cmd.slba + b, others);
        foreach (others[o]) if (env.same_bytes(now, others[o]) && !env.same_bytes(now, cmd.write_image[b])) fits = 1;
        if (!fits && env.same_bytes(now, cmd.write_image[b])) begin
          is_new = 1;
          fits = 1;
        end
        if (!fits || (is_new && first_old <= cmd.nlb)) begin
          env.fail($sformatf("%s ended with %s but wrote block %0d%s", cmd.describe(),
                             status_name(cmd.status), cmd.slba + b, fits ? " after an unwritten one" : ""));
          return;
        end
      end else if (cmd.opcode == OpRead) begin
        is_new = !env.same_bytes(env.host_block(cmd, b), buffer[b]);
        if (is_new && first_old <= cmd.nlb) begin
          env.fail($sformatf("%s ended with %s but wrote host block %0d after an unwritten one",
                             cmd.describe(), status_name(cmd.status), b));
          return;
        end
      end
      if (!is_new && first_old > cmd.nlb) first_old = b;
    end
  endfunction

  // Delete an SQ, then clear CC.EN, while a Hard byte limit of one 4 KiB piece in about a million
  // cycles holds commands of another SQ ahead of them. Neither may wait for tokens.
  task automatic test_stop_hard();
    /*verilator no_inline_task*/
    localparam longint unsigned StopBound = 64'd1 << 21;
    fxn_tb_cmd cmd;
    fxn_tb_cmd deleted[$];
    fxn_tb_cmd kept[$];
    longint unsigned start;
    basic_setup(1, 0, 0, 64);
    create_sq(2, 64, 1, 0);
    set_namespace(1, 1, 0, 0, 0, 4096);
    env.preload_blocks(0, 0, 1024);
    env.preload_blocks(1, 0, 2048);
    set_rate(0, 1, 16, 16, 4, 0);
    set_rate(1, 1, 16, 16, 4, 0);

    env.note("SQ 2 commands take the Hard namespace first, SQ 1 commands wait behind them");
    cmd = make_io(2, OpRead, 1, 0, 63);
    submit(cmd, 1);
    kept.push_back(cmd);
    cmd = make_io(2, OpWrite, 1, 100, 7);
    submit(cmd, 1);
    kept.push_back(cmd);
    repeat (800) @(posedge clk);
    cmd = make_io(1, OpWrite, 1, 200, 7);
    submit(cmd, 0);
    deleted.push_back(cmd);
    cmd = make_blocks(1, OpVerify, 1, 300, 255);
    submit(cmd, 0);
    deleted.push_back(cmd);
    cmd = make_io(1, OpRead, 1, 600, 15);
    submit(cmd, 1);
    deleted.push_back(cmd);
    cmd = make_io(2, OpRead, 1, 700, 7);
    submit(cmd, 1);
    kept.push_back(cmd);
    repeat (800) @(posedge clk);
    foreach (deleted[i]) begin
      deleted[i].allowed.delete();
      deleted[i].allow(StAbortSqDeletion);
    end

    env.note("delete SQ 1 while its commands wait for tokens behind SQ 2");
    start = env.cycle;
    qcmd_start(QopDeleteSq, 1);
    expect_event(EvSqDeleted, 1, int'(StopBound));
    env.note($sformatf("SQ 1 deleted %0d cycles after the delete was written", env.cycle - start));
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd1});
    env.sqs[1].exists = 0;
    foreach (deleted[i])
    if (!deleted[i].done) env.fail($sformatf("%s has no CQE after its SQ was deleted", deleted[i].describe()));
    foreach (kept[i])
    if (kept[i].done)
      env.fail($sformatf("%s completed although it waits for tokens", kept[i].describe()));

    env.note("clear CC.EN with a Verify of 2,048 blocks on a second Hard namespace, one piece issued");
    cmd = make_blocks(2, OpVerify, 2, 0, 2047);
    submit(cmd, 1);
    cmd.may_vanish = 1;
    foreach (kept[i]) kept[i].may_vanish = 1;
    repeat (800) @(posedge clk);
    env.discard_completions = 1;
    start = env.cycle;
    lite_write(RegCc, 32'h0046_0000);
    wait_csts(0, 1, 15000, 20);
    env.note($sformatf("CSTS.RDY cleared %0d cycles after CC.EN", env.cycle - start));
    if (env.cycle - start >= StopBound)
      env.fail($sformatf("CSTS.RDY cleared after %0d cycles, bound %0d", env.cycle - start, StopBound));
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;
    expect_event(EvCtrlStopped, 0, 20000);
    expect_event(EvCtrlCleared, 0, 20000);

    env.note("enable again without the limit");
    env.discard_completions = 0;
    lite_write(FwNamespace + 'h18, 0);
    lite_write(FwNamespace + 64 + 'h18, 0);
    host_enable();
    create_cq(1, 64, 1, 1);
    create_sq(1, 64, 1, 0);
    env.sqs[1].next_cid = 3000;
    write_read(1, 1, 900, 7);
    wait_idle();
  endtask

  // Delete the SQ of a deallocate of 256 ranges of 65,536 blocks once its first request is out.
  // It must stop sending, end with Command Aborted due to SQ Deletion and leave later ranges alone.
  task automatic test_stop_dsm();
    /*verilator no_inline_task*/
    localparam int unsigned RangeCount = 256;
    localparam longint unsigned RangeBlocks = 65536;
    fxn_tb_source_range ranges[$];
    fxn_tb_cmd cmd;
    int earlier;
    int sent;
    int at_delete;
    longint unsigned start;
    basic_setup();
    set_namespace(1, 0, 0, 0, 0, RangeCount * RangeBlocks);
    for (int r = 0; r < RangeCount; r++) begin
      env.preload_blocks(1, r * RangeBlocks, 1);
      ranges.push_back(cvs.source_range(r * RangeBlocks, RangeBlocks));
    end
    env.media_write_latency = 2000;
    earlier = cvs.media_requests.exists(MediaDeallocate) ? cvs.media_requests[MediaDeallocate] : 0;

    env.note("deallocate 256 ranges of 65,536 blocks, 2,000 cycles a request");
    cmd = make_dsm(1, 2, ranges);
    submit(cmd, 1);
    cmd.allowed.delete();
    cmd.allow(StAbortSqDeletion);
    start = env.cycle;
    do @(posedge clk);
    while ((cvs.media_requests.exists(MediaDeallocate) ? cvs.media_requests[MediaDeallocate] : 0) < earlier + 16
           && env.cycle < start + 50000);
    at_delete = cvs.media_requests[MediaDeallocate] - earlier;
    if (at_delete < 16) env.fail($sformatf("%0d deallocate requests reached the media, expected 16", at_delete));

    env.note("delete SQ 1 once 16 requests are out and the next waits for a spare tag");
    start = env.cycle;
    qcmd_start(QopDeleteSq, 1);
    expect_event(EvSqDeleted, 1, 100000);
    env.note($sformatf("SQ 1 deleted %0d cycles after the delete was written", env.cycle - start));
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd1});
    env.sqs[1].exists = 0;
    if (!cmd.done) env.fail($sformatf("%s has no CQE after its SQ was deleted", cmd.describe()));
    sent = cvs.media_requests[MediaDeallocate] - earlier;
    env.note($sformatf("%0d of %0d deallocate requests sent, %0d before the delete", sent, RangeCount,
                       at_delete));
    if (sent >= RangeCount) env.fail("the deallocate was not cut");
    for (int r = 0; r < RangeCount; r++) begin
      if (env.block_deallocated(1, r * RangeBlocks) != (r < sent)) begin
        env.fail($sformatf("range %0d is %s after %0d requests were sent", r,
                           (r < sent) ? "still allocated" : "deallocated", sent));
        break;
      end
    end
  endtask

  task automatic test_sq_delete_stages();
    /*verilator no_inline_task*/
    fxn_tb_cmd commands[$];
    fxn_tb_cmd cmd;
    bytes_t buffers[int][$];
    bit [31:0] status;
    basic_setup(0, 0, 0, 64);
    fill_stages(commands);
    foreach (commands[i]) begin
      if (commands[i].sqid != 1) continue;
      commands[i].allow(StAbortSqDeletion);
      if (commands[i].fuse == 2'b01) commands[i].allow(StMissingFused);
      commands[i].may_vanish = 1;
      if (commands[i].opcode == OpRead && !commands[i].done)
        for (int unsigned b = 0; b <= commands[i].nlb; b++) buffers[i].push_back(env.host_block(commands[i], b));
    end

    env.note("delete SQ 1 with commands in every stage");
    qcmd_start(QopDeleteSq, 1);
    lite_read(FwQcmdStatus, status);
    if (!status[31]) env.note("SQ deletion already ended");

    env.note("doorbell to the SQ being deleted");
    lite_write(RegDoorbell + 8, 3);
    expect_event(EvDbInvalidReg, 2);

    env.note("wait for the deletion");
    expect_event(EvSqDeleted, 1, 200000);
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd1});
    env.sqs[1].exists = 0;
    foreach (commands[i]) begin
      if (commands[i].sqid != 1) continue;
      if (!commands[i].done && commands[i].sq_position < env.sqs[1].head_count)
        env.fail($sformatf("%s was fetched but had no CQE when the deletion ended", commands[i].describe()));
      if (!commands[i].done) env.outstanding.delete(env.command_key(1, commands[i].cid));
    end
    foreach (buffers[i]) expect_untouched(commands[i], buffers[i]);
    foreach (commands[i]) if (commands[i].opcode == OpWrite) expect_untouched(commands[i], buffers[i]);
    env.note($sformatf("%0d commands aborted for the deletion", env.status_count[StAbortSqDeletion]));

    env.note("other queues run on");
    env.cqs[2].hold = 0;
    mask_vector(3, 0);
    env.host_read_latency = 60;
    env.media_read_latency = 200;
    wait_idle(200000);

    env.note("SQ 1 made again, smaller, and used from its first entry");
    create_sq(1, 16, 1, 0);
    env.sqs[1].next_cid = 5000;
    for (int i = 0; i < 20; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 8 * i, 7);
      submit(cmd, i % 5 == 4);
    end
    wait_idle();
  endtask

  task automatic test_sq_fetch_error_recreate();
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
    env.preload_blocks(0, 0, 512);

    env.note("commands of SQ 1 in flight, then a fetch read error on its next entries");
    for (int i = 0; i < 6; i++) io(cmd, 1, OpRead, 1, 8 * i, 7);
    repeat (100) @(posedge clk);
    env.host_read_errors.push_back(make_range(env.sqs[1].base + 64 * 6, env.sqs[1].base + 64 * 10));
    for (int i = 0; i < 4; i++) begin
      cmd = make_io(1, OpWrite, 1, 100 + i, 0);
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

    env.note("doorbells to the stopped SQ are taken and nothing is fetched");
    for (int i = 0; i < 3; i++) begin
      cmd = make_io(1, OpRead, 1, 200 + i, 0);
      submit(cmd, 1);
      cmd.allowed.delete();
      cmd.may_vanish = 1;
      broken.push_back(cmd);
    end
    expect_no_event(EvDbInvalidReg);
    expect_no_event(EvDbInvalidValue);
    wait_idle();
    repeat (1000) @(posedge clk);
    foreach (broken[i]) if (broken[i].done) env.fail($sformatf("%s completed from a stopped SQ", broken[i].describe()));

    env.note("delete the stopped SQ and make it again at another base and size");
    env.host_read_errors.delete();
    delete_sq(1);
    expect_event(EvSqDeleted, 1);
    foreach (broken[i]) env.outstanding.delete(env.command_key(1, broken[i].cid));
    create_sq(1, 32, 1, 0);
    env.sqs[1].next_cid = 6000;
    for (int i = 0; i < 40; i++) begin
      cmd = make_io(1, i % 2 ? OpRead : OpWrite, 1, 300 + 4 * i, 3);
      submit(cmd, i % 6 == 5 || i == 39);
    end
    wait_idle();
    write_read(2, 2, 100, 3);
  endtask

  // Admin data mailbox registers
  localparam int unsigned MboxMoveHost = FwBase + 'h0280;
  localparam int unsigned MboxMoveRam = FwBase + 'h0288;
  localparam int unsigned MboxMoveLen = FwBase + 'h028C;
  localparam int unsigned MboxMoveCtrl = FwBase + 'h0290;
  localparam int unsigned MboxMoveStatus = FwBase + 'h0294;
  localparam int unsigned MboxData = FwBase + 'h4000;
  localparam int unsigned MboxRamBytes = 8192;

  // Expected contents of the data RAM
  byte_t adm_ram[MboxRamBytes];
  bit adm_ram_known[MboxRamBytes];

  // Write bytes into the data RAM through ADM_DATA, with strobes on partial words
  task automatic adm_ram_write(int unsigned offset, bytes_t data);
    /*verilator no_inline_task*/
    int unsigned last = offset + data.size() - 1;
    for (int unsigned word = offset / 4; word <= last / 4; word++) begin
      bit [31:0] value = 0;
      bit [3:0] strobe = 0;
      for (int unsigned j = 0; j < 4; j++) begin
        int unsigned position = 4 * word + j;
        if (position < offset || position > last) continue;
        value[8*j+:8] = data[position-offset];
        strobe[j] = 1;
        adm_ram[position] = data[position-offset];
        adm_ram_known[position] = 1;
      end
      lite_write(MboxData + 4 * word, value, strobe);
    end
  endtask

  // Read the data RAM through ADM_DATA and compare the bytes that are known
  task automatic adm_ram_check(int unsigned offset, int unsigned length, string what);
    /*verilator no_inline_task*/
    int wrong = 0;
    for (int unsigned word = offset / 4; word <= (offset + length - 1) / 4; word++) begin
      bit [31:0] value;
      lite_read(MboxData + 4 * word, value);
      for (int unsigned j = 0; j < 4; j++) begin
        int unsigned position = 4 * word + j;
        if (position < offset || position >= offset + length || !adm_ram_known[position]) continue;
        if (value[8*j+:8] != adm_ram[position] && wrong < 4) begin
          env.fail($sformatf("%s: data RAM byte %0d reads %02h, expected %02h", what, position, value[8*j+:8],
                             adm_ram[position]));
          wrong++;
        end
      end
    end
  endtask

  // Random bytes
  function automatic bytes_t random_bytes(int unsigned length);
    bytes_t data = new[length];
    foreach (data[i]) data[i] = byte_t'($urandom);
    return data;
  endfunction

  // Start a move
  task automatic mbox_move_start(addr_t host, int unsigned ram, int unsigned length, bit to_host);
    /*verilator no_inline_task*/
    lite_write(MboxMoveHost, host[31:0]);
    lite_write(MboxMoveHost + 4, host[63:32]);
    lite_write(MboxMoveRam, ram);
    lite_write(MboxMoveLen, length);
    lite_write(MboxMoveCtrl, {31'b0, to_host});
  endtask

  // Wait for the move to end, check its result and clear the done bit
  task automatic mbox_move_wait(int unsigned expected, string what, int polls = 2000);
    /*verilator no_inline_task*/
    bit [31:0] status;
    int count = 0;
    do begin
      lite_read(MboxMoveStatus, status);
      count++;
    end while (!status[16] && count < polls);
    if (!status[16]) env.fail($sformatf("%s: move never ended, MOVE_STATUS %08h", what, status));
    else if (status[31]) env.fail($sformatf("%s: MOVE_STATUS %08h shows done and busy", what, status));
    if (status[2:0] != expected)
      env.fail($sformatf("%s: move result %0d, expected %0d", what, status[2:0], expected));
    lite_write(MboxMoveStatus, 32'h0001_0000);
    lite_expect(MboxMoveStatus, 0, 32'h8001_0000);
  endtask

  // Run one move and keep the expected RAM in step
  task automatic mbox_move(addr_t host, int unsigned ram, int unsigned length, bit to_host, int unsigned expected,
                         string what);
    /*verilator no_inline_task*/
    mbox_move_start(host, ram, length, to_host);
    mbox_move_wait(expected, what);
    if (expected == 0 && !to_host)
      for (int unsigned i = 0; i < length; i++) begin
        adm_ram[ram+i] = env.host_byte(host + i);
        adm_ram_known[ram+i] = 1;
      end
    if (expected == 1 && !to_host) for (int unsigned i = 0; i < length; i++) adm_ram_known[ram+i] = 0;
  endtask

  // Host bytes must equal the RAM bytes that a move sent
  function automatic void expect_host_copy(addr_t host, int unsigned ram, int unsigned length, string what);
    int wrong = 0;
    for (int unsigned i = 0; i < length; i++)
    if (env.host_byte(host + i) != adm_ram[ram+i] && wrong < 4) begin
      env.fail($sformatf("%s: host byte %0h is %02h, expected %02h from data RAM byte %0d", what, host + i,
                         env.host_byte(host + i), adm_ram[ram+i], ram + i));
      wrong++;
    end
  endfunction

  // Take the oldest admin command from the mailbox
  task automatic mbox_pop(output bit [31:0] sqe[16], output int unsigned slot);
    /*verilator no_inline_task*/
    bit [31:0] status;
    longint unsigned limit = env.cycle + 20000;
    do begin
      lite_read(FwAdmStatus, status);
      if (!status[31]) repeat (20) @(posedge clk);
    end while (!status[31] && env.cycle < limit);
    if (!status[31]) env.fail("no admin command reached the mailbox");
    for (int i = 0; i < 16; i++) lite_read(FwAdmSqe + 4 * i, sqe[i]);
    lite_write(FwAdmPop, 0);
    check_admin_sqe(sqe);
    slot = status[24:16];
  endtask

  task automatic mbox_post(int unsigned slot, bit [31:0] dw0, bit [14:0] status);
    /*verilator no_inline_task*/
    lite_write(FwAdmCplDw0, dw0);
    lite_write(FwAdmCplPost, {7'b0, 9'(slot), 1'b0, status});
  endtask

  // Submit an admin command with a host buffer and give its pages to the range checks
  task automatic admin_with_data(output fxn_tb_cmd cmd, input bit [7:0] opcode, input addr_t pages[$],
                                 input int unsigned first_offset, input int unsigned length,
                                 input bit to_host, input bit [14:0] status = StSuccess,
                                 input bit [31:0] dw0 = 0, input addr_t list = 0);
    /*verilator no_inline_task*/
    longint unsigned left = length;
    cmd = make_admin(opcode);
    cmd.prp1 = pages[0] + first_offset;
    cmd.prp2 = (list != 0) ? list : ((pages.size() > 1) ? pages[1] : 0);
    env.admin_status[opcode] = status;
    env.admin_dw0[opcode] = dw0;
    submit(cmd, 1);
    foreach (pages[i]) begin
      addr_t low = (i == 0) ? cmd.prp1 : pages[i];
      longint unsigned size = PageBytes - (low & (PageBytes - 1));
      if (size > left) size = left;
      if (to_host) env.allowed_writes.push_back(make_range(low, low + size, cmd.id));
      else env.allowed_reads.push_back(make_range(low, low + size, cmd.id));
      left -= size;
    end
    if (list != 0) env.allowed_reads.push_back(make_range(list, list + 8 * (pages.size() - 1), cmd.id));
  endtask

  task automatic test_admin_data();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    bit [31:0] sqe[16];
    int unsigned slot;
    addr_t pages[$];
    addr_t list;
    bytes_t data;
    bit [31:0] word;
    basic_setup();
    admin_serve = 0;
    lite_write(FwIrqMask, 4);

    env.note("Identify of 4 KiB to a PRP1 offset of 16 bytes and a PRP2 page");
    pages = '{env.alloc_pages(1), env.alloc_pages(1)};
    admin_with_data(cmd, 8'h06, pages, 'h10, 4096, 1, StSuccess, 32'h0000_1234);
    mbox_pop(sqe, slot);
    data = random_bytes(4096);
    adm_ram_write('h10, data);
    mbox_move_start(pages[0] + 'h10, 'h10, 4096 - 'h10, 1);
    repeat (50) @(posedge clk);
    lite_read(MboxMoveStatus, word);
    mbox_move_wait(0, "Identify first page");
    mbox_move_start(pages[1], 4096, 'h10, 1);
    mbox_post(slot, 32'h0000_1234, StSuccess);
    wait_idle();
    mbox_move_wait(0, "Identify second page");
    expect_host_copy(pages[0] + 'h10, 'h10, 4096 - 'h10, "Identify");
    expect_host_copy(pages[1], 4096, 'h10, "Identify");

    env.note("move done interrupt");
    mbox_move_start(pages[0] + 'h10, 'h10, 64, 1);
    env.allowed_writes.push_back(make_range(pages[0] + 'h10, pages[0] + 'h50));
    repeat (400) @(posedge clk);
    if (fw_irq !== 1'b1) env.fail("fw_irq low with a move done and IRQ_MASK bit 2 set");
    mbox_move_wait(0, "interrupt move");
    repeat (2) @(posedge clk);
    if (fw_irq !== 1'b0) env.fail("fw_irq high after the done bit was cleared");
    env.allowed_writes.delete();

    env.note("log page of 8 KiB through a PRP list that firmware reads through the data RAM");
    pages = '{env.alloc_pages(1), env.alloc_pages(1), env.alloc_pages(1)};
    list = env.alloc_pages(1) + 'h100;
    env.host_write_qword(list, pages[1]);
    env.host_write_qword(list + 8, pages[2]);
    admin_with_data(cmd, 8'h02, pages, 'h40, 8192, 1, StSuccess, 32'h0000_0002, list);
    mbox_pop(sqe, slot);
    mbox_move({sqe[9], sqe[8]}, 'h1000 + (sqe[8] & 63), 16, 0, 0, "PRP list");
    adm_ram_check('h1000 + (sqe[8] & 63), 16, "PRP list in the data RAM");
    data = random_bytes(8192);
    adm_ram_write(0, data);
    mbox_move(pages[0] + 'h40, 0, 4096 - 'h40, 1, 0, "log page first part");
    mbox_move(pages[1], 4096 - 'h40, 4096, 1, 0, "log page second part");
    mbox_move_start(pages[2], 8192 - 'h40, 'h40, 1);
    mbox_post(slot, 32'h0000_0002, StSuccess);
    wait_idle();
    mbox_move_wait(0, "log page last part");
    expect_host_copy(pages[0] + 'h40, 0, 4096 - 'h40, "log page");
    expect_host_copy(pages[1], 4096 - 'h40, 4096, "log page");
    expect_host_copy(pages[2], 8192 - 'h40, 'h40, "log page");

    env.note("firmware image download of 4 KiB from the host");
    pages = '{env.alloc_pages(1), env.alloc_pages(1)};
    for (int unsigned i = 0; i < 2 * PageBytes; i += 4) env.host_write_dword(pages[i/PageBytes] + i % PageBytes, $urandom);
    admin_with_data(cmd, 8'h11, pages, 'h20, 4096, 0);
    mbox_pop(sqe, slot);
    mbox_move_start(pages[0] + 'h20, 'h20, 4096 - 'h20, 0);
    lite_read(MboxData + 'h20, word);
    if (word != env.host_dword(pages[0] + 'h20))
      env.fail($sformatf("ADM_DATA read during a move returned %08h, expected the moved %08h", word,
                         env.host_dword(pages[0] + 'h20)));
    mbox_move_wait(0, "download first page");
    for (int unsigned i = 0; i < 4096 - 'h20; i++) begin
      adm_ram['h20+i] = env.host_byte(pages[0] + 'h20 + i);
      adm_ram_known['h20+i] = 1;
    end
    mbox_move(pages[1], 4096, 'h20, 0, 0, "download second page");
    adm_ram_check('h20, 4096, "downloaded image");
    mbox_post(slot, 0, StSuccess);
    wait_idle();

    env.note("byte strobes on ADM_DATA");
    lite_write(MboxData + 'h100, 32'hAABB_CCDD);
    lite_write(MboxData + 'h100, 32'h1122_3344, 4'b0101);
    lite_expect(MboxData + 'h100, 32'hAA22_CC44);

    env.note("moves that fail their checks touch nothing");
    mbox_move(pages[0], 0, 0, 1, 2, "zero length");
    mbox_move(pages[0], 8000, 500, 0, 2, "past the RAM end");
    mbox_move(pages[0] + 'h10, 'h11, 64, 1, 3, "offsets that differ in bits 5:0");
    mbox_move(pages[0] + 'h10, 'h11, 0, 0, 2, "zero length and differing offsets");
    env.allowed_writes.push_back(make_range(pages[0] + 'h40, pages[0] + 'h80));
    mbox_move(pages[0] + 'h40, 8192 - 'h40, 'h40, 1, 0, "last line of the RAM");
    expect_host_copy(pages[0] + 'h40, 8192 - 'h40, 'h40, "last line of the RAM");

    env.note("a second MOVE_CTRL while a move runs is ignored");
    env.allowed_writes.delete();
    pages = '{env.alloc_pages(1), env.alloc_pages(1)};
    env.allowed_reads.push_back(make_range(pages[0], pages[0] + 2 * PageBytes));
    mbox_move_start(pages[0], 0, 4096, 0);
    mbox_move_start(pages[1] + 'h800, 'h800, 64, 1);
    mbox_move_wait(0, "move with a second MOVE_CTRL behind it");
    for (int unsigned i = 0; i < 4096; i++) begin
      adm_ram[i] = env.host_byte(pages[0] + i);
      adm_ram_known[i] = 1;
    end
    adm_ram_check(0, 256, "first move");
    lite_read(MboxMoveStatus, word);
    if (word[31] || word[16]) env.fail($sformatf("MOVE_STATUS %08h after the ignored MOVE_CTRL", word));
    env.allowed_reads.delete();

    env.note("host error responses on moves in each direction");
    pages = '{env.alloc_pages(1)};
    admin_with_data(cmd, 8'h0D, pages, 0, 4096, 0, StDataTransfer);
    env.host_read_errors.push_back(make_range(pages[0] + 'h400, pages[0] + 'h440, -1, 1));
    mbox_pop(sqe, slot);
    mbox_move(pages[0], 0, 4096, 0, 1, "host to RAM with a read error");
    mbox_post(slot, 0, StDataTransfer);
    wait_idle();
    pages = '{env.alloc_pages(1)};
    admin_with_data(cmd, 8'h0A, pages, 0, 4096, 1, StDataTransfer, 32'h55);
    env.host_write_errors.push_back(make_range(pages[0] + 'h800, pages[0] + 'h840, -1, 1));
    mbox_pop(sqe, slot);
    adm_ram_write(0, random_bytes(64));
    mbox_move(pages[0], 0, 4096, 1, 1, "RAM to host with a write error");
    mbox_post(slot, 32'h55, StDataTransfer);
    wait_idle();
    env.host_read_errors.delete();
    env.host_write_errors.delete();

    env.note("I/O beside admin data moves");
    admin_serve = 1;
    write_read(1, 1, 0, 15);
  endtask

  // Two maps describe the same bytes in the same order
  function automatic bit same_map(fxn_tb_sgl_pkg::fxn_tb_sgl_map left, fxn_tb_sgl_pkg::fxn_tb_sgl_map right,
                                  longint unsigned length);
    for (longint unsigned offset = 0; offset < length; offset += 1 + $urandom_range(0, 60)) begin
      if (left.in_bucket(offset) != right.in_bucket(offset)) return 0;
      if (left.address_of(offset) != right.address_of(offset)) return 0;
    end
    return right.total == length;
  endfunction

  // Walk lists of random shapes and compare with what the builder laid out, then run a few
  task automatic test_sgl_model();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_namespace(2, 1, 16, 1, 0, 1024);
    env.note("walk 300 lists of random shapes");
    for (int i = 0; i < 300; i++) begin
      int unsigned nsid = $urandom_range(1, 3);
      int unsigned chunks[$];
      int unsigned meta_chunks[$];
      bit is_read = $urandom_range(0, 1);
      bit [1:0] psdt = $urandom_range(1, 2);
      fxn_tb_sgl_pkg::fxn_tb_sgl_map built;
      fxn_tb_sgl_pkg::fxn_tb_sgl_map built_meta;
      bit [14:0] status;
      repeat ($urandom_range(1, 3)) chunks.push_back($urandom_range(0, 3) == 0 ? $urandom_range(0, 16) : $urandom_range(1, 5000));
      if (chunks.sum() with (int'(item)) == 0) chunks.push_back(512);
      repeat ($urandom_range(1, 3)) meta_chunks.push_back($urandom_range(1, 40));
      cmd = make_sgl_io(1, is_read ? OpRead : OpWrite, nsid, 0, $urandom_range(0, 15), chunks, $urandom_range(2, 12),
                        psdt, is_read ? $urandom_range(0, 3) : 0, meta_chunks, 0, $urandom_range(0, 1) ? 4 : 1);
      built = cmd.data_sgl;
      built_meta = cmd.meta_sgl;
      cmd.data_length = longint'(cmd.nlb + 1) * (cmd.block_bytes + (cmd.extended ? cmd.md_bytes : 0));
      status = env.walk_sgl(cmd);
      if (status != StSuccess) env.fail($sformatf("list %0d: the walk ends with %s", i, status_name(status)));
      else if (!same_map(built, cmd.data_sgl, cmd.data_length))
        env.fail($sformatf("list %0d: the walk maps the data other than the builder laid it out", i));
      else if (built_meta != null &&
               !same_map(built_meta, cmd.meta_sgl, longint'(cmd.nlb + 1) * cmd.md_bytes))
        env.fail($sformatf("list %0d: the walk maps the metadata other than the builder laid it out", i));
    end
    env.note("run a Write and a Read through PRPs");
    write_read(1, 1, 0, 7);
  endtask

`include "fxn_tb_cvs_reset.svh"
