// Decode unit testbench

`timescale 1ns / 1ps

module tb_decode;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_NS = CFG.num_ns;
  localparam int NUM_QP = CFG.num_qp;
  localparam int NUM_SLOT = CFG.num_slot;
  localparam int TEST_SQS = 5;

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
  } held_t;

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

  // Model of the checks, in the order of the specification
  task automatic model_entry(input sqe_t entry);
    logic [7:0] opcode;
    logic [1:0] fuse;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    int q;
    int slot;
    bit rw;
    bit flush_all;
    ns_cfg_t ns;
    longint blocks;
    longint block_bytes;
    longint md;
    logic [64:0] range_end;
    status_t status;
    bit failed;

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

    if (q == 0) begin
      expect_outcome(slot, OUT_ADMIN, STATUS_SUCCESS);
      return;
    end

    // Resolve a held first command
    if (held[q].valid) begin
      held[q].valid = 1'b0;
      if (fuse == 2'b10 && opcode == 8'h01 && nsid == held[q].nsid && slba == held[q].slba &&
          nlb == held[q].nlb) begin
        expect_outcome(held[q].slot, OUT_CPL, st(SC_INVALID_OPCODE, 1'b1));
        expect_outcome(slot, OUT_CPL, st(SC_ABORT_FAILED_FUSED, 1'b0));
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
        held[q] = '{valid: 1'b1, slot: slot, nsid: nsid, slba: slba, nlb: nlb};
        expected[slot].kind = OUT_NONE;
      end
      return;
    end

    rw = (opcode == 8'h01 || opcode == 8'h02);
    flush_all = (opcode == 8'h00 && nsid == 32'hFFFF_FFFF);
    failed = 1'b1;
    ns = '0;
    if (nsid >= 1 && nsid <= NUM_NS) ns = ns_cfg[nsid-1];
    blocks = longint'(nlb) + 1;
    block_bytes = ns.lba_4k ? 4096 : 512;
    md = longint'(ns.md_bytes);
    range_end = {1'b0, slba} + 65'(blocks);
    if (!rw && opcode != 8'h00) begin
      status = st(SC_INVALID_OPCODE, 1'b1);
    end else if (!flush_all && (nsid == 0 || nsid > NUM_NS || !ns.valid ||
                                int'(ns.tenant) != int'(entry.tenant))) begin
      status = st(SC_INVALID_NS_FORMAT, 1'b1);
    end else if (!flush_all && (md % 8 != 0 || md > 64 || ns.pi_type != 0)) begin
      status = st(SC_INVALID_NS_FORMAT, 1'b1);
    end else if (entry.sqe[15:14] != 0) begin
      status = st(SC_INVALID_FIELD, 1'b1);
    end else if (rw && range_end > 65'(ns.nsze)) begin
      status = st(SC_LBA_RANGE, 1'b1);
    end else if (rw && blocks * (block_bytes + (ns.extended ? md : 0)) >
                 (longint'(4096) << io_cfg.mdts)) begin
      status = st(SC_INVALID_FIELD, 1'b1);
    end else if (rw && entry.sqe[193:192] != 0) begin
      status = st(SC_PRP_OFFSET, 1'b1);
    end else if (rw && md > 0 && !ns.extended && entry.sqe[129:128] != 0) begin
      status = st(SC_INVALID_FIELD, 1'b1);
    end else begin
      failed = 1'b0;
    end

    if (failed) begin
      expect_outcome(slot, OUT_CPL, status);
      return;
    end
    expect_outcome(slot, OUT_ADM, STATUS_SUCCESS);
    expected[slot].ns = flush_all ? 0 : int'(nsid) - 1;
    expected[slot].is_write = (opcode == 8'h01);
    expected[slot].blocks = rw ? blocks : 0;
    expected[slot].data_bytes = rw ? blocks * (block_bytes + (ns.extended ? md : 0)) : 0;
    expected[slot].meta_bytes = (rw && !ns.extended) ? blocks * md : 0;
    expected[slot].bytes = expected[slot].data_bytes + expected[slot].meta_bytes;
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
    nsid = (pick < 80) ? 32'($urandom_range(1, 9)) : (pick < 85) ? 32'hFFFF_FFFF : (pick < 90) ?
        32'd0 : (pick < 95) ? 32'($urandom_range(10, NUM_NS + 2)) : $urandom();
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
        if (expected[slot].kind == OUT_ADM &&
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
             adm.is_write != expected[slot].is_write || adm.fused)) begin
          fail($sformatf("admission request of slot %0d differs", slot));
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
    sqe_valid <= 1'b1;
    sqe <= entry;
    @(posedge clk);
    while (!sqe_ready) @(posedge clk);
    model_entry(entry);
    issued++;
    sqe_valid <= 1'b0;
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

    foreach (cpl_count_by_sc[sc])
    $display("  status %02h: %0d completions", sc, cpl_count_by_sc[sc]);
    $display("[%0d] %0d entries: %0d completions, %0d admin, %0d admitted", cycle, issued,
             outcome_count[OUT_CPL], outcome_count[OUT_ADMIN], outcome_count[OUT_ADM]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
