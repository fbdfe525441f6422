// Credit stage unit testbench

module tb_dmov_credit;
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_TENANT = CFG.num_tenant;
  localparam int NUM_CHUNK = CFG.buf_lines / CFG.chunk_lines;
  localparam int COUNT_W = $clog2(CFG.buf_lines) - 2;
  localparam int HOLD_CYCLES = 40;

  typedef logic [15:0] record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tenant_cfg_t tenant_cfg[NUM_TENANT];
  logic append_valid;
  tag_t append_tag;
  tenant_t append_tenant;
  logic [DMOV_NCHUNK_W-1:0] append_need;
  logic [3:0] append_turns;
  logic append_copy;
  record_t append_record;
  logic [COUNT_W-1:0] free_next;
  logic [COUNT_W:0] ring_free_next;
  logic [COUNT_W-1:0] used_next[NUM_TENANT];
  logic [COUNT_W-1:0] kept_next[NUM_TENANT];
  logic pick_valid;
  tenant_t pick_tenant;
  logic [DMOV_NCHUNK_W-1:0] pick_need;
  logic grant_valid;
  record_t grant_record;
  logic [NUM_TENANT-1:0] backlog;

  always #1 clk = ~clk;

  fxn_dmov_credit #(
      .CFG(CFG),
      .RECORD_T(record_t)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .append_valid(append_valid),
      .append_tag(append_tag),
      .append_tenant(append_tenant),
      .append_need(append_need),
      .append_turns(append_turns),
      .append_copy(append_copy),
      .append_charge('0),
      .append_record(append_record),
      .land_done_valid(1'b0),
      .land_done_tag('0),
      .free_next(free_next),
      .ring_free_next(ring_free_next),
      .used_next(used_next),
      .kept_next(kept_next),
      .sink_room(1'b1),
      .copy_room(1'b1),
      .credit_room(1'b1),
      .pick_valid(pick_valid),
      .pick_tenant(pick_tenant),
      .pick_need(pick_need),
      .grant_valid(grant_valid),
      .grant_record(grant_record),
      .backlog(backlog)
  );

  // Pieces as the testbench plans them, and what it expects of each tenant
  typedef struct {
    int tag;
    int tenant;
    int need;
    int turns;
  } plan_t;

  plan_t to_append[$];
  int waiting[NUM_TENANT][$];
  int need_of[int];
  int tenant_of[int];
  int grants[NUM_TENANT];
  int errors = 0;
  int last_tenant = -1;
  int repeats = 0;
  bit check_turns = 0;
  int next_tag = 0;
  int cycle = 0;

  // Chunk counters of the allocator, with every grant freed HOLD_CYCLES later
  localparam int SLOTS = 64;
  int capacity = NUM_CHUNK;
  int held_total = 0;
  int used[NUM_TENANT];
  int release_total[SLOTS];
  int release_tenant[SLOTS][NUM_TENANT];
  int slot;
  int later;

  assign slot  = cycle % SLOTS;
  assign later = (cycle + HOLD_CYCLES) % SLOTS;

  always_comb begin
    free_next = COUNT_W'(capacity - held_total - (pick_valid ? int'(pick_need) : 0) + release_total[slot]);
    ring_free_next = (COUNT_W + 1)'(2 * NUM_CHUNK);
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      used_next[tenant] = COUNT_W'(used[tenant] + ((pick_valid && int'(pick_tenant) == tenant) ?
                                                   int'(pick_need) : 0) - release_tenant[slot][tenant]);
      kept_next[tenant] = '0;
    end
  end

  // Check each pick against the counters and the tenant rule, and each grant against the order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && pick_valid) begin
      int tenant;
      tenant = int'(pick_tenant);
      if (int'(pick_need) > capacity - held_total) begin
        $error("pick of %0d chunks with %0d free", pick_need, capacity - held_total);
        errors++;
      end
      if (used[tenant] != 0 && used[tenant] + int'(pick_need) > int'(tenant_cfg[tenant].credit_cap)) begin
        $error("tenant %0d picked %0d chunks over its cap of %0d with %0d held", tenant, pick_need,
               tenant_cfg[tenant].credit_cap, used[tenant]);
        errors++;
      end
    end
    if (rst_n) begin
      held_total <= capacity - int'(free_next);
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        used[tenant] <= int'(used_next[tenant]);
        release_tenant[slot][tenant] <= 0;
        if (pick_valid && int'(pick_tenant) == tenant) begin
          release_tenant[later][tenant] <= release_tenant[later][tenant] + int'(pick_need);
        end
      end
      release_total[slot] <= 0;
      if (pick_valid) release_total[later] <= release_total[later] + int'(pick_need);
    end
    if (rst_n && grant_valid) begin
      int tag;
      int tenant;
      tag = int'(grant_record);
      tenant = tenant_of[tag];
      if (waiting[tenant].size() == 0 || waiting[tenant][0] != tag) begin
        $error("tenant %0d granted tag %0d out of its order", tenant, tag);
        errors++;
      end else begin
        void'(waiting[tenant].pop_front());
      end
      grants[tenant]++;
      // Among tenants that all have pieces waiting, none is granted twice in a row
      if (check_turns && tenant == last_tenant && waiting[3].size() > 2 && waiting[4].size() > 2 &&
          waiting[5].size() > 2) begin
        repeats++;
      end
      last_tenant = tenant;
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle == 100000) begin
      $error("cycle watchdog: the test did not end in %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Append one planned piece a cycle
  always @(posedge clk) begin
    append_valid <= 1'b0;
    if (rst_n && to_append.size() != 0) begin
      plan_t piece;
      piece = to_append.pop_front();
      append_valid <= 1'b1;
      append_tag <= tag_t'(piece.tag);
      append_tenant <= tenant_t'(piece.tenant);
      append_need <= DMOV_NCHUNK_W'(piece.need);
      append_turns <= 4'(piece.turns - 1);
      append_copy <= 1'b0;
      append_record <= record_t'(piece.tag);
      waiting[piece.tenant].push_back(piece.tag);
    end
  end

  task automatic plan(int tenant, int need, int turns);
    plan_t piece;
    piece.tag = next_tag;
    piece.tenant = tenant;
    piece.need = need;
    piece.turns = turns;
    tenant_of[next_tag] = tenant;
    need_of[next_tag] = need;
    next_tag = (next_tag + 1) % CFG.num_tag;
    to_append.push_back(piece);
  endtask

  // Keep a few pieces of each named tenant waiting for the given number of cycles
  task automatic keep_busy(int cycles, int tenant_a, int need_a, int turns_a, int tenant_b, int need_b,
                           int turns_b);
    repeat (cycles) begin
      @(posedge clk);
      if (waiting[tenant_a].size() < 3 && to_append.size() < 2) plan(tenant_a, need_a, turns_a);
      if (waiting[tenant_b].size() < 3 && to_append.size() < 2) plan(tenant_b, need_b, turns_b);
    end
    while (to_append.size() != 0 || waiting[tenant_a].size() != 0 || waiting[tenant_b].size() != 0) begin
      @(posedge clk);
    end
    repeat (HOLD_CYCLES + 4) @(posedge clk);
  endtask

  initial begin
    int ratio_low;
    int ratio_high;
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      tenant_cfg[tenant] = '0;
      tenant_cfg[tenant].credit_cap = 10'd512;
      used[tenant] = 0;
      grants[tenant] = 0;
    end
    for (int index = 0; index < SLOTS; index++) begin
      release_total[index] = 0;
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) release_tenant[index][tenant] = 0;
    end
    append_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    $display("phase 1: 64 KiB pieces of tenant 1 beside 4 KiB pieces of tenant 2");
    keep_busy(6000, 1, 128, 16, 2, 8, 1);
    $display("  tenant 1 granted %0d pieces, tenant 2 granted %0d", grants[1], grants[2]);
    ratio_low = 14 * grants[1];
    ratio_high = 18 * (grants[1] + 1);
    if (grants[1] == 0 || grants[2] < ratio_low || grants[2] > ratio_high) begin
      $error("4 KiB tenant granted %0d pieces against %0d of 64 KiB, expected about 16 to 1", grants[2],
             grants[1]);
      errors++;
    end

    $display("phase 2: three tenants of 4 KiB pieces take equal turns");
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) grants[tenant] = 0;
    check_turns = 1;
    // Stay below the number of tags, because a tag is never waiting twice
    repeat (150) begin
      plan(3, 8, 1);
      plan(4, 8, 1);
      plan(5, 8, 1);
    end
    while (to_append.size() != 0 || waiting[3].size() + waiting[4].size() + waiting[5].size() != 0) begin
      @(posedge clk);
    end
    repeat (HOLD_CYCLES + 4) @(posedge clk);
    check_turns = 0;
    $display("  grants %0d %0d %0d, %0d repeated turns", grants[3], grants[4], grants[5], repeats);
    if (repeats != 0) begin
      $error("a tenant was granted twice in a row while the others waited");
      errors++;
    end
    if (grants[3] != 150 || grants[4] != 150 || grants[5] != 150) begin
      $error("three tenants granted %0d %0d %0d of 150 pieces each", grants[3], grants[4], grants[5]);
      errors++;
    end

    $display("phase 3: a tenant at a cap of 4 chunks beside a tenant that fills the buffer");
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) grants[tenant] = 0;
    tenant_cfg[6].credit_cap = 10'd4;
    keep_busy(4000, 6, 8, 1, 7, 9, 1);
    $display("  capped tenant granted %0d pieces, the other %0d", grants[6], grants[7]);
    if (grants[6] == 0 || grants[7] == 0) begin
      $error("a tenant got no grant beside the other");
      errors++;
    end

    $display("phase 4: a 64 KiB piece beside 4 KiB pieces with the buffer short");
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) grants[tenant] = 0;
    tenant_cfg[8].credit_cap = 10'd512;
    capacity = 140;
    keep_busy(4000, 8, 128, 16, 9, 8, 1);
    $display("  64 KiB tenant granted %0d pieces, 4 KiB tenant %0d", grants[8], grants[9]);
    if (grants[8] < 3) begin
      $error("the 64 KiB tenant was granted only %0d pieces", grants[8]);
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
