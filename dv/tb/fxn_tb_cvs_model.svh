// Copy, Verify and space management model

  // Opcodes
  localparam bit [7:0] OpWriteUncorr = 8'h04;
  localparam bit [7:0] OpWriteZeroes = 8'h08;
  localparam bit [7:0] OpDsm = 8'h09;
  localparam bit [7:0] OpVerify = 8'h0C;
  localparam bit [7:0] OpCopy = 8'h19;

  // Bytes of one source range entry
  localparam int unsigned CopyEntryBytes0 = 32;
  localparam int unsigned CopyEntryBytes1 = 40;
  localparam int unsigned DsmEntryBytes = 16;

  // Largest media request
  localparam int unsigned MediaMaxBlocks = 65536;

  // One Copy source range or Dataset Management range
  class fxn_tb_source_range;
    longint unsigned slba;
    longint unsigned blocks;
    bit [79:0] ref_tag;
    bit [15:0] app_tag;
    bit [15:0] app_mask;
    bit [31:0] attributes;
  endclass

  // Fields and prediction of one Copy, Verify or space management command
  class fxn_tb_cmd_detail;
    bit deac;
    bit deallocate;
    int unsigned format;
    bit [3:0] prinfor;
    bit [3:0] prinfow;
    fxn_tb_source_range ranges[$];
    int unsigned list_bytes;

    // Copy outcome: failing range, and the destination blocks of the failing piece kept old
    int fail_range = -1;
    bit [14:0] fail_status;
    longint unsigned total_blocks;
    longint unsigned keep_old_first;
    longint unsigned keep_old_last;
    bit whole_copy_refused;

    // Destination images, old and new, and the range of each destination block
    bytes_t dest_new[$];
    bytes_t dest_old[$];
    bit dest_old_dealloc[$];
    int dest_range[$];
    longint unsigned dest_source[$];

    // Fill the command words that differ from a Read or Write
    function void encode(fxn_tb_cmd cmd);
      case (cmd.opcode)
        OpWriteZeroes: cmd.dw[12][25] = deac;
        OpWriteUncorr: cmd.dw[12] = {16'h0, 16'(cmd.nlb)};
        OpDsm: begin
          cmd.dw[10] = {24'h0, 8'(ranges.size() - 1)};
          cmd.dw[11] = {29'h0, deallocate, 2'b00};
          cmd.dw[12] = 0;
          cmd.dw[13] = 0;
          cmd.dw[14] = 0;
          cmd.dw[15] = 0;
        end
        OpCopy: begin
          cmd.dw[12] = {cmd.limited_retry, cmd.fua, prinfow, 2'b00, 4'h0, 4'h0, prinfor, 4'(format),
                        8'(ranges.size() - 1)};
        end
        default: ;
      endcase
    endfunction
  endclass

  class fxn_tb_cvs_model extends fxn_tb_extension;
    fxn_tb_cmd history[$];
    int media_requests[int unsigned];
    int largest_deallocate;
    longint unsigned zero_requests;
    longint unsigned zero_blocks_done;

    static function fxn_tb_cvs_model attach();
      fxn_tb_cvs_model model = new();
      env.extensions.push_back(model);
      return model;
    endfunction

    function bit handles(bit [7:0] opcode);
      return opcode inside {OpWriteUncorr, OpWriteZeroes, OpDsm, OpVerify, OpCopy};
    endfunction

    // Decode checks in table order
    virtual function bit predict_checks(fxn_tb_cmd cmd);
      fxn_tb_namespace space;
      fxn_tb_sq sq = env.sqs[cmd.sqid];
      fxn_tb_cmd_detail detail = cmd.detail;
      bit ns_ok;
      if (!handles(cmd.opcode)) return 0;
      cmd.validated = 0;
      if (detail == null) begin
        detail = new();
        cmd.detail = detail;
      end

      // Namespace, format and PSDT
      ns_ok = cmd.nsid >= 1 && cmd.nsid <= NamespaceCount;
      if (ns_ok) begin
        space = env.namespaces[cmd.nsid-1];
        ns_ok = space.valid && space.tenant == sq.tenant;
      end
      if (!ns_ok || !space.usable()) begin
        cmd.allowed.push_back(StInvalidNamespace);
        return 1;
      end
      if (cmd.dw[0][15:14] != 2'b00) begin
        cmd.allowed.push_back(StInvalidField);
        return 1;
      end
      cmd.ns_index = cmd.nsid - 1;
      cmd.block_bytes = space.block_bytes();
      cmd.md_bytes = space.md_bytes;
      cmd.media_md = space.md_bytes;
      cmd.extended = space.extended;
      cmd.dulbe = space.dulbe;
      cmd.read_pattern = space.read_pattern;

      if (cmd.opcode == OpCopy) return copy_checks(cmd, space);
      if (cmd.opcode == OpDsm) begin
        if (detail.deallocate && cmd.prp1[1:0] != 0) begin
          cmd.allowed.push_back(StPrpOffset);
          return 1;
        end
        cmd.validated = 1;
        detail.list_bytes = DsmEntryBytes * detail.ranges.size();
        return 1;
      end

      // Verify refuses PRACT and takes the reference tag rules of a Read
      if (space.pi_type != 0 && cmd.opcode == OpVerify) begin
        if (cmd.prinfo[3] || env.pi_fields_invalid(space, cmd)) begin
          cmd.allowed.push_back(StInvalidPi);
          return 1;
        end
      end
      if (cmd.slba + cmd.nlb + 1 > space.nsze || cmd.slba + cmd.nlb + 1 < cmd.slba) begin
        cmd.allowed.push_back(StLbaRange);
        return 1;
      end
      cmd.validated = 1;
      return 1;
    endfunction

    // Copy checks C1 to C4
    function bit copy_checks(fxn_tb_cmd cmd, fxn_tb_namespace space);
      fxn_tb_cmd_detail detail = cmd.detail;
      bit [79:0] initial_ref = env.initial_ref_of(space, cmd);
      if (detail.format > 1 ||
          (space.pi_type != 0 && detail.format != (space.guard32 ? 1 : 0))) begin
        cmd.allowed.push_back(StInvalidField);
        return 1;
      end
      if (detail.ranges.size() - 1 > space.msrc) begin
        cmd.allowed.push_back(StCmdSizeLimit);
        return 1;
      end
      if (space.pi_type != 0) begin
        bit bad = 0;
        if (space.pi_type == 3 && (detail.prinfor[0] || detail.prinfow[0])) bad = 1;
        if (space.pi_type == 1 && detail.prinfow[0]) begin
          if (space.guard32) bad = initial_ref != 80'(cmd.slba);
          else bad = initial_ref[31:0] != cmd.slba[31:0];
        end
        if (bad) begin
          cmd.allowed.push_back(StInvalidPi);
          return 1;
        end
      end
      if (cmd.prp1[1:0] != 0) begin
        cmd.allowed.push_back(StPrpOffset);
        return 1;
      end
      detail.list_bytes = (detail.format == 1 ? CopyEntryBytes1 : CopyEntryBytes0) * detail.ranges.size();
      cmd.validated = 1;
      return 1;
    endfunction

    // Host pages of a list, PRP1 then PRP2 or its PRP list
    function void list_chunks(fxn_tb_cmd cmd, ref addr_t lows[$], ref addr_t highs[$]);
      longint unsigned length = cmd.detail.list_bytes;
      for (longint unsigned offset = 0; offset < length; ) begin
        addr_t address = cmd.data_address(offset);
        longint unsigned chunk = PageBytes - (address & (PageBytes - 1));
        if (chunk > length - offset) chunk = length - offset;
        lows.push_back(address);
        highs.push_back(address + chunk);
        offset += chunk;
      end
    endfunction

    // Walk the list pointers as the design must, and open the reads of the list
    virtual function bit open_ranges(fxn_tb_cmd cmd);
      addr_t lows[$];
      addr_t highs[$];
      if (!handles(cmd.opcode)) return 0;
      if (!cmd.validated || !(cmd.opcode inside {OpCopy, OpDsm})) return 1;
      if (cmd.opcode == OpDsm && !cmd.detail.deallocate) return 1;
      cmd.data_length = cmd.detail.list_bytes;
      env.walk_prps(cmd);
      cmd.allowed.delete();
      list_chunks(cmd, lows, highs);
      foreach (lows[i]) env.allowed_reads.push_back(make_range(lows[i], highs[i], cmd.id));
      foreach (cmd.list_pages[i])
      env.allowed_reads.push_back(make_range(cmd.list_pages[i] & ~addr_t'(7),
                                             (cmd.list_pages[i] & ~(PageBytes - 1)) + PageBytes, cmd.id));
      return 1;
    endfunction

    // Expected outcome of every command of this model, taken at submission
    virtual function bit snapshot(fxn_tb_cmd cmd);
      if (!handles(cmd.opcode)) return 0;
      if (!cmd.validated) return 1;
      history.push_back(cmd);
      case (cmd.opcode)
        OpVerify: predict_verify(cmd);
        OpWriteZeroes:
        if (generates_pi(cmd)) predict_zero_write(cmd);
        else predict_space(cmd, MediaWriteZeroes);
        OpWriteUncorr: predict_space(cmd, MediaWriteUncorr);
        OpDsm: predict_dsm(cmd);
        OpCopy: predict_copy(cmd);
        default: ;
      endcase
      return 1;
    endfunction

    // Status of a media response as the command reports it
    function bit [14:0] media_status(int status);
      case (status)
        MediaWriteFault: return StWriteFault;
        MediaUnrecoveredRead: return StUnrecoveredRead;
        MediaOk: return StSuccess;
        default: return StInternal;
      endcase
    endfunction

    // Armed fault of any status on one block and operation
    function int armed_fault(int unsigned ns, longint unsigned lba, int op);
      int statuses[4] = '{MediaWriteFault, MediaUnrecoveredRead, MediaAborted, MediaInternal};
      foreach (statuses[i]) if (env.media_fault_armed(ns, lba, 0, statuses[i], op)) return statuses[i];
      return MediaOk;
    endfunction

    // Host data-transfer errors of a list
    function bit list_host_error(fxn_tb_cmd cmd);
      addr_t lows[$];
      addr_t highs[$];
      list_chunks(cmd, lows, highs);
      foreach (lows[i])
      foreach (env.host_read_errors[e])
      if (env.host_read_errors[e].hits != 0 &&
          env.host_read_errors[e].overlaps(lows[i] & ~addr_t'(63), (highs[i] + 63) & ~addr_t'(63)))
        return 1;
      return 0;
    endfunction

    // Status of one block read from the media for a Verify, first failure wins
    function bit [14:0] verify_block(fxn_tb_cmd cmd, int unsigned b);
      addr_t key = env.block_key(cmd.ns_index, cmd.slba + b);
      int fault = armed_fault(cmd.ns_index, cmd.slba + b, MediaRead);
      bytes_t image;
      if (fault != MediaOk) return media_status(fault);
      if (env.media_uncorr.exists(key)) return StUnrecoveredRead;
      if (env.block_deallocated(cmd.ns_index, cmd.slba + b)) return cmd.dulbe ? StDeallocated : StSuccess;
      image = env.media_block(cmd.ns_index, cmd.slba + b);
      return env.pi_block(cmd, b, image, 0);
    endfunction

    function void predict_verify(fxn_tb_cmd cmd);
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bit [14:0] status = verify_block(cmd, b);
        if (status != StSuccess) begin
          cmd.allow(status);
          cmd.pi_fail_block = b;
          return;
        end
      end
      cmd.allow(StSuccess);
    endfunction

    // A Write Zeroes with PRACT on a PI namespace runs as a Write of zero blocks with generated PI
    function bit generates_pi(fxn_tb_cmd cmd);
      return cmd.opcode == OpWriteZeroes && cmd.prinfo[3] && env.namespaces[cmd.ns_index].pi_type != 0;
    endfunction

    // Its blocks are built when they are checked, because a flood of them would keep every image
    function void predict_zero_write(fxn_tb_cmd cmd);
      int fault = MediaOk;
      cmd.detail.total_blocks = cmd.nlb + 1;
      for (int unsigned b = 0; b <= cmd.nlb && fault == MediaOk; b++)
        fault = armed_fault(cmd.ns_index, cmd.slba + b, MediaWrite);
      cmd.allow(media_status(fault));
      snapshot_blocks(cmd, cmd.slba, cmd.nlb + 1);
    endfunction

    // Media image of block b of such a Write Zeroes: zero data, zero metadata ahead of the PI,
    // and the generated PI
    function bytes_t zero_image(fxn_tb_cmd cmd, int unsigned block);
      bytes_t image = new[cmd.block_bytes + cmd.media_md];
      bit [14:0] unused_status;
      foreach (image[i]) image[i] = 8'h00;
      unused_status = env.pi_block(cmd, block, image, 1);
      return image;
    endfunction

    // A write request of such a Write Zeroes covers exactly one of its pieces
    function bit zero_write_piece(fxn_tb_cmd cmd, longint unsigned slba, int unsigned nlb);
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      longint unsigned first;
      longint unsigned last;
      if (slba < cmd.slba || slba + nlb > cmd.slba + cmd.nlb) return 0;

      // Within AWUN and without boundaries the whole command is one piece, even across a granule edge
      if (!space.boundary_en && cmd.nlb <= space.awun && cmd.nlb < 65536 / cmd.block_bytes &&
          cmd.nlb < (longint'(1) << space.granule_shift))
        return slba == cmd.slba && nlb == cmd.nlb;
      piece_of(cmd, slba - cmd.slba, first, last);
      return first == slba - cmd.slba && last == slba + nlb - cmd.slba;
    endfunction

    // Write Zeroes and Write Uncorrectable
    function void predict_space(fxn_tb_cmd cmd, int op);
      int fault = MediaOk;
      for (int unsigned b = 0; b <= cmd.nlb && fault == MediaOk; b++)
        fault = armed_fault(cmd.ns_index, cmd.slba + b, op);
      cmd.allow(media_status(fault));
      snapshot_blocks(cmd, cmd.slba, cmd.nlb + 1);
    endfunction

    function void predict_dsm(fxn_tb_cmd cmd);
      fxn_tb_cmd_detail detail = cmd.detail;
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      if (detail.deallocate && list_host_error(cmd)) begin
        cmd.allow(StDataTransfer);
        return;
      end
      if (detail.deallocate) begin
        foreach (detail.ranges[r]) begin
          fxn_tb_source_range range = detail.ranges[r];
          if (range.slba + range.blocks > space.nsze || range.slba + range.blocks < range.slba) begin
            cmd.allow(StLbaRange);
            return;
          end
        end
        foreach (detail.ranges[r])
        for (longint unsigned b = 0; b < detail.ranges[r].blocks; b++) begin
          int fault = armed_fault(cmd.ns_index, detail.ranges[r].slba + b, MediaDeallocate);
          if (fault != MediaOk) begin
            cmd.allow(media_status(fault));
            return;
          end
        end
      end
      cmd.allow(StSuccess);
    endfunction

    // Keep the images a space command replaces, for its check at completion
    function void snapshot_blocks(fxn_tb_cmd cmd, longint unsigned first, longint unsigned count);
      for (longint unsigned b = 0; b < count; b++) begin
        cmd.old_image.push_back(env.media_block(cmd.ns_index, first + b));
        cmd.old_dealloc.push_back(env.block_deallocated(cmd.ns_index, first + b));
      end
    endfunction

    // Protection settings of a Copy block, read side or write side
    function fxn_pkg::pi_ctl_t copy_control(fxn_tb_cmd cmd, bit write_side, fxn_tb_source_range range,
                                            longint unsigned source_index, longint unsigned dest_index);
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      fxn_tb_cmd_detail detail = cmd.detail;
      fxn_pkg::pi_ctl_t ctl = '0;
      bit [3:0] prinfo = write_side ? detail.prinfow : detail.prinfor;
      ctl.mode = fxn_pkg::PI_PASS;
      if (space.pi_type == 0) return ctl;
      ctl.mode = (write_side && prinfo[3]) ? fxn_pkg::PI_INSERT : fxn_pkg::PI_CHECK;
      ctl.chk_guard = prinfo[2];
      ctl.chk_app = prinfo[1];
      ctl.chk_ref = prinfo[0];
      ctl.pi_type = 2'(space.pi_type);
      ctl.guard32 = space.guard32;
      ctl.lba_4k = space.lba4k;
      ctl.md_bytes = 7'(space.md_bytes);
      if (write_side) begin
        bit [79:0] initial_ref = env.initial_ref_of(space, cmd);
        ctl.app_tag = cmd.cdw15[15:0];
        ctl.app_mask = cmd.cdw15[31:16];
        if (space.pi_type == 1) ctl.ref_tag = 80'(cmd.slba + dest_index);
        else if (space.pi_type == 2) ctl.ref_tag = initial_ref + 80'(dest_index);
        else ctl.ref_tag = initial_ref;
      end else begin
        ctl.app_tag = range.app_tag;
        ctl.app_mask = range.app_mask;
        if (space.pi_type == 1) ctl.ref_tag = 80'(range.slba + source_index);
        else if (space.pi_type == 2) ctl.ref_tag = range.ref_tag + 80'(source_index);
        else ctl.ref_tag = range.ref_tag;
      end
      return ctl;
    endfunction

    // Run one media-format block through the protection model
    function bit [14:0] protect(fxn_tb_cmd cmd, ref bytes_t image, input fxn_pkg::pi_ctl_t ctl);
      fxn_tb_pi_ref_pkg::pi_byte_q_t data;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta_out;
      fxn_pkg::pi_err_t errors;
      if (ctl.mode == fxn_pkg::PI_PASS) return StSuccess;
      for (int unsigned i = 0; i < cmd.block_bytes; i++) data.push_back(image[i]);
      for (int unsigned i = 0; i < cmd.media_md; i++) meta.push_back(image[cmd.block_bytes+i]);
      errors = fxn_tb_pi_ref_pkg::pi_ref_block(data, meta, ctl, meta_out);
      for (int unsigned i = 0; i < cmd.media_md; i++) image[cmd.block_bytes+i] = meta_out[i];
      if (errors.guard) return StGuardCheck;
      if (errors.app) return StAppTagCheck;
      if (errors.ref_tag) return StRefTagCheck;
      return StSuccess;
    endfunction

    // Lock granule of a block, granules at NABO + k * 2^GRANULE_SHIFT
    function longint granule_of(fxn_tb_namespace space, longint unsigned lba);
      return space.unit_of(lba);
    endfunction

    // First and last destination index of the piece that holds destination index i
    function void piece_of(fxn_tb_cmd cmd, longint unsigned index, output longint unsigned first,
                           output longint unsigned last);
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      longint unsigned piece_blocks = 65536 / cmd.block_bytes;
      longint granule = granule_of(space, cmd.slba + index);
      longint unsigned granule_first = longint'(space.nabo) + (granule <<< space.granule_shift);
      longint unsigned start = (cmd.slba > granule_first) ? cmd.slba : granule_first;
      longint unsigned granule_last = granule_first + (longint'(1) << space.granule_shift) - 1;
      longint unsigned end_lba = cmd.slba + cmd.detail.total_blocks - 1;
      longint unsigned stop;
      if (granule_last < end_lba) end_lba = granule_last;

      // Pieces of 64 KiB inside a larger granule, counted from where the command enters it
      start = start + ((cmd.slba + index - start) / piece_blocks) * piece_blocks;
      stop = start + piece_blocks - 1;
      if (stop > end_lba) stop = end_lba;
      first = start - cmd.slba;
      last = stop - cmd.slba;
    endfunction

    // Copy: list checks, then the data of every destination block and the first failure
    function void predict_copy(fxn_tb_cmd cmd);
      fxn_tb_cmd_detail detail = cmd.detail;
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      longint unsigned total = 0;
      longint unsigned dest = 0;
      longint unsigned fail_dest = 0;
      bit failed = 0;
      int lba_fail_range = -1;
      bit [14:0] status = StSuccess;
      int fail_range = -1;
      bit write_side_fault = 0;
      detail.dest_new.delete();
      detail.dest_old.delete();
      detail.dest_old_dealloc.delete();
      detail.dest_range.delete();
      detail.dest_source.delete();
      detail.whole_copy_refused = 0;
      detail.fail_range = -1;
      cmd.dw0 = 0;

      // Keep the old destination, which a refused Copy must leave alone
      foreach (detail.ranges[r]) total += detail.ranges[r].blocks;
      detail.total_blocks = total;
      for (longint unsigned d = 0; d < total && cmd.slba + d < space.nsze && d < 4096; d++) begin
        detail.dest_old.push_back(env.media_block(cmd.ns_index, cmd.slba + d));
        detail.dest_old_dealloc.push_back(env.block_deallocated(cmd.ns_index, cmd.slba + d));
      end
      if (list_host_error(cmd)) begin
        detail.whole_copy_refused = 1;
        cmd.allow(StDataTransfer);
        return;
      end

      // List checks L1 to L3 refuse the whole Copy
      foreach (detail.ranges[r]) if (detail.ranges[r].blocks > space.mssrl) status = StCmdSizeLimit;
      if (status == StSuccess && total > space.mcl) status = StCmdSizeLimit;
      if (status == StSuccess && cmd.slba + total > space.nsze) status = StLbaRange;
      if (status != StSuccess) begin
        detail.whole_copy_refused = 1;
        cmd.allow(status);
        return;
      end

      // Check L4 ends the list before the first range past NSZE
      foreach (detail.ranges[r]) begin
        fxn_tb_source_range range = detail.ranges[r];
        if (range.slba + range.blocks > space.nsze || range.slba + range.blocks < range.slba) begin
          lba_fail_range = r;
          break;
        end
      end

      // Stage every destination block in order and find the lowest failing one
      foreach (detail.ranges[r]) begin
        fxn_tb_source_range range = detail.ranges[r];
        if (lba_fail_range >= 0 && r >= lba_fail_range) break;
        for (longint unsigned j = 0; j < range.blocks; j++) begin
          longint unsigned lba = range.slba + j;
          addr_t key = env.block_key(cmd.ns_index, lba);
          bytes_t image = env.media_block(cmd.ns_index, lba);
          bit [14:0] block_status = StSuccess;
          int fault = armed_fault(cmd.ns_index, lba, MediaRead);
          if (fault != MediaOk) block_status = media_status(fault);
          else if (env.media_uncorr.exists(key)) block_status = StUnrecoveredRead;
          else if (env.block_deallocated(cmd.ns_index, lba)) begin
            if (cmd.dulbe) block_status = StDeallocated;
            else foreach (image[i]) image[i] = (i < cmd.block_bytes) ? space.read_pattern[8*(i%4)+:8] : 8'h00;
          end else block_status = protect(cmd, image, copy_control(cmd, 0, range, j, dest));
          if (block_status == StSuccess)
            block_status = protect(cmd, image, copy_control(cmd, 1, range, j, dest));
          if (block_status == StSuccess && armed_fault(cmd.ns_index, cmd.slba + dest, MediaWrite) != MediaOk) begin
            block_status = media_status(armed_fault(cmd.ns_index, cmd.slba + dest, MediaWrite));
            write_side_fault = 1;
          end
          detail.dest_new.push_back(image);
          detail.dest_range.push_back(r);
          detail.dest_source.push_back(lba);
          if (block_status != StSuccess && !failed) begin
            failed = 1;
            status = block_status;
            fail_range = r;
            fail_dest = dest;
          end
          dest++;
        end
      end

      // Blocks of the failing piece from its cut on keep their old data
      if (failed) begin
        longint unsigned first;
        longint unsigned last;
        piece_of(cmd, fail_dest, first, last);
        if (write_side_fault) begin
          fail_range = detail.dest_range[first];
          detail.keep_old_first = first;
        end else begin
          longint unsigned cut = fail_dest;
          while (cut > first && detail.dest_range[cut-1] == fail_range) cut--;
          detail.keep_old_first = cut;
        end
        detail.keep_old_last = last;
        detail.fail_range = fail_range;
        detail.fail_status = status;
        cmd.dw0 = fail_range;
        cmd.allow(status);
        cmd.pi_fail_block = fail_dest;
        return;
      end
      if (lba_fail_range >= 0) begin
        detail.fail_range = lba_fail_range;
        detail.fail_status = StLbaRange;
        detail.keep_old_first = dest;
        detail.keep_old_last = total - 1;
        cmd.dw0 = lba_fail_range;
        cmd.allow(StLbaRange);
        return;
      end
      cmd.allow(StSuccess);
    endfunction

    // Match a media request to a command of this model
    virtual function bit media_request(int unsigned op, int unsigned ns, longint unsigned slba,
                                       int unsigned nlb, bit fua, bit limited_retry, bit deac);
      foreach (env.outstanding[key]) begin
        fxn_tb_cmd cmd = env.outstanding[key];
        fxn_tb_cmd_detail detail = cmd.detail;
        if (!cmd.validated || !handles(cmd.opcode) || cmd.ns_index != ns) continue;
        case (cmd.opcode)
          OpVerify:
          if (op == MediaRead && !deac && inside_range(slba, nlb, cmd.slba, cmd.nlb + 1) &&
              fua == cmd.fua && limited_retry == cmd.limited_retry)
            return count(op);
          OpWriteZeroes:
          if (generates_pi(cmd)) begin
            if (op == MediaWrite && deac == detail.deac && zero_write_piece(cmd, slba, nlb) && fua == cmd.fua &&
                limited_retry == cmd.limited_retry) begin
              zero_requests++;
              return count(op);
            end
          end else if (op == MediaWriteZeroes && deac == detail.deac && slba == cmd.slba && nlb == cmd.nlb &&
                       fua == cmd.fua && limited_retry == cmd.limited_retry)
            return count(op);
          OpWriteUncorr:
          if (op == MediaWriteUncorr && !deac && !fua && !limited_retry && slba == cmd.slba &&
              nlb == cmd.nlb)
            return count(op);
          OpDsm:
          if (op == MediaDeallocate && detail.deallocate && !deac && !fua && !limited_retry)
            foreach (detail.ranges[r])
            if (deallocate_part(slba, nlb, detail.ranges[r])) begin
              if (nlb + 1 > largest_deallocate) largest_deallocate = nlb + 1;
              return count(op);
            end
          OpCopy: begin
            if (op == MediaWrite && !deac && inside_range(slba, nlb, cmd.slba, detail.total_blocks) &&
                fua == cmd.fua && limited_retry == cmd.limited_retry)
              return count(op);
            if (op == MediaRead && !deac && !fua && limited_retry == cmd.limited_retry)
              foreach (detail.ranges[r])
              if (inside_range(slba, nlb, detail.ranges[r].slba, detail.ranges[r].blocks))
                return count(op);
          end
          default: ;
        endcase
      end
      return 0;
    endfunction

    // Deallocate requests start at the range and cover the next 65,536 blocks or what is left
    function bit deallocate_part(longint unsigned slba, int unsigned nlb, fxn_tb_source_range range);
      longint unsigned offset = slba - range.slba;
      longint unsigned left;
      if (slba < range.slba || offset >= range.blocks || offset % MediaMaxBlocks != 0) return 0;
      left = range.blocks - offset;
      return nlb + 1 == ((left > MediaMaxBlocks) ? MediaMaxBlocks : left);
    endfunction

    function bit count(int unsigned op);
      media_requests[op]++;
      return 1;
    endfunction

    function bit inside_range(longint unsigned slba, int unsigned nlb, longint unsigned first,
                              longint unsigned blocks);
      return slba >= first && slba + nlb < first + blocks;
    endfunction

    // Record a space request as the newest writer of a block
    // Copy the queue out and back, because Verilator compiles a push onto a queue element of
    // another object's associative array as a write through a constant and the C++ build fails.
    function void add_space_writer(addr_t key);
      int writers[$];
      if (env.block_writers.exists(key)) writers = env.block_writers[key];
      writers.push_back(-4);
      env.block_writers[key] = writers;
    endfunction

    // Change media blocks for a write zeroes, write uncorrectable or deallocate request
    function void space_request(int op, int unsigned ns, longint unsigned first, int unsigned nlb,
                                bit deac);
      int unsigned size = env.namespaces[ns].block_bytes() + env.namespaces[ns].md_bytes;
      for (longint unsigned b = first; b <= first + nlb; b++) begin
        addr_t key = env.block_key(ns, b);
        case (op)
          MediaWriteZeroes: begin
            bytes_t image = new[size];
            foreach (image[i]) image[i] = 0;
            if (env.media_uncorr.exists(key)) env.media_uncorr.delete(key);
            env.media_blocks[key] = image;
            add_space_writer(key);
          end
          MediaWriteUncorr: begin
            env.media_uncorr[key] = 1;
            add_space_writer(key);
          end
          MediaDeallocate: begin
            if (env.media_uncorr.exists(key)) env.media_uncorr.delete(key);
            env.media_blocks.delete(key);
            add_space_writer(key);
          end
          default: ;
        endcase
      end
    endfunction

    // Another command alive beside cmd that may have changed block lba of its namespace
    function bit changed_by_other(fxn_tb_cmd cmd, longint unsigned lba);
      foreach (env.commands[id]) begin
        fxn_tb_cmd other = env.commands[id];
        if (other == cmd || !other.validated || other.ns_index != cmd.ns_index) continue;
        if (other.submit_cycle > env.cycle) continue;
        if (other.done && other.done_cycle < cmd.submit_cycle) continue;
        if (!other.done && other.submit_cycle > env.cycle) continue;
        if (writes_block(other, lba)) return 1;
      end
      return 0;
    endfunction

    function bit writes_block(fxn_tb_cmd cmd, longint unsigned lba);
      case (cmd.opcode)
        OpWrite, OpWriteZeroes, OpWriteUncorr: return lba >= cmd.slba && lba <= cmd.slba + cmd.nlb;
        OpCopy: return lba >= cmd.slba && lba < cmd.slba + cmd.detail.total_blocks;
        OpDsm:
        if (cmd.detail.deallocate)
          foreach (cmd.detail.ranges[r])
          if (lba >= cmd.detail.ranges[r].slba && lba < cmd.detail.ranges[r].slba + cmd.detail.ranges[r].blocks)
            return 1;
        default: ;
      endcase
      return 0;
    endfunction

    // Reads and Writes beside a command of this model that changes their blocks
    virtual function bit block_excused(fxn_tb_cmd cmd, longint unsigned lba);
      foreach (history[h]) begin
        fxn_tb_cmd other = history[h];
        if (other.ns_index != cmd.ns_index || other.opcode == OpVerify) continue;
        if (other.done && other.done_cycle < cmd.submit_cycle) continue;
        if (writes_block(other, lba)) return 1;
      end
      return 0;
    endfunction

    // Media contents once a command of this model completes
    virtual function bit check_effects(fxn_tb_cmd cmd, bit [14:0] status);
      if (!handles(cmd.opcode)) return 0;
      if (!cmd.validated) return 1;
      case (cmd.opcode)
        OpWriteZeroes, OpWriteUncorr: check_space(cmd, status, cmd.slba, cmd.nlb + 1);
        OpDsm:
        if (cmd.detail.deallocate && status == StSuccess)
          foreach (cmd.detail.ranges[r]) check_space(cmd, status, cmd.detail.ranges[r].slba, cmd.detail.ranges[r].blocks);
        OpCopy: check_copy(cmd, status);
        default: ;
      endcase
      return 1;
    endfunction

    // Blocks after Write Zeroes, Write Uncorrectable or deallocate
    function void check_space(fxn_tb_cmd cmd, bit [14:0] status, longint unsigned first,
                              longint unsigned count);
      fxn_tb_cmd_detail detail = cmd.detail;
      fxn_tb_namespace space = env.namespaces[cmd.ns_index];
      int reported = 0;
      if (status != StSuccess) return;
      for (longint unsigned lba = first; lba < first + count; lba++) begin
        addr_t key = env.block_key(cmd.ns_index, lba);
        bit ok = 1;
        string seen;
        if (changed_by_other(cmd, lba)) continue;
        case (cmd.opcode)
          OpWriteZeroes: begin
            bytes_t image = env.media_block(cmd.ns_index, lba);
            ok = !env.media_uncorr.exists(key) && !env.block_deallocated(cmd.ns_index, lba);
            if (generates_pi(cmd)) begin
              ok = ok && env.same_bytes(image, zero_image(cmd, lba - cmd.slba));
              seen = "a block that is not zero with the generated PI";
            end else begin
              ok = ok && zero_block(image);
              seen = "a block that is not zero";
            end
          end
          OpWriteUncorr: begin
            ok = env.media_uncorr.exists(key);
            seen = "a block not marked uncorrectable";
          end
          OpDsm: begin
            ok = env.block_deallocated(cmd.ns_index, lba) && !env.media_uncorr.exists(key);
            seen = "a block still allocated";
          end
          default: ;
        endcase
        env.bytes_checked += space.block_bytes() + space.md_bytes;
        if (!ok && reported < 4) begin
          env.fail($sformatf("%s: media block %0d of namespace %0d holds %s", cmd.describe(), lba,
                             cmd.ns_index + 1, seen));
          reported++;
        end
      end
      if (generates_pi(cmd)) zero_blocks_done += count;
    endfunction

    // Zero data and zero metadata, PI included
    function bit zero_block(bytes_t image);
      foreach (image[i]) if (image[i] != 0) return 0;
      return 1;
    endfunction

    // Destination blocks after a Copy
    function void check_copy(fxn_tb_cmd cmd, bit [14:0] status);
      fxn_tb_cmd_detail detail = cmd.detail;
      int reported = 0;
      if (detail.whole_copy_refused) begin
        if (media_touched(cmd))
          env.fail($sformatf("%s ended with %s but changed its destination", cmd.describe(), status_name(status)));
        return;
      end

      // A cut Copy may have written a run of blocks from its first one, and nothing after it
      if (status == StAbortSqDeletion) begin
        bit run_ended = 0;
        for (longint unsigned d = 0; d < detail.total_blocks; d++) begin
          bytes_t now = env.media_block(cmd.ns_index, cmd.slba + d);
          bit dealloc = env.block_deallocated(cmd.ns_index, cmd.slba + d);
          bit is_new = d < detail.dest_new.size() && !dealloc && env.same_bytes(now, detail.dest_new[d]);
          bit is_old = d < detail.dest_old.size() && dealloc == detail.dest_old_dealloc[d] &&
              env.same_bytes(now, detail.dest_old[d]);
          if (changed_by_other(cmd, cmd.slba + d)) continue;
          if (d < detail.dest_source.size() && changed_by_other(cmd, detail.dest_source[d])) continue;
          env.bytes_checked += now.size();
          if (is_old && !is_new) begin
            run_ended = 1;
          end else if (!is_old && !is_new || run_ended && !is_old) begin
            if (reported < 4) begin
              env.fail($sformatf("%s ended with %s, and destination block %0d holds %s", cmd.describe(),
                                 status_name(status), cmd.slba + d,
                                 run_ended ? "new data after an unwritten block" : "neither its old nor its source data"));
            end
            reported++;
          end
        end
        return;
      end
      for (longint unsigned d = 0; d < detail.total_blocks; d++) begin
        bytes_t now = env.media_block(cmd.ns_index, cmd.slba + d);
        bit dealloc = env.block_deallocated(cmd.ns_index, cmd.slba + d);
        bit is_new = d < detail.dest_new.size() && !dealloc && env.same_bytes(now, detail.dest_new[d]);
        bit is_old = d < detail.dest_old.size() && dealloc == detail.dest_old_dealloc[d] &&
            env.same_bytes(now, detail.dest_old[d]);
        string expected = "";
        if (changed_by_other(cmd, cmd.slba + d)) continue;
        if (d < detail.dest_source.size() && changed_by_other(cmd, detail.dest_source[d])) continue;
        env.bytes_checked += now.size();
        if (detail.fail_range < 0 || (d < detail.dest_range.size() && detail.dest_range[d] < detail.fail_range)) begin
          if (!is_new) expected = "its source data";
        end else if (d >= detail.keep_old_first && d <= detail.keep_old_last) begin
          if (!is_old) expected = "its old data";
        end else if (!is_old && !is_new) expected = "its old or its source data";
        if (expected != "" && reported < 4) begin
          env.fail($sformatf("%s: destination block %0d (range %0d) does not hold %s", cmd.describe(),
                             cmd.slba + d, (d < detail.dest_range.size()) ? detail.dest_range[d] : -1,
                             expected));
          reported++;
        end
      end
    endfunction

    // Any destination block that no longer holds its old image
    function bit media_touched(fxn_tb_cmd cmd);
      for (longint unsigned d = 0; d < cmd.detail.dest_old.size(); d++)
      if (!env.same_bytes(env.media_block(cmd.ns_index, cmd.slba + d), cmd.detail.dest_old[d])) return 1;
      return 0;
    endfunction

    // Build a list of ranges in host memory behind PRP1 and PRP2
    function void place_list(fxn_tb_cmd cmd, bytes_t list, int unsigned first_offset);
      longint unsigned page_count = (first_offset + list.size() + PageBytes - 1) / PageBytes;
      addr_t pages[$];
      for (int i = 0; i < page_count; i++) pages.push_back(env.alloc_pages(1));
      cmd.prp1 = pages[0] + first_offset;
      cmd.prp2 = 0;
      if (page_count == 2) cmd.prp2 = pages[1];
      else if (page_count > 2) begin
        addr_t list_page = env.alloc_pages(1);
        for (int i = 1; i < page_count; i++) env.host_write_qword(list_page + 8 * (i - 1), pages[i]);
        cmd.prp2 = list_page;
      end
      cmd.pages = pages;
      foreach (list[i]) begin
        longint unsigned position = first_offset + i;
        env.host_write_byte(pages[position/PageBytes] + position % PageBytes, list[i]);
      end
    endfunction

    // Source range list of a Copy, format 0h or 1h
    function bytes_t copy_list(fxn_tb_cmd_detail detail);
      int unsigned entry = (detail.format == 1) ? CopyEntryBytes1 : CopyEntryBytes0;
      bytes_t list = new[entry * detail.ranges.size()];
      foreach (list[i]) list[i] = byte_t'($urandom);
      foreach (detail.ranges[r]) begin
        fxn_tb_source_range range = detail.ranges[r];
        int unsigned base = entry * r;
        bit [15:0] nlb = 16'(range.blocks - 1);
        for (int i = 0; i < 8; i++) list[base+8+i] = range.slba[8*i+:8];
        list[base+16] = nlb[7:0];
        list[base+17] = nlb[15:8];
        if (detail.format == 1) begin
          for (int i = 0; i < 10; i++) list[base+26+i] = range.ref_tag[8*(9-i)+:8];
          list[base+36] = range.app_tag[7:0];
          list[base+37] = range.app_tag[15:8];
          list[base+38] = range.app_mask[7:0];
          list[base+39] = range.app_mask[15:8];
        end else begin
          for (int i = 0; i < 4; i++) list[base+24+i] = range.ref_tag[8*i+:8];
          list[base+28] = range.app_tag[7:0];
          list[base+29] = range.app_tag[15:8];
          list[base+30] = range.app_mask[7:0];
          list[base+31] = range.app_mask[15:8];
        end
      end
      return list;
    endfunction

    // Range list of a Dataset Management command
    function bytes_t dsm_list(fxn_tb_cmd_detail detail);
      bytes_t list = new[DsmEntryBytes * detail.ranges.size()];
      foreach (detail.ranges[r]) begin
        fxn_tb_source_range range = detail.ranges[r];
        int unsigned base = DsmEntryBytes * r;
        bit [31:0] length = 32'(range.blocks);
        for (int i = 0; i < 4; i++) list[base+i] = range.attributes[8*i+:8];
        for (int i = 0; i < 4; i++) list[base+4+i] = length[8*i+:8];
        for (int i = 0; i < 8; i++) list[base+8+i] = range.slba[8*i+:8];
      end
      return list;
    endfunction

    function fxn_tb_source_range source_range(longint unsigned slba, longint unsigned blocks,
                                            bit [79:0] ref_tag = 0, bit [15:0] app_tag = 0,
                                            bit [15:0] app_mask = 0);
      fxn_tb_source_range range = new();
      range.slba = slba;
      range.blocks = blocks;
      range.ref_tag = ref_tag;
      range.app_tag = app_tag;
      range.app_mask = app_mask;
      return range;
    endfunction
  endclass

  // The model of this file, attached to the environment
  fxn_tb_cvs_model cvs = fxn_tb_cvs_model::attach();
