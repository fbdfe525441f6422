// Decode unit testbench

`timescale 1ns / 1ps

module tb_decode;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_NS = CFG.num_ns;
  localparam int NUM_QP = CFG.num_qp;
  localparam int NUM_SLOT = CFG.num_slot;
  localparam int TEST_SQS = 5;
  localparam int TEST_NS = 16;
  localparam logic [7:0] SC_ATOMIC_UNIT = 8'h14;

  logic clk;
  logic rst_n;
  logic ctrl_en;
  ns_cfg_t ns_cfg[NUM_NS];
  io_cfg_t io_cfg;
  logic [NUM_QP-1:0] sq_deleting;
  logic sqe_valid;
  logic sqe_ready;
  sqe_t sqe;
  logic ctx_valid;
  cmd_ctx_t ctx;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic admin_valid;
  logic admin_ready;
  admin_cmd_t admin;
  logic adm_valid;
  logic adm_ready;
  adm_req_t adm;
  logic [NUM_QP-1:0] fused_held;

  fxn_decode #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(sq_deleting),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .adm_valid(adm_valid),
      .adm_ready(adm_ready),
      .adm(adm),
      .fused_held(fused_held)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef enum int {
    OUT_NONE,
    OUT_CPL,
    OUT_ADMIN,
    OUT_ADM
  } outcome_e;

  typedef struct {
    outcome_e kind;
    status_t status;
    logic [SQE_W-1:0] sqe;
    int ns;
    longint bytes;
    longint blocks;
    longint data_bytes;
    longint meta_bytes;
    int sqid;
    bit is_write;
    bit fused;
    int second;
    bit paired_write;
    logic [3:0] prinfo;
    longint ctx_cycle;
    bit ctx_seen;
    bit busy;
  } expect_t;

  typedef struct {
    bit valid;
    int slot;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    bit failed;
    status_t status;
    longint data_bytes;
    longint meta_bytes;
  } held_t;

  // Result of the checks of one entry taken on its own
  typedef struct {
    bit failed;
    status_t status;
    bit data;
    bit flush_all;
    bit pi_on;
    bit too_large;
    longint blocks;
    longint data_bytes;
    longint meta_bytes;
  } verdict_t;

  expect_t expected[NUM_SLOT];
  held_t held[TEST_SQS];
  int sq_tenant[TEST_SQS];
  int free_slots[$];
  longint cycle;
  int errors;
  int outcome_count[outcome_e];
  int cpl_count_by_sc[int];
  int ready_pct;
  int issued;
  int pairs_admitted;
  bit send_valid;
  sqe_t send_entry;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic status_t st(input logic [7:0] sc, input bit dnr);
    return make_status(SCT_GENERIC, sc, dnr);
  endfunction

  // Expect one outcome for a slot
  task automatic expect_outcome(input int slot, input outcome_e kind, input status_t status);
    if (expected[slot].kind != OUT_NONE) begin
      fail($sformatf("model: slot %0d already has an outcome pending", slot));
    end
    expected[slot].kind   = kind;
    expected[slot].status = status;
  endtask

  // Checks of one entry on its own, in the order of the validation table
  function automatic verdict_t judge(input sqe_t entry);
    verdict_t verdict;
    logic [7:0] opcode;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic [3:0] prinfo;
    logic [79:0] initial_ref;
    ns_cfg_t ns;
    longint block_bytes;
    longint md;
    longint pi_size;
    longint granule;
    longint offset;
    logic [64:0] range_end;
    bit pract;
    bit ref_check;
    bit ref_ok;
    bit verify;
    bit ranged;
    bit copy;
    bit dsm;
    bit dsm_list;
    logic [3:0] desfmt;
    logic [3:0] prinfor;

    opcode = entry.sqe[7:0];
    nsid = entry.sqe[63:32];
    slba = entry.sqe[383:320];
    nlb = entry.sqe[399:384];
    prinfo = entry.sqe[413:410];
    pract = prinfo[3];
    ref_check = prinfo[0];
    verdict = '{default: 0};
    verdict.data = (opcode == 8'h01 || opcode == 8'h02 || opcode == 8'h05);
    verdict.flush_all = (opcode == 8'h00 && nsid == 32'hFFFF_FFFF);
    verify = (opcode == 8'h0C);
    ranged = verdict.data || verify || opcode == 8'h08 || opcode == 8'h04;
    copy = (opcode == 8'h19);
    dsm = (opcode == 8'h09);
    dsm_list = dsm && entry.sqe[354];
    desfmt = entry.sqe[395:392];
    prinfor = entry.sqe[399:396];
    ns = '0;
    if (nsid >= 1 && nsid <= NUM_NS) ns = ns_cfg[nsid-1];
    verdict.blocks = longint'(nlb) + 1;
    block_bytes = ns.lba_4k ? 4096 : 512;
    md = longint'(ns.md_bytes);
    pi_size = ns.guard32 ? 16 : 8;
    verdict.pi_on = (verdict.data || verify) && ns.pi_type != 0;
    range_end = {1'b0, slba} + 65'(verdict.blocks);

    // Type 1 initial reference tag against SLBA, 32 or 80 bits wide
    initial_ref = {entry.sqe[79:64], entry.sqe[127:96], entry.sqe[479:448]};
    ref_ok = ns.guard32 ? (initial_ref == {16'h0, slba}) : (initial_ref[31:0] == slba[31:0]);

    // Metadata leaves the host transfer when PRACT is set and it holds only the PI
    verdict.data_bytes = 0;
    verdict.meta_bytes = 0;
    if (copy) begin
      verdict.data_bytes = (longint'(entry.sqe[391:384]) + 1) * ((desfmt == 4'h1) ? 40 : 32);
    end else if (dsm_list) begin
      verdict.data_bytes = (longint'(entry.sqe[327:320]) + 1) * 16;
    end else if (verdict.data) begin
      if (verdict.pi_on && pract && md == pi_size) begin
        verdict.data_bytes = verdict.blocks * block_bytes;
      end else if (ns.extended) begin
        verdict.data_bytes = verdict.blocks * (block_bytes + md);
      end else begin
        verdict.data_bytes = verdict.blocks * block_bytes;
        verdict.meta_bytes = verdict.blocks * md;
      end
    end

    // Fused size limit, from ACWU and the lock granules counted from NABO
    granule = longint'(1) << ns.granule_shift;
    offset = (longint'(slba[31:0]) - longint'(ns.nabo)) & (granule - 1);
    verdict.too_large = (nlb > ns.acwu) || (offset + verdict.blocks > 2 * granule);

    verdict.failed = 1'b1;
    if (!ranged && opcode != 8'h00 && !copy && !dsm) begin
      verdict.status = st(SC_INVALID_OPCODE, 1'b1);
    end else if (!verdict.flush_all && (nsid == 0 || nsid > NUM_NS || !ns.valid ||
                                        int'(ns.tenant) != int'(entry.tenant))) begin
      verdict.status = st(SC_INVALID_NS_FORMAT, 1'b1);
    end else if (!verdict.flush_all && (md % 8 != 0 || md > 64 ||
                                        (ns.pi_type != 0 && md < pi_size))) begin
      verdict.status = st(SC_INVALID_NS_FORMAT, 1'b1);
    end else if (entry.sqe[15:14] == 3) begin
      verdict.status = st(SC_INVALID_FIELD, 1'b1);
    end else if (copy && (!(desfmt inside {4'h0, 4'h1}) ||
                          (ns.pi_type != 0 && desfmt != (ns.guard32 ? 4'h1 : 4'h0)))) begin
      verdict.status = st(SC_INVALID_FIELD, 1'b1);
    end else if (copy && entry.sqe[391:384] > ns.msrc) begin
      verdict.status = make_status(SCT_CMD_SPECIFIC, SC_CMD_SIZE_LIMIT, 1'b1);
    end else if (ns.pi_type != 0 && ((opcode inside {8'h05, 8'h0C} && pract) ||
                                     (verdict.pi_on && ((ns.pi_type == 3 && ref_check) ||
                                                        (ns.pi_type == 1 && ref_check && !ref_ok))))) begin
      verdict.status = make_status(SCT_CMD_SPECIFIC, SC_INVALID_PI, 1'b1);
    end else if (copy && ns.pi_type != 0 && ((ns.pi_type == 3 && (ref_check || prinfor[0])) ||
                                             (ns.pi_type == 1 && ref_check && !ref_ok))) begin
      verdict.status = make_status(SCT_CMD_SPECIFIC, SC_INVALID_PI, 1'b1);
    end else if ((copy || dsm_list) && entry.sqe[193:192] != 0) begin
      verdict.status = st(SC_PRP_OFFSET, 1'b1);
    end else if (ranged && range_end > 65'(ns.nsze)) begin
      verdict.status = st(SC_LBA_RANGE, 1'b1);
    end else if (verdict.data && verdict.data_bytes > (longint'(4096) << io_cfg.mdts)) begin
      verdict.status = st(SC_INVALID_FIELD, 1'b1);
    end else if (verdict.data && entry.sqe[15:14] == 0 && entry.sqe[193:192] != 0) begin
      verdict.status = st(SC_PRP_OFFSET, 1'b1);
    end else if (verdict.data && md > 0 && !ns.extended && !(verdict.pi_on && pract && md == pi_size)
                 && (entry.sqe[129:128] != 0 || (entry.sqe[15:14] == 2 && entry.sqe[130] != 0))) begin
      verdict.status = st(SC_INVALID_FIELD, 1'b1);
    end else begin
      verdict.failed = 1'b0;
      verdict.status = STATUS_SUCCESS;
    end
    return verdict;
  endfunction

  function automatic bit pi_namespace(input sqe_t entry);
    logic [31:0] nsid;
    nsid = entry.sqe[63:32];
    return (nsid >= 1) && (nsid <= NUM_NS) && (ns_cfg[nsid-1].pi_type != 0);
  endfunction

  task automatic expect_admission(input int slot, input sqe_t entry, input verdict_t verdict);
    logic [31:0] nsid;
    nsid = entry.sqe[63:32];
    expect_outcome(slot, OUT_ADM, STATUS_SUCCESS);
    expected[slot].ns = verdict.flush_all ? 0 : int'(nsid) - 1;
    expected[slot].is_write = (entry.sqe[7:0] == 8'h01);
    expected[slot].blocks = verdict.data ? verdict.blocks : 0;
    expected[slot].data_bytes = verdict.data_bytes;
    expected[slot].meta_bytes = verdict.meta_bytes;
    expected[slot].bytes = verdict.data_bytes + verdict.meta_bytes;
    // A Write Zeroes keeps PRINFO on a PI namespace for the PI it generates
    expected[slot].prinfo = (verdict.pi_on || (entry.sqe[7:0] == 8'h08 && pi_namespace(entry))) ?
        entry.sqe[413:410] : 4'h0;
  endtask

  // Model of the checks, in the order of the specification
  task automatic model_entry(input sqe_t entry);
    logic [7:0] opcode;
    logic [1:0] fuse;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    int q;
    int slot;
    verdict_t verdict;

    opcode = entry.sqe[7:0];
    fuse = entry.sqe[9:8];
    nsid = entry.sqe[63:32];
    slba = entry.sqe[383:320];
    nlb = entry.sqe[399:384];
    q = int'(entry.qid);
    slot = int'(entry.slot);
    expected[slot].busy = 1'b1;
    expected[slot].ctx_seen = 1'b0;
    expected[slot].sqe = entry.sqe;
    expected[slot].sqid = q;
    expected[slot].kind = OUT_NONE;
    expected[slot].fused = 1'b0;
    expected[slot].second = -1;
    expected[slot].paired_write = 1'b0;
    expected[slot].prinfo = '0;

    if (q == 0) begin
      expect_outcome(slot, OUT_ADMIN, STATUS_SUCCESS);
      return;
    end

    // Resolve a held first command
    if (held[q].valid) begin
      held[q].valid = 1'b0;
      if (fuse == 2'b10 && opcode == 8'h01 && nsid == held[q].nsid && slba == held[q].slba &&
          nlb == held[q].nlb) begin
        verdict = judge(entry);
        if (held[q].failed) begin
          expect_outcome(held[q].slot, OUT_CPL, held[q].status);
          expect_outcome(slot, OUT_CPL, st(SC_ABORT_FAILED_FUSED, 1'b0));
        end else if (verdict.failed) begin
          expect_outcome(held[q].slot, OUT_CPL, st(SC_ABORT_FAILED_FUSED, 1'b0));
          expect_outcome(slot, OUT_CPL, verdict.status);
        end else if (verdict.too_large) begin
          expect_outcome(held[q].slot, OUT_CPL, st(SC_ATOMIC_UNIT, 1'b1));
          expect_outcome(slot, OUT_CPL, st(SC_ATOMIC_UNIT, 1'b1));
        end else begin
          expect_admission(held[q].slot, entry, verdict);
          // Give the Compare its own host bytes, and the admission the Write's
          expected[held[q].slot].data_bytes = held[q].data_bytes;
          expected[held[q].slot].meta_bytes = held[q].meta_bytes;
          expected[slot].paired_write = 1'b1;
          expected[slot].ns = expected[held[q].slot].ns;
          expected[slot].data_bytes = verdict.data_bytes;
          expected[slot].meta_bytes = verdict.meta_bytes;
          expected[held[q].slot].fused = 1'b1;
          expected[held[q].slot].second = slot;
          expected[held[q].slot].is_write = 1'b1;
          expected[held[q].slot].prinfo = verdict.pi_on ? expected[held[q].slot].sqe[413:410] : '0;
          pairs_admitted++;
        end
        return;
      end
      expect_outcome(held[q].slot, OUT_CPL, st(SC_ABORT_MISSING_FUSED, 1'b0));
    end

    if (fuse == 2'b11 || (fuse == 2'b01 && opcode != 8'h05)) begin
      expect_outcome(slot, OUT_CPL, st(SC_INVALID_FIELD, 1'b1));
      return;
    end
    if (fuse == 2'b10) begin
      expect_outcome(slot, OUT_CPL, st(SC_ABORT_MISSING_FUSED, 1'b0));
      return;
    end
    if (fuse == 2'b01) begin
      if (entry.at_tail || !ctrl_en || sq_deleting[q]) begin
        expect_outcome(slot, OUT_CPL, st(SC_ABORT_MISSING_FUSED, 1'b0));
      end else begin
        verdict = judge(entry);
        held[q] = '{
            valid: 1'b1,
            slot: slot,
            nsid: nsid,
            slba: slba,
            nlb: nlb,
            failed: verdict.failed,
            status: verdict.status,
            data_bytes: verdict.data_bytes,
            meta_bytes: verdict.meta_bytes
        };
        expected[slot].kind = OUT_NONE;
      end
      return;
    end

    verdict = judge(entry);
    if (verdict.failed) begin
      expect_outcome(slot, OUT_CPL, verdict.status);
      return;
    end
    expect_admission(slot, entry, verdict);
  endtask

  // Build a random entry
  function automatic sqe_t random_entry(input int q, input int slot);
    sqe_t entry;
    logic [7:0] opcode;
    logic [1:0] fuse;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    int pick;
    entry = '0;
    for (int w = 0; w < 16; w++) entry.sqe[w*32+:32] = $urandom();
    pick = $urandom_range(0, 99);
    opcode = (pick < 40) ? 8'h02 : (pick < 75) ? 8'h01 : (pick < 85) ? 8'h00 :
        (pick < 93) ? 8'h05 : 8'($urandom_range(0, 255));
    pick = $urandom_range(0, 99);
    fuse = (pick < 78) ? 2'b00 : (pick < 88) ? 2'b01 : (pick < 97) ? 2'b10 : 2'b11;
    if (fuse == 2'b01 && $urandom_range(0, 3) != 0) opcode = 8'h05;
    pick = $urandom_range(0, 99);
    nsid = (pick < 80) ? 32'($urandom_range(1, TEST_NS)) : (pick < 85) ? 32'hFFFF_FFFF :
        (pick < 90) ? 32'd0 : (pick < 95) ? 32'($urandom_range(10, NUM_NS + 2)) : $urandom();
    pick = $urandom_range(0, 99);
    nlb = (pick < 60) ?
        16'($urandom_range(0, 15)) : (pick < 90) ? 16'($urandom_range(0, 300)) : 16'($urandom());
    pick = $urandom_range(0, 99);
    slba = (pick < 70) ? 64'($urandom_range(0, 1100)) : (pick < 85) ?
        64'h0000_FFFF_FFFF_FFF0 - 64'($urandom_range(0, 40)) : (pick < 95) ?
        64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(0, 40)) : {$urandom(), $urandom()};
    entry.sqe[7:0] = opcode;
    entry.sqe[9:8] = fuse;
    entry.sqe[15:14] = ($urandom_range(0, 19) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
    entry.sqe[63:32] = nsid;
    if ($urandom_range(0, 9) != 0) entry.sqe[129:128] = 2'b00;
    if ($urandom_range(0, 9) != 0) entry.sqe[193:192] = 2'b00;
    entry.sqe[383:320] = slba;
    entry.sqe[399:384] = nlb;

    // Give most initial reference tags the low bits of SLBA, so Type 1 checks pass
    pick = $urandom_range(0, 99);
    if (pick < 60) begin
      entry.sqe[479:448] = slba[31:0];
      entry.sqe[127:96]  = slba[63:32];
      entry.sqe[79:64]   = '0;
    end else if (pick < 70) begin
      entry.sqe[479:448] = slba[31:0];
    end
    if ($urandom_range(0, 2) == 0) entry.sqe[413:410] = 4'h0;
    entry.qid = qid_t'(q);
    entry.index = qidx_t'($urandom());
    entry.slot = slot_t'(slot);
    entry.tenant = tenant_t'(sq_tenant[q]);
    entry.cqid = qid_t'(q);
    entry.at_tail = ($urandom_range(0, 7) == 0);
    return entry;
  endfunction

  // Make the next entry of an SQ the partner of its held first
  function automatic sqe_t partner_of(input sqe_t entry, input int q);
    entry.sqe[7:0] = 8'h01;
    entry.sqe[9:8] = 2'b10;
    entry.sqe[63:32] = held[q].nsid;
    entry.sqe[383:320] = held[q].slba;
    entry.sqe[399:384] = held[q].nlb;
    return entry;
  endfunction

  // Watch the context broadcast
  always @(posedge clk) begin
    if (rst_n && ctx_valid) begin
      int slot;
      slot = int'(ctx.slot);
      if (!expected[slot].busy) begin
        fail($sformatf("context for idle slot %0d", slot));
      end else begin
        if (expected[slot].ctx_seen) fail($sformatf("second context for slot %0d", slot));
        expected[slot].ctx_seen  = 1'b1;
        expected[slot].ctx_cycle = cycle;
        if (int'(ctx.sqid) != expected[slot].sqid || ctx.cid != expected[slot].sqe[31:16] ||
            ctx.nsid != expected[slot].sqe[63:32] || ctx.prp1 != expected[slot].sqe[255:192] ||
            ctx.prp2 != expected[slot].sqe[319:256] || ctx.mptr != expected[slot].sqe[191:128] ||
            ctx.slba != expected[slot].sqe[383:320] || ctx.nlb != expected[slot].sqe[399:384] ||
            ctx.cdw13 != expected[slot].sqe[447:416] || ctx.opcode != expected[slot].sqe[7:0]) begin
          fail($sformatf("context fields of slot %0d differ", slot));
        end
        if (expected[slot].kind == OUT_ADM && ctx.prinfo != expected[slot].prinfo) begin
          fail($sformatf(
               "context PRINFO of slot %0d is %h, expected %h",
               slot,
               ctx.prinfo,
               expected[slot].prinfo
               ));
        end
        if ((expected[slot].kind == OUT_ADM || expected[slot].paired_write) &&
            (longint'(ctx.data_bytes) != expected[slot].data_bytes ||
             longint'(ctx.meta_bytes) != expected[slot].meta_bytes ||
             int'(ctx.ns) != expected[slot].ns)) begin
          fail($sformatf(
               "context byte counts of slot %0d: %0d/%0d, expected %0d/%0d",
               slot,
               ctx.data_bytes,
               ctx.meta_bytes,
               expected[slot].data_bytes,
               expected[slot].meta_bytes
               ));
        end
      end
    end
  end

  // Check one outcome against the model
  task automatic take_outcome(input int slot, input outcome_e kind, input status_t status);
    if (!expected[slot].busy || expected[slot].kind == OUT_NONE) begin
      fail($sformatf("unexpected %s for slot %0d", kind.name(), slot));
      return;
    end
    if (!expected[slot].ctx_seen || expected[slot].ctx_cycle >= cycle) begin
      fail($sformatf("slot %0d left before its context broadcast", slot));
    end
    if (expected[slot].kind != kind) begin
      fail($sformatf(
           "slot %0d went to %s, expected %s (status %h)",
           slot,
           kind.name(),
           expected[slot].kind.name(),
           expected[slot].status
           ));
    end else if (kind == OUT_CPL && status != expected[slot].status) begin
      fail($sformatf("slot %0d status %h, expected %h", slot, status, expected[slot].status));
    end
    outcome_count[kind]++;
    if (kind == OUT_CPL) cpl_count_by_sc[int'(status.sc)]++;
    expected[slot].busy = 1'b0;
    expected[slot].kind = OUT_NONE;
    free_slots.push_back(slot);
  endtask

  // Drain outputs with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready   <= 1'b0;
      admin_ready <= 1'b0;
      adm_ready   <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        take_outcome(int'(cpl.slot), OUT_CPL, cpl.status);
        if (cpl.dw0 != 0) fail("completion with nonzero DW0");
      end
      if (admin_valid && admin_ready) begin
        if (expected[int'(admin.slot)].sqe != admin.sqe) fail("admin entry differs");
        take_outcome(int'(admin.slot), OUT_ADMIN, STATUS_SUCCESS);
      end
      if (adm_valid && adm_ready) begin
        int slot;
        slot = int'(adm.slot);
        if (expected[slot].kind == OUT_ADM &&
            (int'(adm.ns) != expected[slot].ns || longint'(adm.bytes) != expected[slot].bytes ||
             longint'(adm.blocks) != expected[slot].blocks || int'(adm.sqid) != expected[slot].sqid ||
             adm.is_write != expected[slot].is_write || adm.fused != expected[slot].fused ||
             (adm.fused && int'(adm.second_slot) != expected[slot].second))) begin
          fail($sformatf("admission request of slot %0d differs", slot));
        end
        if (expected[slot].kind == OUT_ADM && expected[slot].fused) begin
          int second;
          second = expected[slot].second;
          if (!expected[second].busy) fail($sformatf("second slot %0d is not busy", second));
          expected[second].busy = 1'b0;
          free_slots.push_back(second);
        end
        take_outcome(slot, OUT_ADM, STATUS_SUCCESS);
      end
      cpl_ready   <= ($urandom_range(1, 100) <= ready_pct);
      admin_ready <= ($urandom_range(1, 100) <= ready_pct);
      adm_ready   <= ($urandom_range(1, 100) <= ready_pct);
    end
  end

  // Send entries, the model runs at each handshake
  task automatic send(input sqe_t entry);
    send_valid = 1'b1;
    send_entry = entry;
    @(posedge clk);
    while (!sqe_ready) @(posedge clk);
    model_entry(entry);
    issued++;
    send_valid = 1'b0;
  endtask

  // Build a clean I/O entry for SQ 1, whose tenant owns namespaces 10 to 16
  function automatic sqe_t io_entry(input logic [7:0] opcode, input int nsid, input longint slba,
                                    input int nlb, input logic [3:0] prinfo);
    sqe_t entry;
    entry = '0;
    entry.sqe[7:0] = opcode;
    entry.sqe[31:16] = 16'($urandom());
    entry.sqe[63:32] = 32'(nsid);
    entry.sqe[191:128] = 64'h0000_0001_0000_0000;
    entry.sqe[255:192] = 64'h0000_0002_0000_0000;
    entry.sqe[383:320] = 64'(slba);
    entry.sqe[399:384] = 16'(nlb);
    entry.sqe[413:410] = prinfo;
    entry.sqe[479:448] = 32'(slba);
    entry.sqe[127:96] = 32'(slba >> 32);
    entry.qid = qid_t'(1);
    entry.tenant = tenant_t'(sq_tenant[1]);
    entry.cqid = qid_t'(1);
    return entry;
  endfunction

  // Send an entry whose status is known from the specification, and check the model agrees
  task automatic directed(input string name, input sqe_t entry, input logic [2:0] sct,
                          input logic [7:0] sc, input longint meta_bytes);
    verdict_t verdict;
    status_t  want;
    want = (sc == SC_SUCCESS) ? STATUS_SUCCESS : make_status(sct, sc, 1'b1);
    verdict = judge(entry);
    if (verdict.status != want || (!verdict.failed && verdict.meta_bytes != meta_bytes)) begin
      fail($sformatf(
           "%s: model gives status %h and %0d metadata bytes, the case expects %h and %0d",
           name,
           verdict.status,
           verdict.meta_bytes,
           want,
           meta_bytes
           ));
    end
    while (free_slots.size() == 0) @(posedge clk);
    entry.slot = slot_t'(free_slots.pop_front());
    send(entry);
  endtask

  // Send a Compare and Write pair and check the model's outcome for both
  task automatic directed_pair(input string name, input sqe_t first, input sqe_t second,
                               input logic [7:0] first_sc, input logic [7:0] second_sc);
    int first_slot;
    int second_slot;
    first.sqe[9:8]  = 2'b01;
    second.sqe[9:8] = 2'b10;
    while (free_slots.size() < 2) @(posedge clk);
    first_slot  = free_slots.pop_front();
    second_slot = free_slots.pop_front();
    first.slot  = slot_t'(first_slot);
    second.slot = slot_t'(second_slot);
    send(first);
    send(second);
    if (first_sc == SC_SUCCESS) begin
      if (expected[first_slot].kind != OUT_ADM || !expected[first_slot].fused ||
          expected[first_slot].second != second_slot) begin
        fail($sformatf("%s: model does not admit the pair", name));
      end
    end else if (expected[first_slot].status.sc != first_sc ||
                 expected[second_slot].status.sc != second_sc) begin
      fail($sformatf(
           "%s: model gives %h and %h, the case expects %h and %h",
           name,
           expected[first_slot].status.sc,
           expected[second_slot].status.sc,
           first_sc,
           second_sc
           ));
    end
    settle();
  endtask

  task automatic send_random(input int count, input int sq_min);
    for (int i = 0; i < count; i++) begin
      int   q;
      sqe_t entry;
      while (free_slots.size() == 0) @(posedge clk);
      q = $urandom_range(sq_min, TEST_SQS - 1);
      entry = random_entry(q, free_slots.pop_front());
      if (held[q].valid && $urandom_range(0, 1) == 0) entry = partner_of(entry, q);
      send(entry);
    end
  endtask

  task automatic settle();
    int waited;
    waited = 0;
    while (waited < 2000) begin
      @(posedge clk);
      waited++;
      if (free_slots.size() + count_held() == NUM_SLOT) break;
    end
  endtask

  function automatic int count_held();
    int count;
    count = 0;
    for (int q = 0; q < TEST_SQS; q++) count += held[q].valid;
    return count;
  endfunction

  // Check that the unit and the model agree on held firsts
  task automatic check_held(input string phase);
    for (int q = 0; q < TEST_SQS; q++) begin
      if (fused_held[q] != held[q].valid) begin
        fail($sformatf(
             "%s: SQ %0d hold is %0b, expected %0b", phase, q, fused_held[q], held[q].valid));
      end
    end
    foreach (expected[s]) begin
      if (expected[s].busy && expected[s].kind != OUT_NONE) begin
        fail($sformatf("%s: slot %0d still waits for its %s", phase, s, expected[s].kind.name()));
      end
    end
  endtask

  // Release every held first of the SQs that now drop them
  task automatic model_drop();
    for (int q = 1; q < TEST_SQS; q++) begin
      if (held[q].valid && (!ctrl_en || sq_deleting[q])) begin
        held[q].valid = 1'b0;
        expect_outcome(held[q].slot, OUT_CPL, st(SC_ABORT_MISSING_FUSED, 1'b0));
      end
    end
  endtask

  initial begin
    errors = 0;
    issued = 0;
    ready_pct = 100;
    send_valid = 1'b0;
    send_entry = '0;
    sqe_valid = 1'b0;
    sqe = '0;
    ctrl_en = 1'b1;
    sq_deleting = '0;
    io_cfg = '0;
    io_cfg.mdts = 4'd6;
    io_cfg.admit_window = 32'h0010_0000;
    for (int s = 0; s < NUM_SLOT; s++) begin
      free_slots.push_back(s);
      expected[s].busy = 1'b0;
      expected[s].kind = OUT_NONE;
    end
    for (int q = 0; q < TEST_SQS; q++) held[q].valid = 1'b0;
    sq_tenant = '{0, 1, 1, 1, 2};

    // Namespaces 1 to 9 cover the formats and ownership cases
    for (int n = 0; n < NUM_NS; n++) ns_cfg[n] = '0;
    ns_cfg[0] = '{valid: 1, tenant: 1, nsze: 48'd1000, default: '0};
    ns_cfg[1] = '{valid: 1, tenant: 1, lba_4k: 1, md_bytes: 8, nsze: 48'd5000, default: '0};
    ns_cfg[2] = '{valid: 1, tenant: 1, md_bytes: 16, extended: 1, nsze: 48'd1200, default: '0};
    ns_cfg[3] = '{valid: 1, tenant: 2, nsze: 48'd3000, default: '0};
    ns_cfg[4] = '{valid: 0, tenant: 1, nsze: 48'd3000, default: '0};
    ns_cfg[5] = '{valid: 1, tenant: 1, pi_type: 1, nsze: 48'd3000, default: '0};
    ns_cfg[6] = '{valid: 1, tenant: 1, md_bytes: 12, nsze: 48'd3000, default: '0};
    ns_cfg[7] = '{
        valid: 1,
        tenant: 1,
        lba_4k: 1,
        md_bytes: 64,
        extended: 1,
        nsze: 48'hFFFF_FFFF_FFFF,
        default: '0
    };
    ns_cfg[8] = '{valid: 1, tenant: 2, md_bytes: 72, nsze: 48'd900, default: '0};

    // Namespaces 10 to 16 carry protection information and fused size limits
    ns_cfg[9] = '{
        valid: 1,
        tenant: 1,
        md_bytes: 8,
        pi_type: 1,
        nsze: 48'd3000,
        acwu: 16'd7,
        granule_shift: 5'd3,
        default: '0
    };
    ns_cfg[10] = '{
        valid: 1,
        tenant: 1,
        lba_4k: 1,
        md_bytes: 16,
        extended: 1,
        pi_type: 1,
        guard32: 1,
        nsze: 48'hFFFF_FFFF_FFFF,
        acwu: 16'd31,
        granule_shift: 5'd4,
        nabo: 16'd5,
        default: '0
    };
    ns_cfg[11] = '{
        valid: 1,
        tenant: 1,
        md_bytes: 16,
        pi_type: 3,
        nsze: 48'd3000,
        acwu: 16'd300,
        granule_shift: 5'd8,
        default: '0
    };
    ns_cfg[12] = '{
        valid: 1,
        tenant: 1,
        md_bytes: 8,
        pi_type: 2,
        guard32: 1,
        nsze: 48'd3000,
        default: '0
    };
    ns_cfg[13] = '{
        valid: 1,
        tenant: 1,
        md_bytes: 64,
        extended: 1,
        pi_type: 2,
        guard32: 1,
        nsze: 48'd3000,
        acwu: 16'd15,
        granule_shift: 5'd2,
        nabo: 16'd1,
        default: '0
    };
    ns_cfg[14] = '{
        valid: 1,
        tenant: 1,
        lba_4k: 1,
        md_bytes: 8,
        pi_type: 3,
        nsze: 48'd5000,
        acwu: 16'hFFFF,
        granule_shift: 5'd20,
        default: '0
    };
    ns_cfg[15] = '{
        valid: 1,
        tenant: 1,
        md_bytes: 24,
        pi_type: 1,
        nsze: 48'd1200,
        acwu: 16'd63,
        granule_shift: 5'd6,
        default: '0
    };

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    $display("[%0d] random: 3000 entries, ready high", cycle);
    send_random(3000, 0);
    settle();
    check_held("random");

    $display("[%0d] backpressure: 3000 entries, ready 40%%", cycle);
    ready_pct = 40;
    for (int m = 0; m < 4; m++) begin
      // Drain before MDTS changes, because the unit reads it at its last stage and the model at
      // the handshake
      settle();
      io_cfg.mdts = 4'(m * 2);
      send_random(750, 0);
    end
    settle();
    check_held("backpressure");
    ready_pct   = 100;
    io_cfg.mdts = 4'd5;

    $display("[%0d] deletion: SQ 2 deleting with held firsts", cycle);
    for (int r = 0; r < 20; r++) begin
      sqe_t entry;
      entry = random_entry(2, free_slots.pop_front());
      entry.sqe[7:0] = 8'h05;
      entry.sqe[9:8] = 2'b01;
      entry.at_tail = 1'b0;
      send(entry);
      repeat (8) @(posedge clk);
      sq_deleting[2] = 1'b1;
      model_drop();
      settle();
      check_held("deletion");
      sq_deleting[2] = 1'b0;
      send_random(20, 1);
    end
    settle();
    check_held("deletion traffic");

    $display("[%0d] controller reset: held firsts dropped", cycle);
    for (int q = 1; q < TEST_SQS; q++) begin
      sqe_t entry;
      entry = random_entry(q, free_slots.pop_front());
      entry.sqe[7:0] = 8'h05;
      entry.sqe[9:8] = 2'b01;
      entry.at_tail = 1'b0;
      send(entry);
    end
    repeat (8) @(posedge clk);
    check_held("before reset");
    ctrl_en = 1'b0;
    model_drop();
    settle();
    check_held("dropped on reset");
    send_random(200, 0);
    settle();
    check_held("controller reset");
    ctrl_en = 1'b1;
    send_random(500, 0);
    settle();
    check_held("after reset");

    $display("[%0d] protection information: directed cases on namespaces 10 to 16", cycle);
    begin
      sqe_t entry;
      directed("type 1, reference check, tag equal to SLBA", io_entry(8'h02, 10, 100, 3, 4'h7),
               SCT_GENERIC, SC_SUCCESS, 32);
      entry = io_entry(8'h02, 10, 100, 3, 4'h7);
      entry.sqe[479:448] = 32'd101;
      directed("type 1, reference check, tag off by one", entry, SCT_CMD_SPECIFIC, SC_INVALID_PI,
               0);
      entry.sqe[413:410] = 4'h6;
      directed("type 1, tag off by one, no reference check", entry, SCT_GENERIC, SC_SUCCESS, 32);
      directed("type 1, PRACT with 8 bytes of metadata", io_entry(8'h01, 10, 7, 1, 4'hF),
               SCT_GENERIC, SC_SUCCESS, 0);
      entry = io_entry(8'h01, 10, 7, 1, 4'h8);
      entry.sqe[129:128] = 2'b10;
      directed("PRACT strips the metadata, so MPTR is not checked", entry, SCT_GENERIC, SC_SUCCESS,
               0);
      entry = io_entry(8'h02, 11, 64'h0000_0001_0000_0010, 0, 4'h1);
      directed("type 1, 32b Guard, 80-bit tag equal to SLBA", entry, SCT_GENERIC, SC_SUCCESS, 0);
      entry.sqe[64] = 1'b1;
      directed("type 1, 32b Guard, tag bit 64 set", entry, SCT_CMD_SPECIFIC, SC_INVALID_PI, 0);
      entry = io_entry(8'h02, 11, 64'h0000_0001_0000_0010, 0, 4'h1);
      entry.sqe[127:96] = '0;
      directed("type 1, 32b Guard, tag without SLBA bits 63:32", entry, SCT_CMD_SPECIFIC,
               SC_INVALID_PI, 0);
      directed("type 3, reference check", io_entry(8'h02, 12, 10, 0, 4'h1), SCT_CMD_SPECIFIC,
               SC_INVALID_PI, 0);
      directed("type 3, guard and application checks", io_entry(8'h02, 12, 10, 0, 4'h6),
               SCT_GENERIC, SC_SUCCESS, 16);
      directed("type 3, PRACT with more metadata than PI", io_entry(8'h01, 12, 10, 1, 4'h8),
               SCT_GENERIC, SC_SUCCESS, 32);
      directed("32b Guard with 8 bytes of metadata", io_entry(8'h02, 13, 0, 0, 4'h0), SCT_GENERIC,
               SC_INVALID_NS_FORMAT, 0);
      entry = io_entry(8'h02, 14, 20, 2, 4'h7);
      entry.sqe[479:448] = 32'h1234_5678;
      directed("type 2 takes any initial tag", entry, SCT_GENERIC, SC_SUCCESS, 0);
      directed("Compare with PRACT on a PI namespace", io_entry(8'h05, 10, 0, 0, 4'h8),
               SCT_CMD_SPECIFIC, SC_INVALID_PI, 0);
      directed("Write Zeroes with PRACT on a PI namespace", io_entry(8'h08, 10, 40, 7, 4'hF),
               SCT_GENERIC, SC_SUCCESS, 0);
      directed("Write Zeroes with PRACT past NSZE on a PI namespace", io_entry(8'h08, 10, 1 << 40, 7,
               4'h8), SCT_GENERIC, SC_LBA_RANGE, 0);
      directed("Compare without PRACT on a PI namespace", io_entry(8'h05, 16, 0, 0, 4'h7),
               SCT_GENERIC, SC_SUCCESS, 24);
      entry = io_entry(8'h05, 2, 0, 0, 4'hF);
      entry.qid = qid_t'(2);
      entry.tenant = tenant_t'(sq_tenant[2]);
      entry.sqe[479:448] = 32'hFFFF_0000;
      directed("PRINFO ignored without PI", entry, SCT_GENERIC, SC_SUCCESS, 8);
      directed("PI metadata smaller than the PI", io_entry(8'h02, 6, 0, 0, 4'h0), SCT_GENERIC,
               SC_INVALID_NS_FORMAT, 0);
      settle();
      check_held("protection information");

      $display("[%0d] fused pairs: size limits and failing halves", cycle);
      directed_pair("pair inside ACWU", io_entry(8'h05, 10, 2, 3, 4'h0), io_entry(
                    8'h01, 10, 2, 3, 4'h0), SC_SUCCESS, SC_SUCCESS);
      directed_pair("pair of ACWU + 1 blocks across two granules", io_entry(8'h05, 10, 4, 7, 4'h0),
                    io_entry(8'h01, 10, 4, 7, 4'h0), SC_SUCCESS, SC_SUCCESS);
      directed_pair("pair of ACWU + 2 blocks", io_entry(8'h05, 10, 8, 8, 4'h0), io_entry(
                    8'h01, 10, 8, 8, 4'h0), SC_ATOMIC_UNIT, SC_ATOMIC_UNIT);
      directed_pair("pair filling two granules from NABO", io_entry(8'h05, 14, 1, 7, 4'h0),
                    io_entry(8'h01, 14, 1, 7, 4'h0), SC_SUCCESS, SC_SUCCESS);
      directed_pair("pair touching three granules", io_entry(8'h05, 14, 2, 7, 4'h0), io_entry(
                    8'h01, 14, 2, 7, 4'h0), SC_ATOMIC_UNIT, SC_ATOMIC_UNIT);
      directed_pair("Compare out of range", io_entry(8'h05, 10, 2999, 1, 4'h0), io_entry(
                    8'h01, 10, 2999, 1, 4'h0), SC_LBA_RANGE, SC_ABORT_FAILED_FUSED);
      entry = io_entry(8'h01, 10, 40, 0, 4'h0);
      entry.sqe[193:192] = 2'b01;
      directed_pair("Write with a bad PRP offset", io_entry(8'h05, 10, 40, 0, 4'h0), entry,
                    SC_ABORT_FAILED_FUSED, SC_PRP_OFFSET);
      directed_pair("pair with PRACT on the Compare", io_entry(8'h05, 10, 50, 0, 4'h8), io_entry(
                    8'h01, 10, 50, 0, 4'h8), SC_INVALID_PI, SC_ABORT_FAILED_FUSED);
      check_held("fused pairs");

      $display("[%0d] fused pairs: halves that differ in one field", cycle);
      directed_pair("second with another SLBA", io_entry(8'h05, 10, 60, 3, 4'h0), io_entry(
                    8'h01, 10, 64, 3, 4'h0), SC_ABORT_MISSING_FUSED, SC_ABORT_MISSING_FUSED);
      directed_pair("second with another NLB", io_entry(8'h05, 10, 60, 3, 4'h0), io_entry(
                    8'h01, 10, 60, 2, 4'h0), SC_ABORT_MISSING_FUSED, SC_ABORT_MISSING_FUSED);
      directed_pair("second on another namespace", io_entry(8'h05, 10, 60, 3, 4'h0), io_entry(
                    8'h01, 14, 60, 3, 4'h0), SC_ABORT_MISSING_FUSED, SC_ABORT_MISSING_FUSED);
      check_held("mismatched pairs");
    end

    foreach (cpl_count_by_sc[sc])
    $display("  status %02h: %0d completions", sc, cpl_count_by_sc[sc]);
    $display("  %0d fused pairs admitted", pairs_admitted);
    $display("[%0d] %0d entries: %0d completions, %0d admin, %0d admitted", cycle, issued,
             outcome_count[OUT_CPL], outcome_count[OUT_ADMIN], outcome_count[OUT_ADM]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Drive the entry port from one process
  // Back-to-back sends lower and raise the valid line in one time step, and Verilator commits the
  // nonblocking writes of a task in source order, not run order. The send task therefore sets
  // these variables with blocking writes, and only this block drives the port after time zero. The
  // block is placed last so that the processes above keep their random seeds.
  always @(send_valid, send_entry) begin
    sqe_valid <= send_valid;
    sqe <= send_entry;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
