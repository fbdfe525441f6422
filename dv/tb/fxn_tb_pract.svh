// Write Zeroes and fused Writes that generate protection information

  // Watch the zero pieces of each tenant, which reach the write stream one at a time
  int zero_piece_tag[TenantCount];
  int zero_pieces_seen;
  bit watch_zero_pieces;

  function automatic bit zero_piece_request(int unsigned ns, longint unsigned slba, int unsigned nlb);
    foreach (env.outstanding[key]) begin
      fxn_tb_cmd cmd = env.outstanding[key];
      if (cmd.validated && cvs.generates_pi(cmd) && cmd.ns_index == ns && slba >= cmd.slba &&
          slba + nlb <= cmd.slba + cmd.nlb)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (watch_zero_pieces) begin
      if (med_wr_tvalid && med_wr_tready && med_wr_tlast)
        foreach (zero_piece_tag[t]) if (zero_piece_tag[t] == med_wr_tid) zero_piece_tag[t] = -1;
      if (med_req_valid && med_req_ready && med_req_op == 4'(MediaWrite) &&
          zero_piece_request(med_req_ns, med_req_slba, med_req_nlb)) begin
        automatic int tenant = env.namespaces[med_req_ns].tenant;
        if (zero_piece_tag[tenant] >= 0)
          env.fail($sformatf("zero piece of tenant %0d sent as tag %0d before the last beat of tag %0d", tenant,
                             med_req_tag, zero_piece_tag[tenant]));
        zero_piece_tag[tenant] = med_req_tag;
        zero_pieces_seen++;
      end
    end
  end

  // Give a command the tag fields of a generating Write: LBAT, and ILBRT for Types 2 and 3
  function automatic void zero_tags(fxn_tb_cmd cmd, bit [15:0] app_tag, bit [79:0] initial_ref);
    fxn_tb_namespace space = env.namespaces[cmd.nsid-1];
    cmd.cdw15 = {16'h0000, app_tag};
    if (space.pi_type == 1) env.set_initial_ref(space, cmd, 80'(cmd.slba));
    else env.set_initial_ref(space, cmd, initial_ref);
  endfunction

  // Read or Verify back the blocks of a generating Write Zeroes with every check the type allows
  task automatic zero_read_back(fxn_tb_cmd zeroes, bit pract, bit [15:0] mask = 16'hFFFF);
    /*verilator no_inline_task*/
    fxn_tb_namespace space = env.namespaces[zeroes.ns_index];
    bit [3:0] checks = (space.pi_type == 3) ? 4'b0110 : 4'b0111;
    bit [79:0] initial_ref = env.initial_ref_of(space, zeroes);
    fxn_tb_cmd cmd;

    // Read in parts of at most 32 blocks, each with the reference tag of its first block
    for (int unsigned first = 0; first <= zeroes.nlb; first += 32) begin
      int unsigned count = (zeroes.nlb + 1 - first > 32) ? 32 : zeroes.nlb + 1 - first;
      cmd = make_io(1, OpRead, zeroes.nsid, zeroes.slba + first, count - 1, 4 * $urandom_range(0, 1023), 0,
                    {pract, checks[2:0]});
      env.set_initial_ref(space, cmd, (space.pi_type == 2) ? initial_ref + 80'(first) : initial_ref);
      if (space.pi_type == 1) env.set_initial_ref(space, cmd, 80'(zeroes.slba + first));
      cmd.cdw15 = {mask, zeroes.cdw15[15:0] ^ ~mask};
      submit_expect(cmd, StSuccess);
    end
    cmd = make_blocks(1, OpVerify, zeroes.nsid, zeroes.slba, zeroes.nlb, 0, {1'b0, checks[2:0]});
    cmd.cdw2 = zeroes.cdw2;
    cmd.cdw3 = zeroes.cdw3;
    cmd.cdw14 = zeroes.cdw14;
    cmd.cdw15 = {16'hFFFF, zeroes.cdw15[15:0]};
    submit_cvs(cmd, StSuccess);
  endtask

  task automatic test_wz_pract();
    /*verilator no_inline_task*/
    // Formats: block size, metadata, extended, PI type, 32b Guard, granule shift
    int unsigned lba4k[6] = '{0, 0, 1, 1, 0, 1};
    int unsigned md[6] = '{8, 16, 16, 32, 64, 8};
    int unsigned extended[6] = '{0, 1, 0, 1, 0, 1};
    int unsigned pi_type[6] = '{1, 2, 3, 1, 2, 3};
    int unsigned guard32[6] = '{0, 0, 1, 1, 1, 0};
    int unsigned granule[6] = '{3, 3, 2, 5, 4, 2};
    fxn_tb_cmd cmd;
    foreach (zero_piece_tag[t]) zero_piece_tag[t] = -1;
    watch_zero_pieces = 1;
    basic_setup();
    env.media_write_latency = 120;
    foreach (md[f]) begin
      set_namespace(f + 1, lba4k[f], md[f], extended[f], 0, 4096);
      env.namespaces[f+1].granule_shift = granule[f];
      set_protection(f + 1, pi_type[f], guard32[f]);
      env.preload_blocks(f + 1, 0, 512);
    end

    foreach (md[f]) begin
      int unsigned nsid = f + 2;
      fxn_tb_namespace space = env.namespaces[f+1];
      bit [79:0] tag = {16'h00A5, 32'h1357_9BDF, 32'h0200_0000} + 80'(64 * f);
      env.note($sformatf("namespace %0d: %0d + %0d B %s, Type %0d, %0d B PI, granules of %0d blocks",
                         nsid, space.block_bytes(), md[f], extended[f] ? "extended" : "separate", pi_type[f],
                         space.pi_bytes(), 1 << granule[f]));

      env.note("Write Zeroes with PRACT across granule edges, then Read and Verify with every check");
      cmd = make_blocks(1, OpWriteZeroes, nsid, 5, 19, 0, 4'b1000);
      zero_tags(cmd, 16'h1234 + 16'(f), tag);
      submit_cvs(cmd, StSuccess);
      wait_idle();
      zero_read_back(cmd, 0);
      zero_read_back(cmd, 1, 16'hF0F0);
      wait_idle();

      env.note("Write Zeroes with PRACT, DEAC, FUA and LR, PRCHK and LBATM set and ignored");
      cmd = make_blocks(1, OpWriteZeroes, nsid, 40, 11, 1, 4'b1111);
      if (pi_type[f] == 3) cmd.prinfo = 4'b1110;
      zero_tags(cmd, 16'hBEEF, tag + 80'd40);
      cmd.cdw15[31:16] = 16'h0F0F;
      cmd.fua = 1;
      cmd.limited_retry = 1;
      submit_cvs(cmd, StSuccess);
      wait_idle();
      zero_read_back(cmd, 1);
      wait_idle();

      env.note("Write Zeroes without PRACT still leaves zero PI beside the generated blocks");
      cmd = make_blocks(1, OpWriteZeroes, nsid, 24, 7);
      submit_cvs(cmd, StSuccess);
      wait_idle();
      cmd = make_io(1, OpRead, nsid, 20, 11);
      submit_expect(cmd, StSuccess);
      wait_idle();
    end

    env.note("a long Write Zeroes with PRACT in 64 KiB pieces inside granules of 32 blocks of 4 KiB");
    cmd = make_blocks(1, OpWriteZeroes, 5, 70, 90, 0, 4'b1000);
    zero_tags(cmd, 16'h7777, 0);
    submit_cvs(cmd, StSuccess);
    wait_idle();
    zero_read_back(cmd, 0);
    wait_idle();

    env.note("a write fault on the second piece of a Write Zeroes with PRACT");
    env.arm_media_fault(1, 300 + 9, MediaWriteFault, MediaWrite);
    cmd = make_blocks(1, OpWriteZeroes, 2, 300, 23, 0, 4'b1000);
    zero_tags(cmd, 16'h4444, 0);
    submit_cvs(cmd, StWriteFault);
    wait_idle();

    // Each block holds its old data or the generated zero block
    for (int unsigned b = 0; b <= cmd.nlb; b++) begin
      bytes_t now = env.media_block(1, cmd.slba + b);
      if (!env.same_bytes(now, cvs.zero_image(cmd, b)) && !env.same_bytes(now, cmd.old_image[b]))
        env.fail($sformatf("failed Write Zeroes left block %0d holding neither old nor zero data", cmd.slba + b));
    end
    env.note($sformatf("%0d zero pieces seen, each tenant's one at a time on the write stream", zero_pieces_seen));
    if (zero_pieces_seen == 0) env.fail("no zero piece reached the media");
  endtask

  // Fused pairs whose Write has PRACT set on a namespace whose metadata is exactly the Type 1 PI
  task automatic test_caw_write_pract();
    /*verilator no_inline_task*/
    fxn_tb_cmd first;
    fxn_tb_cmd second;
    fxn_tb_cmd cmd;
    int matched = 0;
    basic_setup(0, 0, 0, 128);
    create_sq(2, 64, 1, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 3, 7, 0, 0, 0, 7);
    set_protection(1, 1);
    set_namespace(2, 1, 8, 1, 0, 4096);
    set_atomicity(2, 2, 3, 0, 0, 0, 3);
    set_protection(2, 1);
    env.preload_pi_blocks(1, 0, 256);
    env.preload_pi_blocks(2, 0, 256);
    env.host_ready_percent = 85;
    env.media_ready_percent = 85;

    for (int round = 0; round < 24; round++) begin
      int unsigned nsid = 2 + round % 2;
      int unsigned most = (nsid == 2) ? 7 : 3;
      int unsigned nlb = $urandom_range(0, most);
      longint unsigned slba = 16 * (round / 2) + $urandom_range(0, 3);
      bit matching = $urandom_range(0, 3) != 0;
      bit [3:0] compare_checks = {1'b0, 3'($urandom_range(0, 7))};

      // The Compare checks the media PI with its own PRCHK, the Write generates PI from its fields
      first = matching ? compare_media(1, nsid, slba, nlb) : make_io(1, OpCompare, nsid, slba, nlb);
      first.fuse = 2'b01;
      first.prinfo = compare_checks;
      first.cdw14 = 32'(slba);
      first.cdw15 = {16'hFFFF, 16'h5A3C};
      if (matching && round % 5 == 4) flip_byte(first, nlb, 17);
      second = make_io(1, OpWrite, nsid, slba, nlb, 4 * $urandom_range(0, 1023), 0, 4'b1000);
      second.fuse = 2'b10;
      second.cdw14 = 32'(slba);
      second.cdw15 = {16'hFFFF, 16'h6000 + 16'(round)};
      submit(first, 0);
      submit(second, 1);
      if (second.md_bytes != 0 || first.md_bytes != env.namespaces[nsid-1].md_bytes)
        env.fail("the model moves metadata for the generating Write or none for the Compare");
      env.note($sformatf("round %0d: pair on namespace %0d, LBA %0d to %0d, %s, Compare PRCHK %03b", round, nsid,
                         slba, slba + nlb, first.allows(StSuccess) ? "matching" : "miscomparing",
                         compare_checks[2:0]));
      if (round % 3 == 2) begin
        cmd = make_io(2, OpWrite, nsid, 200 + 8 * round, 3, 0, 0, 4'b1000);
        env.set_initial_ref(env.namespaces[nsid-1], cmd, 80'(200 + 8 * round));
        cmd.cdw15 = {16'hFFFF, 16'h5A3C};
        submit(cmd);
      end
      wait_idle();
      if (second.status == StSuccess) begin
        matched++;
        cmd = make_io(1, OpRead, nsid, slba, nlb, 0, 0, 4'b0111);
        cmd.cdw14 = 32'(slba);
        cmd.cdw15 = {16'hFFFF, second.cdw15[15:0]};
        submit_expect(cmd, StSuccess);
        wait_idle();
      end
    end
    env.note($sformatf("%0d of 24 pairs wrote", matched));
    if (matched == 0 || matched == 24) env.fail("the pairs did not both match and miscompare");
  endtask
