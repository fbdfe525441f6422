// SGL lists held by the walker across failures, deletion, resets and slot reuse

  // Cycle budget of a test of this file
  function automatic bit budget_sgl_held(input string name, output longint unsigned budget);
    budget = 0;
    case (name)
      "sgl_fail_queued": budget = 260000;
      "sgl_delete_held": budget = 100000;
      "sgl_reset_held": budget = 140000;
      "sgl_slot_churn": budget = 345000;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic run_test_sgl_held(input string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "sgl_fail_queued": test_sgl_fail_queued();
      "sgl_delete_held": test_sgl_delete_held();
      "sgl_reset_held": test_sgl_reset_held();
      "sgl_slot_churn": test_sgl_slot_churn();
      default: found = 0;
    endcase
  endtask

  localparam int unsigned HeldSlotCount = 512;
  localparam int unsigned HeldSegmentStride = 512;
  localparam int unsigned HeldRegionSegments = 7;

  // Shape of a command's lists and the host places of their segments
  // Segment addresses left by an earlier command are used again in order, and the builder adds
  // the places of any further segments that it needs.
  class fxn_tb_held_layout;
    int unsigned blocks;
    int unsigned meta_blocks;
    int unsigned per_segment;
    int unsigned bucket_every;
    longint unsigned short_bytes;
    longint unsigned meta_short_bytes;
    addr_t segments[$];
    addr_t meta_segments[$];
    addr_t meta_pointer;

    function new(int unsigned blocks, int unsigned per_segment, int unsigned meta_blocks = 1);
      this.blocks = blocks;
      this.per_segment = per_segment;
      this.meta_blocks = meta_blocks;
    endfunction

    // The same shape at the same places, for the next command of a slot
    function fxn_tb_held_layout again();
      fxn_tb_held_layout copy = new(blocks, per_segment, meta_blocks);
      copy.bucket_every = bucket_every;
      copy.segments = segments;
      copy.meta_segments = meta_segments;
      copy.meta_pointer = meta_pointer;
      return copy;
    endfunction
  endclass

  // Cut length bytes into count Data Blocks of random lengths, each in a filled buffer of its
  // own, with every bucket_every-th one a Bit Bucket
  function automatic void held_blocks(longint unsigned length, int unsigned count, int unsigned bucket_every,
                                      ref fxn_tb_sgl_pkg::sgl_desc_t descs[$]);
    /*verilator no_inline_task*/
    bit cut[longint unsigned];
    longint unsigned edges[$];
    longint unsigned start = 0;
    int unsigned aligns[4] = '{1, 4, 8, 64};
    if (count > length) count = int'(length);
    if (count == 0) count = 1;
    while (cut.num() < count - 1) cut[$urandom_range(1, int'(length - 1))] = 1;
    foreach (cut[position]) edges.push_back(position);
    edges.push_back(length);
    foreach (edges[i]) begin
      longint unsigned size = edges[i] - start;
      if (bucket_every != 0 && i % bucket_every == bucket_every - 1) begin
        descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 32'(size)));
      end else begin
        addr_t address = sgl_place(size, aligns[$urandom_range(0, 3)]);
        for (longint unsigned b = 0; b < size; b++) env.host_write_byte(address + b, byte_t'($urandom));
        descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, 32'(size)));
      end
      start = edges[i];
    end
  endfunction

  // Write a list into the segments of the layout and return the descriptor that starts it
  // Each segment holds at most per_segment descriptors, its link included. A list of one
  // descriptor has no segment.
  function automatic fxn_tb_sgl_pkg::sgl_desc_t held_chain(fxn_tb_sgl_pkg::sgl_desc_t descs[$],
                                                           fxn_tb_held_layout layout, bit meta);
    /*verilator no_inline_task*/
    int unsigned groups[$];
    int unsigned left = descs.size();
    int unsigned first = 0;
    addr_t segments[$] = meta ? layout.meta_segments : layout.segments;
    if (descs.size() == 1) return descs[0];

    // Size the segments and place those that no earlier list left
    while (left > layout.per_segment) begin
      groups.push_back(layout.per_segment - 1);
      left -= layout.per_segment - 1;
    end
    groups.push_back(left);
    for (int g = segments.size(); g < groups.size(); g++)
    segments.push_back(sgl_place(fxn_tb_sgl_pkg::SglDescBytes * (groups[g] + 1), 16));
    if (meta) layout.meta_segments = segments;
    else layout.segments = segments;

    // Fill them, each ending with its link
    foreach (groups[g]) begin
      for (int unsigned i = 0; i < groups[g]; i++)
      sgl_write_desc(segments[g] + fxn_tb_sgl_pkg::SglDescBytes * i, descs[first+i]);
      first += groups[g];
      if (g + 1 < groups.size()) begin
        int unsigned next_entries = groups[g+1] + ((g + 2 < groups.size()) ? 1 : 0);
        sgl_write_desc(segments[g] + fxn_tb_sgl_pkg::SglDescBytes * groups[g],
                       fxn_tb_sgl_pkg::sgl_pack((g + 2 == groups.size()) ? fxn_tb_sgl_pkg::SglLastSegment :
                                                    fxn_tb_sgl_pkg::SglSegment, segments[g+1],
                                                32'(fxn_tb_sgl_pkg::SglDescBytes * next_entries)));
      end
    end
    return fxn_tb_sgl_pkg::sgl_pack((groups.size() == 1) ? fxn_tb_sgl_pkg::SglLastSegment : fxn_tb_sgl_pkg::SglSegment,
                                    segments[0],
                                    32'(fxn_tb_sgl_pkg::SglDescBytes * (groups[0] + ((groups.size() > 1) ? 1 : 0))));
  endfunction

  // Make a Read or Write whose data list, and with PSDT 10b metadata list, take the shape and
  // places of the layout, and leave the places used in it
  function automatic fxn_tb_cmd held_io(int unsigned sqid, bit [7:0] opcode, int unsigned nsid,
                                        longint unsigned slba, int unsigned nlb, bit [1:0] psdt,
                                        fxn_tb_held_layout layout);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    longint unsigned length;
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.psdt = psdt;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = env.host_md_bytes(space, cmd);
    cmd.extended = space.extended;
    length = longint'(nlb + 1) * (cmd.block_bytes + (cmd.extended ? cmd.md_bytes : 0));

    // Data list
    held_blocks(length - layout.short_bytes, layout.blocks, (opcode == OpRead) ? layout.bucket_every : 0, descs);
    sgl_set_first(cmd, held_chain(descs, layout, 0));
    cmd.data_sgl = sgl_map_of(descs);

    // Metadata, contiguous or behind its own list
    if (cmd.md_bytes > 0 && !cmd.extended) begin
      longint unsigned meta_length = longint'(nlb + 1) * cmd.md_bytes;
      if (psdt == 2'b10) begin
        descs.delete();
        held_blocks(meta_length - layout.meta_short_bytes, layout.meta_blocks, 0, descs);
        if (layout.meta_pointer == 0) layout.meta_pointer = sgl_place(fxn_tb_sgl_pkg::SglDescBytes, 16);
        cmd.mptr = layout.meta_pointer;
        sgl_write_desc(cmd.mptr, held_chain(descs, layout, 1));
        cmd.meta_sgl = sgl_map_of(descs);
      end else begin
        cmd.mptr = sgl_place(meta_length, 8);
        for (longint unsigned i = 0; i < meta_length; i++) env.host_write_byte(cmd.mptr + i, byte_t'($urandom));
      end
    end
    return cmd;
  endfunction

  // Host address of Data Block or Bit Bucket number index of a list, following its links from
  // first, or 0 when that entry is first itself or the list is shorter
  function automatic addr_t held_entry(fxn_tb_sgl_pkg::sgl_desc_t first, int unsigned index);
    /*verilator no_inline_task*/
    fxn_tb_sgl_pkg::sgl_desc_t desc = first;
    int unsigned count = 0;
    while (fxn_tb_sgl_pkg::sgl_kind(desc) inside {fxn_tb_sgl_pkg::SglSegment, fxn_tb_sgl_pkg::SglLastSegment}) begin
      addr_t segment = fxn_tb_sgl_pkg::sgl_address(desc);
      int unsigned entries = fxn_tb_sgl_pkg::sgl_length(desc) / fxn_tb_sgl_pkg::SglDescBytes;
      bit linked = 0;
      for (int unsigned i = 0; i < entries; i++) begin
        addr_t where = segment + fxn_tb_sgl_pkg::SglDescBytes * i;
        desc = env.read_sgl_desc(where);
        if (i + 1 == entries &&
            fxn_tb_sgl_pkg::sgl_kind(desc) inside {fxn_tb_sgl_pkg::SglSegment, fxn_tb_sgl_pkg::SglLastSegment}) begin
          linked = 1;
          break;
        end
        if (count == index) return where;
        count++;
      end
      if (!linked) return 0;
    end
    return 0;
  endfunction

  // Piece of a command, counted from 1, that holds the first byte of entry index of its data
  // list, or of its metadata list with meta set
  function automatic int unsigned held_piece(fxn_tb_cmd cmd, int unsigned index, bit meta);
    /*verilator no_inline_task*/
    fxn_tb_sgl_pkg::sgl_desc_t first = meta ? env.read_sgl_desc(cmd.mptr) : {cmd.prp2, cmd.prp1};
    longint unsigned offset = 0;
    for (int unsigned i = 0; i < index; i++)
    offset += fxn_tb_sgl_pkg::sgl_length(env.read_sgl_desc(held_entry(first, i)));
    return ((offset / (meta ? cmd.md_bytes : cmd.block_bytes)) >> env.namespaces[cmd.nsid-1].granule_shift) + 1;
  endfunction

  // Run one admin command and return the command slot that the mailbox gave it
  task automatic slot_probe(output int unsigned slot);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = make_admin(8'h18);
    int unsigned seen = admin_slots.size();
    longint unsigned limit = env.cycle + 20000;
    submit(cmd, 1);
    while (!cmd.done && env.cycle < limit) @(posedge clk);
    if (!cmd.done || admin_slots.size() <= seen) begin
      env.fail("the admin command of a slot probe was not served");
      slot = 0;
      return;
    end
    slot = admin_slots[seen];
  endtask

  // Take count command slots with Flushes of NSID 0, which decode ends with Invalid Namespace
  // before they reach the walker
  task automatic slot_turn(int unsigned sqid, int unsigned count);
    /*verilator no_inline_task*/
    fxn_tb_cmd fillers[$];
    longint unsigned limit;
    for (int unsigned i = 0; i < count; i++) begin
      fxn_tb_cmd cmd = make_io(sqid, OpFlush, 0, 0, 0);
      submit_expect(cmd, StInvalidNamespace, i % 8 == 7 || i + 1 == count);
      fillers.push_back(cmd);
    end
    limit = env.cycle + 50000;
    foreach (fillers[i]) while (!fillers[i].done && env.cycle < limit) @(posedge clk);
  endtask

  // Take slots until the next command that SQ sqid fetches gets the given slot
  // Slots are given out in turn, as admin probes show, so the count holds only while no other SQ
  // fetches. It is a way to reach a slot again, and no check depends on it.
  task automatic slot_align(int unsigned sqid, int unsigned slot);
    /*verilator no_inline_task*/
    int unsigned probe;
    int unsigned count;
    slot_probe(probe);
    count = (slot + 2 * HeldSlotCount - probe - 1) % HeldSlotCount;
    env.note($sformatf("the admin probe took slot %0d, so %0d Flushes of NSID 0 lead up to slot %0d", probe, count,
                       slot));
    slot_turn(sqid, count);
  endtask

  // Create an SQ and ring the commands placed in it with the first AXI-Lite write after
  // QCMD_STATUS shows the creation done
  task automatic create_sq_ring(int unsigned qid, int unsigned cqid, fxn_tb_cmd commands[$]);
    /*verilator no_inline_task*/
    fxn_tb_sq sq = env.sqs[qid];
    addr_t base = env.alloc_pages(1);
    bit [31:0] status;
    int polls = 0;
    int gap = lite_gap_max;
    sq.base = base;
    sq.entries = 64;
    sq.tail = 0;
    sq.head = 0;
    sq.submitted = 0;
    sq.head_count = 0;
    sq.tail_rung = 0;
    sq.cq = cqid;
    sq.tenant = 0;
    sq.prio = 0;
    foreach (commands[i]) submit(commands[i], 0);

    lite_write(FwQcmdQid, qid);
    lite_write(FwQcmdSize, 63);
    lite_write(FwQcmdBase, base[31:0]);
    lite_write(FwQcmdBase + 4, base[63:32]);
    lite_write(FwQcmdAttr, {24'b0, 8'(cqid)});
    lite_write(FwQcmdOp, QopCreateSq);
    lite_gap_max = 0;
    do begin
      lite_read(FwQcmdStatus, status);
      polls++;
    end while (status[31] && polls < 2000);
    sq.exists = 1;
    ring_sq(qid);
    lite_gap_max = gap;
    env.note($sformatf("SQ %0d created at cycle %0d and rung with %0d commands at once", qid, env.cycle,
                       commands.size()));
    if (status[31] || status[3:0] != QstDone || status[10:8] != QopCreateSq)
      env.fail($sformatf("creation of SQ %0d: QCMD_STATUS %08h", qid, status));
    expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopCreateSq), 8'(qid)});
  endtask

  // Wait for commands to complete, without waiting for others
  task automatic held_wait(fxn_tb_cmd commands[$], int limit, string what);
    /*verilator no_inline_task*/
    longint unsigned end_cycle = env.cycle + limit;
    foreach (commands[i]) while (!commands[i].done && env.cycle < end_cycle) @(posedge clk);
    foreach (commands[i])
    if (!commands[i].done) env.fail($sformatf("%s: %s never completed", what, commands[i].describe()));
  endtask

  // Namespaces 1 and 3 of 512-byte blocks in granules of 8, so that pieces hold 4 KiB, and
  // namespaces 2 and 4 of 512-byte blocks with 8 bytes of separate metadata in granules of 16,
  // all of tenant 0
  task automatic held_setup();
    /*verilator no_inline_task*/
    basic_setup();
    set_atomicity(0, 3, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 4, 0);
    set_namespace(2, 0, 0, 0, 0, 4096);
    set_atomicity(2, 3, 0);
    set_namespace(3, 0, 8, 0, 0, 4096);
    set_atomicity(3, 4, 0);
    env.preload_blocks(0, 0, 3072);
    env.preload_blocks(1, 0, 1024);
    env.check_host_access = 1;
  endtask

  // Hold the pieces of the four namespaces to 4 KiB of data each 1,024 cycles, a Hard limit, so
  // that a command's pieces are admitted one at a time while its list is held between them
  task automatic held_rate(bit on);
    /*verilator no_inline_task*/
    for (int unsigned index = 0; index < 4; index++) begin
      if (on) set_rate(index, 1, 16, 16, 4096, 0);
      else lite_write(FwNamespace + 64 * index + 'h18, 0);
    end
  endtask

  // Descriptor reads at the host port, by first address and line count
  addr_t held_read_address[$];
  int unsigned held_read_lines[$];
  always @(posedge clk)
    if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid >= 20 && m_axi_arid <= 23) begin
      held_read_address.push_back(m_axi_araddr);
      held_read_lines.push_back(m_axi_arlen + 1);
    end

  // Descriptor reads from number mark on that took the line of address
  function automatic int unsigned held_reads_of(addr_t address, int unsigned mark);
    addr_t line = address & ~addr_t'(63);
    int unsigned count = 0;
    for (int unsigned i = mark; i < held_read_address.size(); i++)
    if (held_read_address[i] <= line && line < held_read_address[i] + 64 * held_read_lines[i]) count++;
    return count;
  endfunction

  // Segments of a list of count descriptors, at most per_segment of them a segment
  function automatic int unsigned held_segment_count(int unsigned count, int unsigned per_segment);
    int unsigned segments = 1;
    if (count <= 1) return 0;
    while (count > per_segment) begin
      count -= per_segment - 1;
      segments++;
    end
    return segments;
  endfunction

  function automatic string held_text(fxn_tb_cmd cmd, fxn_tb_held_layout layout);
    string text = $sformatf("%s, %0d data descriptors in %0d segments", cmd.describe(), layout.blocks,
                            held_segment_count(layout.blocks, layout.per_segment));
    if (cmd.psdt == 2'b10)
      text = {text, $sformatf(", %0d metadata descriptors in %0d segments", layout.meta_blocks,
                              held_segment_count(layout.meta_blocks, layout.per_segment))};
    return text;
  endfunction

  // Commands of both tenants beside a failing one, each of several pieces
  task automatic fail_beside(int unsigned round, ref fxn_tb_cmd beside[$]);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd;
    cmd = make_sgl_io(1, OpWrite, 1, 1024 + 64 * round, 31, '{512, 1536}, 5);
    submit_expect(cmd, StSuccess, 0);
    beside.push_back(cmd);
    cmd = make_sgl_io(1, OpRead, 1, 2048 + 64 * round, 23, '{1000, 24}, 4, 2'b01, 3);
    submit_expect(cmd, StSuccess, 0);
    beside.push_back(cmd);
    cmd = make_io(2, OpRead, 5, 64 * round, 15);
    submit_expect(cmd, StSuccess, 0);
    beside.push_back(cmd);
    cmd = make_sgl_io(2, OpWrite, 5, 2048 + 64 * round, 23, '{600}, 6);
    submit_expect(cmd, StSuccess, 0);
    beside.push_back(cmd);
  endtask

  // Run a failing command of several pieces beside commands of both tenants, and tell how often
  // the line of its first segment and the line at failing were read
  task automatic fail_round(int unsigned round, fxn_tb_cmd failing, fxn_tb_held_layout layout, addr_t failing_line,
                            bit [14:0] status, string what);
    /*verilator no_inline_task*/
    fxn_tb_cmd beside[$];
    fxn_tb_cmd all[$];
    int unsigned mark = held_read_address.size();
    addr_t first_line = (failing.psdt == 2'b10) ? layout.meta_segments[0] : layout.segments[0];
    env.note($sformatf("%s: %s, expecting %s", what, held_text(failing, layout), status_name(status)));
    submit_expect(failing, status, 0);
    fail_beside(round, beside);
    ring_sq(1);
    ring_sq(2);
    all = beside;
    all.push_back(failing);
    held_wait(all, 40000, what);
    env.host_read_errors.delete();
    env.note($sformatf("%s: %s after %0d cycles, reads of the first segment line %0d%s", what,
                       status_name(failing.status), failing.done_cycle - failing.submit_cycle,
                       held_reads_of(first_line, mark),
                       (failing_line == 0) ? "" : $sformatf(", of the failing line %0d",
                                                            held_reads_of(failing_line, mark))));
  endtask

  // Failures in a later piece of a list, with the next piece of the list likely waiting behind it
  task automatic test_sgl_fail_queued();
    /*verilator no_inline_task*/
    fxn_tb_held_layout layout;
    fxn_tb_cmd cmd;
    addr_t where;
    int unsigned piece;
    held_setup();
    set_tenant(1, 16);
    set_namespace(4, 0, 0, 0, 1, 4096);
    set_atomicity(4, 3, 0);
    create_cq(2, 64, 1, 1);
    create_sq(2, 64, 2, 1);
    env.preload_blocks(4, 0, 1024);

    // Reserved type and Offset sub type in a later piece
    layout = new(64, 5);
    cmd = held_io(1, OpRead, 1, 0, 63, 2'b01, layout);
    where = held_entry({cmd.prp2, cmd.prp1}, 44);
    piece = held_piece(cmd, 44, 0);
    sgl_write_desc(where, fxn_tb_sgl_pkg::sgl_pack(4'hF, 0, 512));
    fail_round(0, cmd, layout, where, StSglType,
               $sformatf("a Read with descriptor 44 (piece %0d of 8) of a reserved type", piece));

    layout = new(48, 4);
    cmd = held_io(1, OpWrite, 1, 64, 63, 2'b01, layout);
    where = held_entry({cmd.prp2, cmd.prp1}, 33);
    piece = held_piece(cmd, 33, 0);
    begin
      fxn_tb_sgl_pkg::sgl_desc_t desc = env.read_sgl_desc(where);
      sgl_write_desc(where, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, fxn_tb_sgl_pkg::sgl_address(desc),
                                                     fxn_tb_sgl_pkg::sgl_length(desc), 4'h1));
    end
    fail_round(1, cmd, layout, where, StSglOffset,
               $sformatf("a Write with descriptor 33 (piece %0d of 8) of the Offset sub type", piece));

    // Lists that end in the middle of the transfer
    layout = new(40, 6);
    layout.short_bytes = 40 * 512;
    cmd = held_io(1, OpRead, 1, 128, 127, 2'b01, layout);
    fail_round(2, cmd, layout, 0, StDataSglLength, "a Read of 16 pieces whose list ends after 11");

    layout = new(24, 3);
    layout.short_bytes = 20 * 512 + 100;
    cmd = held_io(1, OpWrite, 1, 256, 63, 2'b01, layout);
    fail_round(3, cmd, layout, 0, StDataSglLength, "a Write of 8 pieces whose list ends inside piece 6");

    // Error responses on a descriptor line, on every read of it until the command ends
    layout = new(64, 5);
    cmd = held_io(1, OpRead, 1, 384, 63, 2'b01, layout);
    where = held_entry({cmd.prp2, cmd.prp1}, 37);
    piece = held_piece(cmd, 37, 0);
    env.host_read_errors.push_back(make_range(where & ~addr_t'(63), (where & ~addr_t'(63)) + 64));
    fail_round(4, cmd, layout, where, StDataTransfer,
               $sformatf("a Read with an error response on the line of descriptor 37 (piece %0d of 8)", piece));

    layout = new(40, 4);
    cmd = held_io(1, OpWrite, 1, 448, 63, 2'b01, layout);
    where = held_entry({cmd.prp2, cmd.prp1}, 30);
    piece = held_piece(cmd, 30, 0);
    env.host_read_errors.push_back(make_range(where & ~addr_t'(63), (where & ~addr_t'(63)) + 64));
    fail_round(5, cmd, layout, where, StDataTransfer,
               $sformatf("a Write with an error response on the line of descriptor 30 (piece %0d of 8)", piece));

    // Metadata lists that fail in a later piece of four, the data lists whole
    layout = new(12, 4, 32);
    cmd = held_io(1, OpRead, 2, 0, 63, 2'b10, layout);
    where = held_entry(env.read_sgl_desc(cmd.mptr), 12);
    piece = held_piece(cmd, 12, 1);
    sgl_write_desc(where, fxn_tb_sgl_pkg::sgl_pack(4'h7, 0, 16));
    fail_round(6, cmd, layout, where, StSglType,
               $sformatf("a Read whose metadata descriptor 12 (piece %0d of 4) is of a reserved type", piece));

    layout = new(10, 5, 16);
    layout.meta_short_bytes = 200;
    cmd = held_io(1, OpWrite, 2, 64, 63, 2'b10, layout);
    fail_round(7, cmd, layout, 0, StMetaSglLength, "a Write whose metadata list ends inside piece 3");

    layout = new(16, 4, 24);
    cmd = held_io(1, OpWrite, 2, 128, 63, 2'b10, layout);
    where = held_entry(env.read_sgl_desc(cmd.mptr), 15);
    piece = held_piece(cmd, 15, 1);
    env.host_read_errors.push_back(make_range(where & ~addr_t'(63), (where & ~addr_t'(63)) + 64));
    fail_round(8, cmd, layout, where, StDataTransfer,
               $sformatf("a Write with an error response on the line of metadata descriptor 15 (piece %0d of 4)",
                         piece));

    // A segment link of a bad length in the middle of a list
    layout = new(48, 5);
    cmd = held_io(1, OpRead, 1, 512, 63, 2'b01, layout);
    where = layout.segments[6] + 4 * fxn_tb_sgl_pkg::SglDescBytes;
    begin
      fxn_tb_sgl_pkg::sgl_desc_t link = env.read_sgl_desc(where);
      sgl_write_desc(where, fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::sgl_kind(link), fxn_tb_sgl_pkg::sgl_address(link),
                                                     fxn_tb_sgl_pkg::sgl_length(link) + 8));
    end
    fail_round(9, cmd, layout, where, StSglSegment,
               "a Read whose seventh segment link has a length off a multiple of 16");

    env.note("the same shapes without a failure");
    for (int round = 0; round < 3; round++) begin
      fxn_tb_cmd beside[$];
      layout = new(64, 5);
      cmd = held_io(1, (round % 2) ? OpWrite : OpRead, 1, 640 + 64 * round, 63, 2'b01, layout);
      submit_expect(cmd, StSuccess, 0);
      layout = new(12, 4, 32);
      cmd = held_io(1, (round % 2) ? OpRead : OpWrite, 2, 256 + 64 * round, 63, 2'b10, layout);
      submit_expect(cmd, StSuccess, 0);
      fail_beside(10 + round, beside);
      ring_sq(1);
      ring_sq(2);
      wait_idle(40000);
    end
  endtask

  // Shapes of the commands cut by a deletion or reset, each of several pieces and segments
  function automatic fxn_tb_held_layout held_shape(int unsigned index, int unsigned scale);
    /*verilator no_inline_task*/
    fxn_tb_held_layout layout;
    case (index % 6)
      0: layout = new(64 * scale, 5);
      1: layout = new(40 * scale, 6);
      2: layout = new(24 * scale, 4, 32);
      3: layout = new(16 * scale, 5, 16);
      4: layout = new(100 * scale, 8);
      default: layout = new(30 * scale, 3);
    endcase
    if (index % 6 == 4) layout.bucket_every = 5;
    return layout;
  endfunction

  // Command index of a set cut by a deletion or reset. Shapes 0 and 4 are Reads of namespace 1,
  // 2 a Read of namespace 2 with PSDT 10b, 1 and 5 Writes of namespace 3, and 3 a Write of
  // namespace 4 with PSDT 10b, so that no Read meets a cut Write and four shapes in a row take
  // four namespaces.
  function automatic fxn_tb_cmd held_set_io(int unsigned sqid, int unsigned index, int unsigned round,
                                            fxn_tb_held_layout layout);
    /*verilator no_inline_task*/
    int unsigned shape = index % 6;
    bit write = shape % 2;
    bit meta = shape inside {2, 3};
    int unsigned nsid = meta ? (write ? 4 : 2) : (write ? 3 : 1);
    int unsigned nlb = (shape == 4) ? 127 : 63;
    longint unsigned slba = 256 * shape + 128 * (round % 2);
    return held_io(sqid, write ? OpWrite : OpRead, nsid, slba, nlb, meta ? 2'b10 : 2'b01, layout);
  endfunction

  // Delete an SQ while its commands walk lists of several segments, then reuse their slots from
  // a new SQ with new lists in the same segments
  task automatic test_sgl_delete_held();
    /*verilator no_inline_task*/
    fxn_tb_held_layout layouts[$];
    fxn_tb_cmd cut[$];
    fxn_tb_cmd again[$];
    int unsigned first_slot;
    int unsigned sqid = 1;
    held_setup();

    for (int round = 0; round < 2; round++) begin
      int unsigned next_sqid = sqid + 1;
      int fetched = 0;
      int aborted = 0;
      env.note($sformatf("round %0d: six commands on SQ %0d, then its deletion while they walk their lists", round,
                         sqid));
      slot_probe(first_slot);
      first_slot = (first_slot + 1) % HeldSlotCount;
      held_rate(1);
      layouts.delete();
      cut.delete();
      for (int i = 0; i < 6; i++) begin
        fxn_tb_held_layout layout = held_shape(i + round, 1);
        fxn_tb_cmd cmd = held_set_io(sqid, i + round, round, layout);
        submit(cmd, i == 5);
        env.note(held_text(cmd, layout));
        cmd.allow(StAbortSqDeletion);
        cmd.may_vanish = 1;
        layouts.push_back(layout);
        cut.push_back(cmd);
      end
      repeat (4000) @(posedge clk);

      qcmd_start(QopDeleteSq, sqid);
      expect_event(EvSqDeleted, sqid, 200000);
      expect_event(EvQcmdDone, {4'(QstDone), 1'b0, 3'(QopDeleteSq), 8'(sqid)});
      env.sqs[sqid].exists = 0;
      foreach (cut[i]) begin
        if (cut[i].sq_position < env.sqs[sqid].head_count) fetched++;
        if (!cut[i].done && cut[i].sq_position < env.sqs[sqid].head_count)
          env.fail($sformatf("%s was fetched but had no CQE when the deletion ended", cut[i].describe()));
        if (!cut[i].done) env.outstanding.delete(env.command_key(sqid, cut[i].cid));
        else if (cut[i].status == StAbortSqDeletion) aborted++;
      end
      env.note($sformatf("SQ %0d deleted, %0d of 6 commands fetched, %0d of them aborted", sqid, fetched, aborted));
      held_rate(0);

      env.note($sformatf("new lists in the same segments from SQ %0d, led up to slot %0d", next_sqid, first_slot));
      create_sq(next_sqid, 64, 1, 0);
      slot_align(next_sqid, first_slot);
      again.delete();
      foreach (layouts[i]) begin
        fxn_tb_held_layout layout = layouts[i].again();
        fxn_tb_cmd cmd = held_set_io(next_sqid, i + round, round + 1, layout);
        submit_expect(cmd, StSuccess, i == 5);
        env.note(held_text(cmd, layout));
        again.push_back(cmd);
      end
      held_wait(again, 60000, "the new lists");
      sqid = next_sqid;
    end
  endtask

  // Commands of long lists that are still walking when a reset comes, in the segments that the
  // commands after the reset use again
  task automatic reset_set(int unsigned round, ref fxn_tb_held_layout layouts[$], ref fxn_tb_cmd cut[$],
                           ref fxn_tb_cmd writes[$]);
    /*verilator no_inline_task*/
    layouts.delete();
    cut.delete();
    writes.delete();
    for (int i = 0; i < 4; i++) begin
      fxn_tb_held_layout layout = held_shape(i + 2 * round, 4);
      fxn_tb_cmd cmd = held_set_io(1, i + 2 * round, 0, layout);
      submit(cmd, 0);
      env.note(held_text(cmd, layout));
      cmd.allow(StAbortSqDeletion);
      cmd.may_vanish = 1;
      layouts.push_back(layout);
      cut.push_back(cmd);
      if (cmd.opcode == OpWrite) writes.push_back(cmd);
    end
  endtask

  // The commands after a reset, with new lists in the segments of the commands before it
  function automatic void reset_again(int unsigned round, fxn_tb_held_layout layouts[$], ref fxn_tb_cmd again[$]);
    /*verilator no_inline_task*/
    again.delete();
    foreach (layouts[i]) begin
      fxn_tb_held_layout layout = layouts[i].again();
      fxn_tb_cmd cmd = held_set_io(1, i + 2 * round, 1, layout);
      again.push_back(cmd);
    end
  endfunction

  // A controller reset, then an instance reset, each while commands walk long lists, and each
  // followed by commands rung as soon as their SQ exists, in the same slots and segments
  task automatic test_sgl_reset_held();
    /*verilator no_inline_task*/
    fxn_tb_held_layout layouts[$];
    fxn_tb_cmd cut[$];
    fxn_tb_cmd writes[$];
    fxn_tb_cmd again[$];
    int unsigned probe;
    int unsigned first_slot;
    int walking;
    held_setup();
    if (!MediaDrainPort) env.fail("built without FXN_MEDIA_DRAIN, so the backend can't run on through an instance reset");

    env.note("four commands of long lists, then Flushes that bring the slot count round to them");
    slot_probe(probe);
    first_slot = (probe + 1) % HeldSlotCount;
    held_rate(1);
    reset_set(0, layouts, cut, writes);
    slot_turn(1, HeldSlotCount - 5);
    walking = 0;
    foreach (cut[i]) if (!cut[i].done) walking++;
    env.note($sformatf("%0d of 4 commands still running at the controller reset", walking));

    env.note("clear CC.EN");
    lite_write(RegCc, 32'h0046_0000);
    repeat (env.host_write_latency + 100) @(posedge clk);
    env.discard_completions = 1;
    wait_csts(0, 1, 4000, 50);
    expect_event(EvCtrlStopped, 0, 20000);
    expect_event(EvCtrlCleared, 0, 20000);
    expect_old_or_new(writes, "controller reset");
    forget_outstanding();
    foreach (env.sqs[q]) env.sqs[q].exists = 0;
    foreach (env.cqs[q]) env.cqs[q].exists = 0;

    env.note("enable again, an admin command at once, then SGL commands rung as soon as SQ 1 exists");
    held_rate(0);
    env.discard_completions = 0;
    host_enable();
    lite_gap_max = 0;
    slot_probe(probe);
    lite_gap_max = 3;
    env.note($sformatf("the admin command took slot %0d, the first cut command slot %0d", probe, first_slot));
    create_cq(1, 64, 1, 1);
    env.sqs[1].next_cid = 4000;
    reset_again(0, layouts, again);
    create_sq_ring(1, 1, again);
    held_wait(again, 60000, "after the controller reset");

    env.note("four commands of long lists in slots 1 to 4, then an instance reset while they walk");
    slot_align(1, 1);
    held_rate(1);
    reset_set(1, layouts, cut, writes);
    ring_sq(1);
    repeat (3000) @(posedge clk);
    walking = 0;
    foreach (cut[i]) if (!cut[i].done) walking++;
    env.note($sformatf("%0d of 4 commands still running at the instance reset", walking));
    consumer_enable = 0;
    admin_serve = 0;
    instance_reset();
    release_with_read();
    lite_expect(RegCsts, 0);

    env.note("set up again, an admin command at once, then SGL commands rung as soon as SQ 1 exists");
    consumer_enable = 1;
    admin_serve = 1;
    set_vector(0, 64'hFEE0_0000, 32'h100);
    set_vector(1, 64'hFEE0_1000, 32'h101);
    host_enable();
    lite_gap_max = 0;
    slot_probe(probe);
    lite_gap_max = 3;
    env.note($sformatf("the admin command took slot %0d after the instance reset", probe));
    set_namespace(0, 0, 0, 0, 0, 4096);
    set_atomicity(0, 3, 0);
    set_namespace(1, 0, 8, 0, 0, 4096);
    set_atomicity(1, 4, 0);
    set_namespace(2, 0, 0, 0, 0, 4096);
    set_atomicity(2, 3, 0);
    set_namespace(3, 0, 8, 0, 0, 4096);
    set_atomicity(3, 4, 0);
    create_cq(1, 64, 1, 1);
    env.sqs[1].next_cid = 5000;
    reset_again(1, layouts, again);
    create_sq_ring(1, 1, again);
    held_wait(again, 60000, "after the instance reset");
    wait (media.draining == 0 || env.cycle > budget);
    if (media.draining) env.fail("the media drain did not end");
    expect_old_or_new(writes, "instance reset");
  endtask

  // Segments of one slot's commands, each at a place of its own in a region of two pages, the
  // first line of each moved by a random multiple of 8 bytes
  function automatic void churn_places(addr_t region, fxn_tb_held_layout layout);
    /*verilator no_inline_task*/
    layout.segments.delete();
    layout.meta_segments.delete();
    for (int g = 0; g < HeldRegionSegments; g++) begin
      layout.segments.push_back(region + HeldSegmentStride * g + 8 * $urandom_range(0, 7));
      layout.meta_segments.push_back(region + PageBytes + HeldSegmentStride * (g + 1) + 8 * $urandom_range(0, 7));
    end
    layout.meta_pointer = region + PageBytes + 8 * $urandom_range(0, 7);
  endfunction

  // A short SGL command of a random shape whose lists start in the region of its slot
  function automatic fxn_tb_cmd churn_io(int unsigned index, int unsigned round, addr_t region,
                                         output fxn_tb_held_layout layout);
    /*verilator no_inline_task*/
    bit meta = $urandom_range(0, 2) == 0;
    bit [7:0] opcode = $urandom_range(0, 1) ? OpWrite : OpRead;
    int unsigned nlb = meta ? $urandom_range(0, 31) : $urandom_range(0, 15);
    int unsigned per_segment = $urandom_range(2, 16);
    longint unsigned slba = 128 * index + 32 * (round % 4);
    int unsigned most = (per_segment - 1) * (HeldRegionSegments - 1) + 1;
    layout = new($urandom_range(1, (most < 24) ? most : 24), per_segment,
                 $urandom_range(1, (most < 12) ? most : 12));
    if ($urandom_range(0, 3) == 0) layout.bucket_every = $urandom_range(2, 4);
    churn_places(region, layout);
    return held_io(1, opcode, meta ? 2 : 1, slba, nlb, meta ? 2'b10 : 2'b01, layout);
  endfunction

  // Rounds of four short SGL commands in the same four slots, with Flushes of NSID 0 between them
  // to bring the slot count round, each round with new list shapes in the same segment regions
  task automatic test_sgl_slot_churn();
    /*verilator no_inline_task*/
    localparam int Rounds = 16;
    localparam int PerRound = 4;
    addr_t regions[PerRound];
    int unsigned first_slot;
    held_setup();
    foreach (regions[i]) begin
      regions[i] = env.alloc_pages(2);
      fill_host(regions[i], 2 * PageBytes);
    end
    slot_probe(first_slot);
    first_slot = (first_slot + 1) % HeldSlotCount;

    for (int round = 0; round < Rounds; round++) begin
      fxn_tb_cmd commands[$];
      if (round > 0) slot_align(1, first_slot);
      env.note($sformatf("round %0d: four SGL commands from slot %0d", round, first_slot));
      for (int i = 0; i < PerRound; i++) begin
        fxn_tb_held_layout layout;
        fxn_tb_cmd cmd = churn_io(i, round, regions[i], layout);
        submit_expect(cmd, StSuccess, i == PerRound - 1);
        env.note(held_text(cmd, layout));
        commands.push_back(cmd);
      end
      held_wait(commands, 30000, $sformatf("round %0d", round));
    end
  endtask
