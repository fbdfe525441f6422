// SGL lists that step back a line, and long lists in one piece

  // Namespace 2: 512-byte blocks, 8 bytes of separate metadata, Type 1, granules of 16 blocks
  task automatic walk_setup();
    /*verilator no_inline_task*/
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_protection(1, 1);
    set_atomicity(1, 4, 0);
    env.preload_pi_blocks(1, 0, 256);
    env.check_host_access = 1;
  endtask

  // Read on namespace 2 whose list starts at line + 1 byte 38h of a page and goes on at byte 38h
  // of the line before, so that the walker holds lines line + 1 and line + 2 when it needs the
  // next descriptor. With data_list set the list is the data SGL, reached from a Segment in
  // SGL1, and the metadata sits at MPTR. Otherwise it is the metadata SGL at MPTR and SGL1 is one
  // Data Block. The segment holds Data Blocks of the lengths in parts.
  function automatic fxn_tb_cmd read_behind(longint unsigned slba, int unsigned nlb, int unsigned line,
                                            int unsigned parts[$], bit data_list);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[1];
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    fxn_tb_sgl_pkg::sgl_desc_t data[$];
    addr_t page = env.alloc_pages(1);
    addr_t segment = page + 64 * line + 'h38;
    addr_t head = segment + 64;
    longint unsigned data_length = longint'(nlb + 1) * space.block_bytes();
    longint unsigned meta_length = longint'(nlb + 1) * space.md_bytes;
    cmd.sqid = 1;
    cmd.opcode = OpRead;
    cmd.nsid = 2;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = space.md_bytes;
    cmd.extended = 0;
    cmd.psdt = data_list ? 2'b01 : 2'b10;

    // Fill the page, so that no line of it reads as zero
    for (int unsigned offset = 0; offset < PageBytes; offset += 4) env.host_write_dword(page + offset, $urandom);

    // Segment behind the line of its Last Segment descriptor
    sgl_cut(data_list ? data_length : meta_length, parts, 0, 8, descs);
    foreach (descs[i]) sgl_write_desc(segment + fxn_tb_sgl_pkg::SglDescBytes * i, descs[i]);
    sgl_write_desc(head, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglLastSegment, segment,
                                                  32'(fxn_tb_sgl_pkg::SglDescBytes * descs.size())));
    if (data_list) begin
      sgl_set_first(cmd, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglSegment, head, fxn_tb_sgl_pkg::SglDescBytes));
      cmd.mptr = sgl_place(meta_length, 8);
      for (longint unsigned i = 0; i < meta_length; i++) env.host_write_byte(cmd.mptr + i, byte_t'($urandom));
    end else begin
      sgl_cut(data_length, '{32'(data_length)}, 0, 8, data);
      sgl_set_first(cmd, data[0]);
      cmd.mptr = head;
    end
    env.note($sformatf("%s list at %0h, its segment of %0d Data Blocks at %0h", data_list ? "data" : "metadata",
                       head, descs.size(), segment));
    return cmd;
  endfunction

  // One shape at line 0 of its page, as found, then at other lines
  task automatic walk_behind_rounds(longint unsigned slba, int unsigned nlb, int unsigned parts[$],
                                    bit data_list);
    /*verilator no_inline_task*/
    for (int round = 0; round < 4; round++) begin
      int unsigned line = (round == 0) ? 0 : $urandom_range(1, 62);
      fxn_tb_cmd cmd = read_behind(slba + 32 * round, nlb, line, parts, data_list);
      submit_expect(cmd, StSuccess);
      wait_idle(10000);
    end
  endtask

  task automatic test_sgl_behind_meta();
    /*verilator no_inline_task*/
    walk_setup();
    env.note("one-block Reads, MPTR a Last Segment one line after its Data Block of 8 bytes");
    walk_behind_rounds(0, 0, '{8}, 0);
  endtask

  task automatic test_sgl_behind_data();
    /*verilator no_inline_task*/
    walk_setup();
    env.note("one-block Reads, SGL1 a Segment whose Last Segment points to the line before");
    walk_behind_rounds(0, 0, '{512}, 1);
  endtask

  task automatic test_sgl_behind_pieces();
    /*verilator no_inline_task*/
    walk_setup();
    env.note("14-block Reads of two pieces, MPTR a Last Segment one line after its two Data Blocks");
    walk_behind_rounds(5, 13, '{88, 24}, 0);
  endtask

  // Data Blocks of length bytes, each at a random byte offset of a 64-byte line of its own,
  // chained in segments of 255 Data Blocks and a link
  function automatic fxn_tb_sgl_pkg::sgl_desc_t long_sgl(int unsigned count, int unsigned length);
    /*verilator no_inline_task*/
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    addr_t lines = env.alloc_pages((64 * count + PageBytes - 1) / PageBytes);
    for (int unsigned i = 0; i < count; i++) begin
      addr_t address = lines + 64 * i + $urandom_range(0, 64 - length);
      for (int unsigned b = 0; b < length; b++) env.host_write_byte(address + b, byte_t'($urandom));
      descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, length));
    end
    return sgl_chain(descs, 256);
  endfunction

  // Read of one piece whose data list, or with meta set whose metadata list, is such a chain
  function automatic fxn_tb_cmd long_sgl_read(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                                              int unsigned count, int unsigned length, bit meta = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    cmd.sqid = sqid;
    cmd.opcode = OpRead;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = count * length / (meta ? space.md_bytes : space.block_bytes()) - 1;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = space.md_bytes;
    cmd.extended = 0;
    cmd.psdt = meta ? 2'b10 : 2'b01;
    if (meta) begin
      fxn_tb_sgl_pkg::sgl_desc_t data[$];
      sgl_cut(longint'(cmd.nlb + 1) * cmd.block_bytes, '{(cmd.nlb + 1) * cmd.block_bytes}, 0, 8, data);
      sgl_set_first(cmd, data[0]);
      cmd.mptr = sgl_place(fxn_tb_sgl_pkg::SglDescBytes, 16);
      sgl_write_desc(cmd.mptr, long_sgl(count, length));
    end else sgl_set_first(cmd, long_sgl(count, length));
    env.note($sformatf("%s SGL of %0d Data Blocks of %0d bytes in %0d segments for %s", meta ? "metadata" : "data",
                       count, length, sgl_segments.size(), cmd.describe()));
    return cmd;
  endfunction

  // Wait for a command, and fail it when it does not complete in time
  task automatic wait_done(fxn_tb_cmd cmd, longint unsigned since, int limit, string what);
    /*verilator no_inline_task*/
    while (!cmd.done && env.cycle < since + limit) @(posedge clk);
    if (cmd.done) env.note($sformatf("%s completed %0d cycles after its doorbell", what, cmd.done_cycle - since));
    else env.fail($sformatf("%s did not complete within %0d cycles of its doorbell", what, limit));
  endtask

  // A one-piece SGL Read of count Data Blocks, and a one-block PRP Read of tenant 1 3,000 cycles
  // later. Namespace 1 has granules of 16 blocks and namespace 3 of 128, both of tenant 0, and
  // namespace 2 is tenant 1's, all of 512-byte blocks. With meta set the long list is the
  // metadata SGL of 8 bytes a block on namespace 3.
  task automatic test_sgl_long_read(int unsigned count, int unsigned length, bit meta = 0);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd other;
    longint unsigned rung;
    int unsigned nsid = (meta || count * length > 8192) ? 3 : 1;
    basic_setup();
    set_atomicity(0, 4, 0);
    set_namespace(2, 0, meta ? 8 : 0, 0, 0, 4096);
    set_atomicity(2, 7, 0);
    set_tenant(1, 16);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_cq(2, 64, 1, 1);
    create_sq(2, 64, 2, 1);
    for (int n = 0; n < 3; n++) env.preload_blocks(n, 0, 256);

    env.note("a one-piece Read of 512 Data Blocks of 8 bytes alone");
    cmd = long_sgl_read(1, 1, 128, 512, 8);
    submit_expect(cmd, StSuccess);
    wait_done(cmd, env.cycle, 30000, "the Read of 512 Data Blocks");
    wait_idle(1000);

    env.note($sformatf("a one-piece Read of %0d Data Blocks of %0d bytes, then tenant 1's one-block Read 3,000 cycles later",
                       count, length));
    cmd = long_sgl_read(1, nsid, 0, count, length, meta);
    submit_expect(cmd, StSuccess);
    rung = env.cycle;
    repeat (3000) @(posedge clk);
    other = make_io(2, OpRead, 2, $urandom_range(0, 255), 0);
    submit_expect(other, StSuccess);
    wait_done(other, env.cycle, 20000, "tenant 1's one-block Read");
    wait_done(cmd, rung, 40000, $sformatf("the Read of %0d Data Blocks", count));
  endtask

  // The same long Read with an uncorrectable block early in the piece, so that host-out drains the
  // piece while the walker is still answering it. The model allows only Unrecovered Read Error.
  task automatic test_sgl_long_uncorr(int unsigned count, int unsigned length, bit meta,
                                      int unsigned bad_block);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    fxn_tb_cmd other;
    longint unsigned rung;
    int unsigned nsid = (meta || count * length > 8192) ? 3 : 1;
    basic_setup();
    set_atomicity(0, 4, 0);
    set_namespace(2, 0, meta ? 8 : 0, 0, 0, 4096);
    set_atomicity(2, 7, 0);
    set_tenant(1, 16);
    set_namespace(1, 0, 0, 0, 1, 4096);
    create_cq(2, 64, 1, 1);
    create_sq(2, 64, 2, 1);
    for (int n = 0; n < 3; n++) env.preload_blocks(n, 0, 256);

    env.note($sformatf("a one-piece Read of %0d Data Blocks of %0d bytes with block %0d uncorrectable, then tenant 1's one-block Read 3,000 cycles later",
                       count, length, bad_block));
    env.media_uncorr[env.block_key(nsid - 1, bad_block)] = 1;
    cmd = long_sgl_read(1, nsid, 0, count, length, meta);
    submit_expect(cmd, StUnrecoveredRead);
    rung = env.cycle;
    repeat (3000) @(posedge clk);
    other = make_io(2, OpRead, 2, $urandom_range(0, 255), 0);
    submit_expect(other, StSuccess);
    wait_done(other, env.cycle, 20000, "tenant 1's one-block Read");
    wait_done(cmd, rung, 40000, $sformatf("the Read of %0d Data Blocks", count));
    wait_idle(1000);

    env.note("the same Read again with no uncorrectable block");
    env.media_uncorr.delete();
    cmd = long_sgl_read(1, nsid, 0, count, length, meta);
    submit_expect(cmd, StSuccess);
    wait_done(cmd, env.cycle, 40000, $sformatf("the Read of %0d Data Blocks", count));
  endtask
