// Type 3 insertion, stop bound and MCL tests

  // Cycle budget of a test of this file
  function automatic bit budget_stop(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "pi_pract_type3": budget = 65000;
      "stop_reset_hard", "stop_shutdown_hard", "stop_delete_hard": budget = 1300000;
      "copy_mcl_limit": budget = 20000;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic run_test_stop(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "pi_pract_type3": test_pi_pract_type3();
      "stop_reset_hard": test_stop_at_hard_rate(0);
      "stop_shutdown_hard": test_stop_at_hard_rate(1);
      "stop_delete_hard": test_stop_delete_hard();
      "copy_mcl_limit": test_copy_mcl_limit();
      default: found = 0;
    endcase
  endtask

  // Compare each media block of a Write with PRACT set against the PI that the specification
  // gives for Type 3: a Guard over the data and the non-PI metadata, LBAT, and the initial
  // reference tag on every block
  function automatic void expect_type3_media(fxn_tb_cmd cmd);
    fxn_tb_namespace space = env.namespaces[cmd.ns_index];
    int unsigned pi = space.pi_bytes();
    bit [79:0] ref_tag = space.guard32 ? {cmd.cdw2[15:0], cmd.cdw3, cmd.cdw14} : 80'(cmd.cdw14);
    for (int unsigned b = 0; b <= cmd.nlb; b++) begin
      fxn_tb_pi_ref_pkg::pi_byte_q_t data;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
      fxn_tb_pi_ref_pkg::pi_fields_t fields;
      bytes_t expected;
      bytes_t seen = env.media_block(cmd.ns_index, cmd.slba + b);
      for (int unsigned i = 0; i < space.block_bytes(); i++) data.push_back(env.host_byte(cmd.block_data_address(b, i)));
      for (int unsigned i = 0; i < space.md_bytes; i++)
      meta.push_back((i < space.md_bytes - pi) ? env.host_byte(cmd.block_meta_address(b, i)) : 8'h00);
      fields.guard = fxn_tb_pi_ref_pkg::pi_guard(data, meta, space.guard32);
      fields.app_tag = cmd.cdw15[15:0];
      fields.ref_tag = ref_tag;
      fxn_tb_pi_ref_pkg::pi_pack(meta, fields, space.guard32);
      expected = new[space.block_bytes() + space.md_bytes];
      foreach (data[i]) expected[i] = data[i];
      foreach (meta[i]) expected[space.block_bytes()+i] = meta[i];
      if (!env.same_bytes(seen, expected)) begin
        env.fail($sformatf("%s: media block %0d does not hold the Type 3 PI of the specification",
                           cmd.describe(), cmd.slba + b));
        return;
      end
    end
  endfunction

  // Type 3 PI inserted with PRACT, then read back with and without PRACT
  task automatic test_pi_pract_type3();
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_protection(1, 3);
    set_namespace(2, 1, 16, 1, 0, 4096);
    set_protection(2, 3, 1);
    set_namespace(3, 0, 16, 0, 0, 4096);
    set_protection(3, 3);
    set_namespace(4, 1, 64, 1, 0, 4096);
    set_protection(4, 3, 1);
    for (int nsid = 2; nsid <= 5; nsid++) begin
      fxn_tb_namespace space = env.namespaces[nsid-1];
      $display("[%0d] Type 3 PRACT, %0d B blocks, %0d B metadata, %0d B PI, %s", env.cycle, space.block_bytes(),
               space.md_bytes, space.pi_bytes(), space.extended ? "extended" : "separate");

      // Insert with PRACT, the tag fixed for every block
      cmd = pi_io(OpWrite, nsid, 16, 3, 4'b1000, 16'h0F0F, 'h40);
      cmd.cdw14 = 32'h00C0_FFEE + nsid;
      if (space.guard32) begin
        cmd.cdw3 = 32'h0000_0123;
        cmd.cdw2 = 32'h0000_00AB;
      end
      submit_expect(cmd, StSuccess);
      wait_idle();
      expect_type3_media(cmd);

      // Read back with the checks, with and without PRACT
      cmd = pi_io(OpRead, nsid, 16, 3, 4'b0110, 16'h0F0F);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpRead, nsid, 16, 3, 4'b1110, 16'h0F0F, 'h100);
      submit_expect(cmd, StSuccess);
      cmd = pi_io(OpRead, nsid, 17, 1, 4'b0110, 16'h0F0E);
      submit_expect(cmd, StAppTagCheck);
      cmd = pi_io(OpRead, nsid, 16, 3, 4'b0111, 16'h0F0F);
      submit_expect(cmd, StInvalidPi);
      wait_idle();

      // Insert the Type 3 disable values, so a Read with another tag passes
      cmd = pi_io(OpWrite, nsid, 40, 2, 4'b1000, 16'hFFFF);
      cmd.cdw14 = 32'hFFFF_FFFF;
      if (space.guard32) begin
        cmd.cdw3 = 32'hFFFF_FFFF;
        cmd.cdw2 = 32'h0000_FFFF;
      end
      submit_expect(cmd, StSuccess);
      wait_idle();
      expect_type3_media(cmd);
      cmd = pi_io(OpRead, nsid, 40, 2, 4'b0110, 16'h1234);
      submit_expect(cmd, StSuccess);
      wait_idle();
    end
  endtask

  // Cycles within which a controller reset, a shutdown or an SQ delete must end
  localparam longint unsigned StopBound = 64'd1 << 20;

  // Count media requests by namespace, and note the first read of a watched range
  int stop_requests[NamespaceCount];
  int stop_watch_ns = -1;
  longint unsigned stop_watch_slba;
  longint unsigned stop_watch_cycle;

  always @(posedge clk) begin
    if (med_req_valid && med_req_ready) begin
      stop_requests[med_req_ns]++;
      if (stop_watch_ns == int'(med_req_ns) && med_req_op == 4'(MediaRead) && med_req_slba == stop_watch_slba &&
          stop_watch_cycle == 0)
        stop_watch_cycle = env.cycle;
    end
  end

  // Wait until a namespace has sent a number of media requests
  task automatic wait_requests(int unsigned ns, int count, int timeout = 60000);
    /*verilator no_inline_task*/
    longint unsigned limit = env.cycle + timeout;
    while (stop_requests[ns] < count && env.cycle < limit) @(posedge clk);
    if (stop_requests[ns] < count)
      env.fail($sformatf("namespace %0d sent %0d media requests in %0d cycles, %0d expected", ns + 1,
                         stop_requests[ns], timeout, count));
  endtask

  // Poll a register until a field reads a value or the stop bound has passed, and return the cycles
  task automatic wait_field(int unsigned address, bit [31:0] mask, bit [31:0] value, longint unsigned start,
                            output longint unsigned cycles, output bit met);
    /*verilator no_inline_task*/
    bit [31:0] word;
    met = 0;
    do begin
      lite_read(address, word);
      if ((word & mask) == value) met = 1;
      else repeat (64) @(posedge clk);
    end while (!met && env.cycle - start <= StopBound);
    cycles = env.cycle - start;
  endtask

  // Namespace 2 of 512-byte blocks and namespace 3 of 512 + 8 bytes with Type 1 PI, both in
  // granules of 8 blocks and Hard at 256 bytes per 1024 cycles, so after each 4 KiB piece the
  // bucket takes 16,384 cycles to climb from its debt back above zero
  task automatic stop_setup();
    /*verilator no_inline_task*/
    basic_setup();
    set_namespace(1, 0, 0, 0, 0, 64'd1 << 17);
    set_atomicity(1, 3, 0);
    set_namespace(2, 0, 8, 0, 0, 64'd1 << 13);
    set_atomicity(2, 3, 0);
    set_protection(2, 1);
    set_rate(1, 1, 16, 16, 256, 0);
    set_rate(2, 1, 16, 16, 256, 0);
    env.media_read_latency = 200;
    env.media_write_latency = 100;
  endtask

  // A 65,536-block Verify and a 4,096-block Write Zeroes with PRACT, each with a piece issued,
  // then CC.EN cleared or CC.SHN set
  task automatic test_stop_at_hard_rate(bit shutdown);
    /*verilator no_inline_task*/
    fxn_tb_cmd verify;
    fxn_tb_cmd zeroes;
    longint unsigned start;
    longint unsigned cycles;
    bit met;
    stop_setup();
    verify = make_blocks(1, OpVerify, 2, 0, 65535);
    submit_cvs(verify, StSuccess);
    zeroes = make_blocks(1, OpWriteZeroes, 3, 0, 4095, 0, 4'b1000);
    zero_tags(zeroes, 16'h1234, 0);
    submit_cvs(zeroes, StSuccess);
    wait_requests(1, 1);
    wait_requests(2, 1);
    repeat (200) @(posedge clk);
    $display("[%0d] Verify and Write Zeroes with PRACT have issued pieces (%0d and %0d media requests)", env.cycle,
             stop_requests[1], stop_requests[2]);

    // Each is cut at its next piece and ends with Command Aborted due to SQ Deletion
    verify.allowed = '{StAbortSqDeletion};
    zeroes.allowed = '{StAbortSqDeletion};
    start = env.cycle;
    if (shutdown) begin
      $display("[%0d] set CC.SHN", env.cycle);
      lite_write(RegCc, 32'h0046_4001);
      wait_field(RegCsts, 32'hC, 32'h8, start, cycles, met);
      $display("[%0d] CSTS.SHST %s 10b %0d cycles after the CC write, bound %0d", env.cycle, met ? "reached" : "did not reach",
               cycles, StopBound);
      if (!met) begin
        env.fail($sformatf("CSTS.SHST did not reach 10b within %0d cycles of CC.SHN", StopBound));
        finish_test();
      end
      if (!verify.done || !zeroes.done) env.fail("shutdown complete with a command still outstanding");
      lite_write(RegCc, 32'h0046_0001);
      lite_expect(RegCsts, 32'h1, 32'hD);
    end else begin
      $display("[%0d] clear CC.EN", env.cycle);
      verify.may_vanish = 1;
      zeroes.may_vanish = 1;
      consumer_enable = 0;
      env.discard_completions = 1;
      lite_write(RegCc, 32'h0046_0000);
      wait_field(RegCsts, 32'h1, 32'h0, start, cycles, met);
      $display("[%0d] CSTS.RDY %s %0d cycles after the CC write, bound %0d", env.cycle, met ? "cleared" : "still set",
               cycles, StopBound);
      if (!met) begin
        env.fail($sformatf("CSTS.RDY did not clear within %0d cycles of clearing CC.EN", StopBound));
        finish_test();
      end
      forget_outstanding();
      foreach (env.sqs[q]) env.sqs[q].exists = 0;
      foreach (env.cqs[q]) env.cqs[q].exists = 0;
      consumer_enable = 1;
      env.discard_completions = 0;
      set_vector(0, 64'hFEE0_0000, 32'h100);
      set_vector(1, 64'hFEE0_1000, 32'h101);
      host_enable();
      create_cq(1, 64, 1, 1);
      create_sq(1, 64, 1, 0);
      env.sqs[1].next_cid = 500;
    end

    // The namespaces take commands again
    set_rate(1, 0, 16, 16, 0, 0);
    write_read(1, 2, 100, 7);
  endtask

  // Delete an SQ whose Verify has issued a piece and whose Write waits behind another SQ's Read
  task automatic test_stop_delete_hard();
    /*verilator no_inline_task*/
    fxn_tb_cmd verify;
    fxn_tb_cmd read;
    fxn_tb_cmd write;
    bit [31:0] status;
    longint unsigned first_piece;
    longint unsigned start;
    longint unsigned cycles;
    bit met;
    stop_setup();
    create_sq(2, 64, 1, 0);
    verify = make_blocks(2, OpVerify, 2, 0, 65535);
    submit_cvs(verify, StSuccess);
    wait_requests(1, 1);
    first_piece = env.cycle;

    // The Read of SQ 1 and the Write of SQ 2 wait in namespace 2's queue, in that order
    read = make_io(1, OpRead, 2, 4096, 7);
    submit_expect(read, StSuccess);
    write = make_io(2, OpWrite, 2, 8192, 7);
    submit_expect(write, StSuccess);
    stop_watch_ns = 1;
    stop_watch_slba = 4096;
    repeat (300) @(posedge clk);
    $display("[%0d] Verify of SQ 2 issued its first piece at cycle %0d, delete SQ 2", env.cycle, first_piece);

    // The Verify is cut and the Write aborted, both with Command Aborted due to SQ Deletion
    verify.allowed = '{StAbortSqDeletion};
    write.allowed = '{StAbortSqDeletion};
    start = env.cycle;
    qcmd_start(QopDeleteSq, 2);
    wait_field(FwQcmdStatus, 32'h8000_0000, 32'h0, start, cycles, met);
    $display("[%0d] SQ delete %s %0d cycles after its start, bound %0d", env.cycle, met ? "ended" : "still running",
             cycles, StopBound);
    if (!met) begin
      env.fail($sformatf("SQ delete did not end within %0d cycles under a Hard limit", StopBound));
      finish_test();
    end
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'd2});
    wait_idle(40000);

    // With the requests of SQ 2 left uncharged, the Read is admitted once the bucket recovers
    // from the Verify's first piece, 16,384 cycles after it plus the tokens of 1,056 cycles
    if (stop_watch_cycle == 0) env.fail("the Read of SQ 1 sent no media request");
    else begin
      longint unsigned wait_cycles = stop_watch_cycle - first_piece;
      $display("[%0d] Read of SQ 1 reached the media %0d cycles after the Verify's first piece, at most %0d allowed",
               env.cycle, wait_cycles, 16384 + 1056 + 2000);
      if (wait_cycles > 16384 + 1056 + 2000)
        env.fail("the Read of SQ 1 waited as if pieces of the deleted SQ had been charged");
    end
  endtask

  // MCL holds at most 131,071 blocks, so a Copy of 131,072 blocks fails check L2
  task automatic test_copy_mcl_limit();
    /*verilator no_inline_task*/
    fxn_tb_source_range ranges[$];
    longint unsigned written[3] = '{131071, 131072, 32'hFFFF_FFFF};
    bit [31:0] word;
    fxn_tb_cmd cmd;
    basic_setup();
    set_namespace(1, 0, 0, 0, 0, 64'd1 << 20);
    foreach (written[i]) begin
      env.namespaces[1].mcl = written[i];
      write_namespace(1);
      lite_read(FwNamespace + 64 + 'h2C, word);
      $display("[%0d] MCL written %0d reads %0d", env.cycle, written[i], word);
      if (word != 131071) env.fail($sformatf("MCL written as %0d reads %0d, expected 131,071", written[i], word));
    end
    env.namespaces[1].mcl = 131071;

    // Three ranges of 65,535, 65,535 and 2 blocks
    source_ranges(ranges, 0, '{65535, 65535, 2});
    cmd = make_copy(1, 2, 600000, ranges);
    submit_cvs(cmd, StCmdSizeLimit);
    wait_idle(20000);
    $display("[%0d] Copy of 131,072 blocks ended with %s", env.cycle, cmd.done ? status_name(cmd.status) : "no CQE");
  endtask
