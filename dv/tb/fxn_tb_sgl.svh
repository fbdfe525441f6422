// SGL builders over the host memory model

  // Where the descriptors of the last list built were written, 0 for one held in the SQE
  addr_t sgl_desc_where[$];
  fxn_tb_sgl_pkg::sgl_desc_t sgl_descs[$];
  addr_t sgl_segments[$];

  // Free host memory for scattered buffers
  addr_t sgl_cursor;
  addr_t sgl_limit;

  // Take host bytes for one buffer or segment, leaving a random gap before it
  function automatic addr_t sgl_place(longint unsigned length, int unsigned align = 4);
    /*verilator no_inline_task*/
    addr_t address;
    // Leave room for the rounding up to the alignment too
    if (sgl_cursor == 0 || sgl_cursor + length + 256 + align > sgl_limit) begin
      longint unsigned pages = (length + 256 + align + PageBytes - 1) / PageBytes;
      if (pages < 16) pages = 16;
      sgl_cursor = env.alloc_pages(pages);
      sgl_limit = sgl_cursor + pages * PageBytes;
    end
    address = sgl_cursor + align * $urandom_range(0, 120 / align);
    address = (address + align - 1) & ~addr_t'(align - 1);
    sgl_cursor = address + length;
    return address;
  endfunction

  function automatic void sgl_write_desc(addr_t address, fxn_tb_sgl_pkg::sgl_desc_t desc);
    /*verilator no_inline_task*/
    for (int i = 0; i < fxn_tb_sgl_pkg::SglDescBytes; i++) env.host_write_byte(address + i, desc[8*i+:8]);
  endfunction

  // Cut a transfer into data block and bit bucket descriptors with filled buffers
  function automatic void sgl_cut(longint unsigned length, int unsigned chunks[$], int unsigned bucket_every,
                                  int unsigned align, ref fxn_tb_sgl_pkg::sgl_desc_t descs[$]);
    /*verilator no_inline_task*/
    longint unsigned offset = 0;
    int unsigned index = 0;
    while (offset < length) begin
      longint unsigned size = chunks[index%chunks.size()];
      if (size > length - offset) size = length - offset;
      if (bucket_every != 0 && index % bucket_every == bucket_every - 1) begin
        descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglBitBucket, 0, 32'(size)));
      end else begin
        addr_t address = sgl_place(size, align);
        for (longint unsigned i = 0; i < size; i++) env.host_write_byte(address + i, byte_t'($urandom));
        descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, address, 32'(size)));
      end
      offset += size;
      index++;
    end
  endfunction

  // Write descriptors into chained segments and return the descriptor that starts the list
  // Each segment holds at most per_segment descriptors, the link to the next one included. A
  // nonzero first_at puts the first segment there instead of at a place of its own.
  function automatic fxn_tb_sgl_pkg::sgl_desc_t sgl_chain(fxn_tb_sgl_pkg::sgl_desc_t descs[$],
                                                          int unsigned per_segment, addr_t first_at = 0);
    /*verilator no_inline_task*/
    int unsigned groups[$];
    int unsigned left = descs.size();
    addr_t segment_at[$];
    int unsigned first_index = 0;
    fxn_tb_sgl_pkg::sgl_desc_t link;
    sgl_descs = descs;
    sgl_desc_where.delete();
    sgl_segments.delete();
    if (descs.size() == 1) begin
      sgl_desc_where.push_back(0);
      return descs[0];
    end

    // Size the segments
    while (left > per_segment) begin
      groups.push_back(per_segment - 1);
      left -= per_segment - 1;
    end
    groups.push_back(left);
    foreach (groups[g]) begin
      int unsigned entries = groups[g] + ((g + 1 < groups.size()) ? 1 : 0);
      if (g == 0 && first_at != 0) segment_at.push_back(first_at);
      else segment_at.push_back(sgl_place(fxn_tb_sgl_pkg::SglDescBytes * entries, 16));
    end
    sgl_segments = segment_at;

    // Fill them, each ending with its link
    foreach (groups[g]) begin
      for (int unsigned i = 0; i < groups[g]; i++) begin
        addr_t where = segment_at[g] + fxn_tb_sgl_pkg::SglDescBytes * i;
        sgl_write_desc(where, descs[first_index+i]);
        sgl_desc_where.push_back(where);
      end
      first_index += groups[g];
      if (g + 1 < groups.size()) begin
        int unsigned next_entries = groups[g+1] + ((g + 2 < groups.size()) ? 1 : 0);
        link = fxn_tb_sgl_pkg::sgl_pack((g + 2 == groups.size()) ? fxn_tb_sgl_pkg::SglLastSegment :
                                            fxn_tb_sgl_pkg::SglSegment, segment_at[g+1],
                                        32'(fxn_tb_sgl_pkg::SglDescBytes * next_entries));
        sgl_write_desc(segment_at[g] + fxn_tb_sgl_pkg::SglDescBytes * groups[g], link);
      end
    end
    return fxn_tb_sgl_pkg::sgl_pack((groups.size() == 1) ? fxn_tb_sgl_pkg::SglLastSegment :
                                        fxn_tb_sgl_pkg::SglSegment, segment_at[0],
                                    32'(fxn_tb_sgl_pkg::SglDescBytes * (groups[0] + ((groups.size() > 1) ? 1 : 0))));
  endfunction

  // Map of a descriptor list, so that the buffer can be filled before the model walks it
  function automatic fxn_tb_sgl_pkg::fxn_tb_sgl_map sgl_map_of(fxn_tb_sgl_pkg::sgl_desc_t descs[$]);
    /*verilator no_inline_task*/
    fxn_tb_sgl_pkg::fxn_tb_sgl_map map = new();
    foreach (descs[i])
    map.add(fxn_tb_sgl_pkg::sgl_address(descs[i]), fxn_tb_sgl_pkg::sgl_length(descs[i]),
            fxn_tb_sgl_pkg::sgl_kind(descs[i]) == fxn_tb_sgl_pkg::SglBitBucket);
    return map;
  endfunction

  // Put the first descriptor of the data list into SGL1 of the command
  function automatic void sgl_set_first(fxn_tb_cmd cmd, fxn_tb_sgl_pkg::sgl_desc_t desc);
    /*verilator no_inline_task*/
    cmd.prp1 = desc[63:0];
    cmd.prp2 = desc[127:64];
  endfunction

  // Make a Read, Write or Compare whose data buffer is an SGL
  // Data block lengths cycle through chunks, every bucket_every-th one is a bit bucket, and with
  // PSDT 10b the metadata is scattered in meta_chunks pieces behind its own list at MPTR. A lone
  // meta chunk of 0 gives the metadata one data block.
  function automatic fxn_tb_cmd make_sgl_io(int unsigned sqid, bit [7:0] opcode, bit [31:0] nsid,
                                            longint unsigned slba, int unsigned nlb,
                                            int unsigned chunks[$], int unsigned per_segment = 16,
                                            bit [1:0] psdt = 2'b01, int unsigned bucket_every = 0,
                                            int unsigned meta_chunks[$] = '{0}, bit [3:0] prinfo = 0,
                                            int unsigned align = 4);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    fxn_tb_sgl_pkg::sgl_desc_t data_first;
    longint unsigned length;
    cmd.sqid = sqid;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.prinfo = prinfo;
    cmd.psdt = psdt;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = env.host_md_bytes(space, cmd);
    cmd.extended = space.extended;
    length = longint'(nlb + 1) * (cmd.block_bytes + (cmd.extended ? cmd.md_bytes : 0));

    // Data list
    sgl_cut(length, chunks, bucket_every, align, descs);
    data_first = sgl_chain(descs, per_segment);
    sgl_set_first(cmd, data_first);
    cmd.data_sgl = sgl_map_of(descs);

    // Metadata, contiguous or behind its own list
    if (cmd.md_bytes > 0 && !cmd.extended) begin
      longint unsigned md_length = longint'(nlb + 1) * cmd.md_bytes;
      if (psdt == 2'b10) begin
        fxn_tb_sgl_pkg::sgl_desc_t meta_descs[$];
        fxn_tb_sgl_pkg::sgl_desc_t meta_first;
        addr_t data_where[$] = sgl_desc_where;
        fxn_tb_sgl_pkg::sgl_desc_t data_descs[$] = sgl_descs;
        if (meta_chunks.size() == 1 && meta_chunks[0] == 0) meta_chunks[0] = 32'(md_length);
        sgl_cut(md_length, meta_chunks, 0, align, meta_descs);
        meta_first = sgl_chain(meta_descs, per_segment);
        cmd.meta_sgl = sgl_map_of(meta_descs);
        cmd.mptr = sgl_place(fxn_tb_sgl_pkg::SglDescBytes, 16);
        sgl_write_desc(cmd.mptr, meta_first);
        sgl_desc_where = data_where;
        sgl_descs = data_descs;
      end else begin
        cmd.mptr = sgl_place(md_length, 4);
        for (longint unsigned i = 0; i < md_length; i++) env.host_write_byte(cmd.mptr + i, byte_t'($urandom));
      end
    end
    return cmd;
  endfunction

  // Make a Read or Write on a PI namespace with separate metadata whose data list is one Data Block
  // a page, or Data Blocks of block_bytes that follow each other in their page, with the Type 1
  // tag at SLBA and the Application Tag compared in full. The data length must be whole pages.
  // With PSDT 10b the metadata has a list of its own, one Data Block a block. A segment_offset of
  // 0 or more starts the data list's one segment at that byte of a fresh page.
  function automatic fxn_tb_cmd page_sgl_io(bit [7:0] opcode, int unsigned nsid, longint unsigned slba,
                                            int unsigned nlb, bit [1:0] psdt, bit [3:0] prinfo,
                                            int unsigned block_bytes = PageBytes, int segment_offset = -1);
    /*verilator no_inline_task*/
    fxn_tb_cmd cmd = new();
    fxn_tb_namespace space = env.namespaces[nsid-1];
    fxn_tb_sgl_pkg::sgl_desc_t descs[$];
    longint unsigned length;
    longint unsigned md_length;
    addr_t segment = 0;
    cmd.sqid = 1;
    cmd.opcode = opcode;
    cmd.nsid = nsid;
    cmd.slba = slba;
    cmd.nlb = nlb;
    cmd.prinfo = prinfo;
    cmd.psdt = psdt;
    cmd.block_bytes = space.block_bytes();
    cmd.md_bytes = env.host_md_bytes(space, cmd);
    cmd.extended = 0;
    length = longint'(nlb + 1) * cmd.block_bytes;
    md_length = longint'(nlb + 1) * cmd.md_bytes;

    // Build the metadata list first, so that the data list is the one built last
    if (md_length > 0 && psdt == 2'b10) begin
      sgl_cut(md_length, '{cmd.md_bytes}, 0, 8, descs);
      cmd.meta_sgl = sgl_map_of(descs);
      cmd.mptr = sgl_place(fxn_tb_sgl_pkg::SglDescBytes, 16);
      sgl_write_desc(cmd.mptr, sgl_chain(descs, descs.size()));
      descs.delete();
    end else if (md_length > 0) begin
      cmd.mptr = sgl_place(md_length, 8);
      for (longint unsigned i = 0; i < md_length; i += 4) env.host_write_dword(cmd.mptr + i, $urandom);
    end

    // Fill a page of its own for each page of data, and cut it into Data Blocks
    for (longint unsigned offset = 0; offset < length; offset += PageBytes) begin
      addr_t page = env.alloc_pages(1);
      for (int unsigned i = 0; i < PageBytes; i += 4) env.host_write_dword(page + i, $urandom);
      for (int unsigned part = 0; part < PageBytes; part += block_bytes)
        descs.push_back(fxn_tb_sgl_pkg::sgl_pack(fxn_tb_sgl_pkg::SglDataBlock, page + part, block_bytes));
    end

    // Place the segment, at the asked page offset if there is one
    if (segment_offset >= 0) segment = env.alloc_pages(2) + addr_t'(segment_offset);
    sgl_set_first(cmd, sgl_chain(descs, descs.size(), segment));
    cmd.data_sgl = sgl_map_of(descs);

    env.set_initial_ref(space, cmd, 80'(slba));
    cmd.cdw15 = {16'hFFFF, 16'h5A3C};
    return cmd;
  endfunction

  // Replace descriptor index of the data list built last, before the command is submitted
  function automatic void sgl_replace(fxn_tb_cmd cmd, int unsigned index, fxn_tb_sgl_pkg::sgl_desc_t desc);
    if (sgl_desc_where[index] == 0) sgl_set_first(cmd, desc);
    else sgl_write_desc(sgl_desc_where[index], desc);
  endfunction
