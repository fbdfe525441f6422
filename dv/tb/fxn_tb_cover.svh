// Requirement cover points

    localparam bit [7:0] CoverOpCopy = 8'h19;

    int unsigned cover_hits[string];
    bit cover_cq_full[int];

    // Name the cover points in report order
    function void cover_names(ref string names[$]);
      names = '{"nlb_zero", "range_ends_at_nsze_minus_1", "range_one_past_nsze", "copy_fails_at_range_3_of_8",
                "type1_ref_mismatch_later_block", "app_tag_ffff_skips_failing_check",
                "pract_metadata_larger_than_pi", "caw_miscompare", "cq_wraps_while_full"};
    endfunction

    // Points that a test must hit itself
    function void cover_required(string test_name, ref string names[$]);
      names = {};
      case (test_name)
        "nlb_zero": names = '{"nlb_zero"};
        "lba_range": names = '{"range_ends_at_nsze_minus_1", "range_one_past_nsze"};
        "copy_fail_pi", "copy_fail_read", "copy_fail_nsze", "copy_fail_write": names = '{"copy_fails_at_range_3_of_8"};
        "pi_type1": names = '{"type1_ref_mismatch_later_block", "app_tag_ffff_skips_failing_check"};
        "pi_pract": names = '{"pract_metadata_larger_than_pi"};
        "caw": names = '{"caw_miscompare"};
        "cq_wrap_full": names = '{"cq_wraps_while_full"};
        default: ;
      endcase
    endfunction

    function void cover_hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
      if (verbosity > 1) note($sformatf("cover point %s hit", name));
    endfunction

    // Count a CQE that wraps a CQ whose last CQE left it full
    // The head is the one the host had rung when each CQE was seen, so a head doorbell that
    // races a CQE write can only hide a hit, never make one.
    function void cover_cqe(int cqid, int unsigned index);
      fxn_tb_cq cq = cqs[cqid];
      if (index == 0 && cover_cq_full.exists(cqid) && cover_cq_full[cqid]) cover_hit("cq_wraps_while_full");
      cover_cq_full[cqid] = (index + 2) % cq.entries == cq.head_rung;
    endfunction

    // Check whether any block of a command carried the escape Application Tag over a failing check
    function bit cover_escape_skipped(fxn_tb_cmd cmd);
      fxn_tb_namespace space = namespaces[cmd.ns_index];
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        fxn_pkg::pi_ctl_t ctl = pi_control(cmd, b, 0);
        fxn_tb_pi_ref_pkg::pi_byte_q_t data;
        fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
        fxn_tb_pi_ref_pkg::pi_byte_q_t meta_out;
        fxn_tb_pi_ref_pkg::pi_fields_t fields;
        fxn_pkg::pi_err_t errors;
        bytes_t image;

        // Take the block as the checks see it
        if (ctl.mode != fxn_pkg::PI_CHECK || !(ctl.chk_guard || ctl.chk_app || ctl.chk_ref)) return 0;
        if (cmd.opcode == OpWrite) begin
          if (b >= cmd.write_image.size()) return 0;
          image = cmd.write_image[b];
        end else begin
          if (b >= cmd.old_image.size() || cmd.old_dealloc[b]) continue;
          image = cmd.old_image[b];
        end
        if (image.size() < cmd.block_bytes + cmd.media_md) continue;
        for (int unsigned i = 0; i < cmd.block_bytes; i++) data.push_back(image[i]);
        for (int unsigned i = 0; i < cmd.media_md; i++) meta.push_back(image[cmd.block_bytes+i]);
        fields = fxn_tb_pi_ref_pkg::pi_unpack(meta, space.guard32);
        if (!fxn_tb_pi_ref_pkg::pi_escaped(fields, ctl.pi_type, space.guard32)) continue;

        // Put the expected tag in place of the escape and check again
        fields.app_tag = ctl.app_tag;
        fxn_tb_pi_ref_pkg::pi_pack(meta, fields, space.guard32);
        errors = fxn_tb_pi_ref_pkg::pi_ref_block(data, meta, ctl, meta_out);
        if (errors.guard || errors.app || errors.ref_tag) return 1;
      end
      return 0;
    endfunction

    // Count the corner cases of one completed command
    function void cover_command(fxn_tb_cmd cmd, bit [14:0] status, bit [31:0] dw[4]);
      fxn_tb_namespace space;
      bit ranged = cmd.opcode inside {OpRead, OpWrite, OpCompare, 8'h04, 8'h08, 8'h0C};

      if (cmd.opcode == CoverOpCopy && cmd.detail != null && cmd.detail.ranges.size() == 8 &&
          status != StSuccess && dw[0] == 3)
        cover_hit("copy_fails_at_range_3_of_8");
      if (cmd.opcode == OpCompare && cmd.fuse == 2'b01 && status == StCompareFailure)
        cover_hit("caw_miscompare");
      if (!ranged || cmd.nsid < 1 || cmd.nsid > NamespaceCount) return;
      space = namespaces[cmd.nsid-1];
      if (!space.valid) return;

      // Range ends
      if (cmd.slba + cmd.nlb == space.nsze - 1 && status == StSuccess) cover_hit("range_ends_at_nsze_minus_1");
      if (cmd.slba + cmd.nlb == space.nsze && status == StLbaRange) cover_hit("range_one_past_nsze");
      if (cmd.nlb == 0 && status == StSuccess && cmd.opcode inside {OpRead, OpWrite, OpCompare})
        cover_hit("nlb_zero");

      // Protection
      if (space.pi_type == 0 || !cmd.validated) return;
      if (space.pi_type == 1 && status == StRefTagCheck && cmd.pi_fail_block > 0)
        cover_hit("type1_ref_mismatch_later_block");
      if (status != StSuccess || !(cmd.opcode inside {OpRead, OpWrite})) return;
      if (cmd.prinfo[3] && space.md_bytes > space.pi_bytes()) cover_hit("pract_metadata_larger_than_pi");
      if (!(cmd.opcode == OpWrite && cmd.prinfo[3]) && cover_escape_skipped(cmd))
        cover_hit("app_tag_ffff_skips_failing_check");
    endfunction

    // Print every point, and fail a test that missed its own
    function void cover_report(string test_name);
      string names[$];
      cover_names(names);
      foreach (names[i]) $display("COVER %s %0d", names[i], cover_hits.exists(names[i]) ? cover_hits[names[i]] : 0);
      cover_required(test_name, names);
      foreach (names[i])
      if (!cover_hits.exists(names[i])) fail($sformatf("test %s never hit its cover point %s", test_name, names[i]));
    endfunction
