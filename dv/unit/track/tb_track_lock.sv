// Lock table unit testbench

module tb_track_lock;
  import fxn_pkg::*;
  import tb_track_lock_model_pkg::*;

`ifdef TB_REDUCED
  localparam fxn_cfg_t CFG = FXN_CFG_REDUCED;
`else
  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
`endif
  localparam int NUM_TAG = CFG.num_tag;
  localparam int NUM_BUCKET = CFG.num_bucket;
  localparam int NUM_NS = CFG.num_ns;
  localparam int NS_BUCKETS = NUM_BUCKET / NUM_NS;
  localparam int ACCEPT_BOUND = 200;
  localparam int GRANT_BOUND = 60;
  localparam int READY_BOUND = 5000;

  typedef struct {
    longint at;
    lock_acq_t acq;
  } acq_item_t;

  typedef struct {
    longint at;
    lock_rel_t rel;
  } rel_item_t;

  typedef struct {
    longint at;
    int ns;
  } ns_item_t;

  logic clk;
  logic rst_n;
  logic acq_valid;
  logic acq_ready;
  lock_acq_t acq;
  logic rel_valid;
  logic rel_ready;
  lock_rel_t rel;
  logic gnt_valid;
  tag_t gnt_tag;
  logic barrier_raise_valid;
  logic barrier_raise_ready;
  ns_t barrier_raise_ns;
  logic barrier_clear_valid;
  ns_t barrier_clear_ns;
  logic barrier_lower_valid;
  ns_t barrier_lower_ns;

  fxn_track_lock #(
      .NUM_TAG(NUM_TAG),
      .NUM_BUCKET(NUM_BUCKET),
      .NUM_NS(NUM_NS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq(acq),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel(rel),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag),
      .barrier_raise_valid(barrier_raise_valid),
      .barrier_raise_ready(barrier_raise_ready),
      .barrier_raise_ns(barrier_raise_ns),
      .barrier_clear_valid(barrier_clear_valid),
      .barrier_clear_ns(barrier_clear_ns),
      .barrier_lower_valid(barrier_lower_valid),
      .barrier_lower_ns(barrier_lower_ns)
  );

  lock_model model;
  acq_item_t acq_plan[$];
  rel_item_t rel_plan[$];
  ns_item_t raise_plan[$];
  ns_item_t lower_plan[$];
  longint cycle;
  int errors;
  string test_name;

  bit trace;

  // Release policy of the random traffic
  bit auto_release;
  int hold_short_pct;
  int hold_long_pct;
  bit tag_busy[NUM_TAG];
  bit raise_pending[NUM_NS];
  bit lower_pending[NUM_NS];

  // Stall counters of the input ports
  int acq_stall;
  int rel_stall;
  int raise_stall;
  int acq_stall_max;
  int rel_stall_max;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  function automatic int total_errors();
    return errors + (model == null ? 0 : model.errors);
  endfunction

  // A tag may be reused from the cycle after its release is taken
  function automatic bit tag_free(input int tag);
    return model.by_tag[tag] == null || (rel_valid && rel_ready && int'(rel.tag) == tag);
  endfunction

  acq_item_t acq_item;
  rel_item_t rel_item;
  ns_item_t raise_item;
  bit acq_busy;
  bit rel_busy;
  bit raise_busy;

  // Drive the input ports from the plans
  //
  // An item leaves its plan when it is first presented, so a release planned
  // later with an earlier due cycle can still be placed ahead of the others.
  always @(posedge clk) begin
    if (!rst_n) begin
      acq_valid <= 1'b0;
      rel_valid <= 1'b0;
      barrier_raise_valid <= 1'b0;
      barrier_lower_valid <= 1'b0;
      acq_busy   = 1'b0;
      rel_busy   = 1'b0;
      raise_busy = 1'b0;
      acq_stall   <= 0;
      rel_stall   <= 0;
      raise_stall <= 0;
    end else begin
      // Retire what was taken
      if (acq_valid && acq_ready) acq_busy = 1'b0;
      if (rel_valid && rel_ready) rel_busy = 1'b0;
      if (barrier_raise_valid && barrier_raise_ready) raise_busy = 1'b0;

      // Watch for inputs that are never taken
      acq_stall   <= (acq_valid && !acq_ready) ? acq_stall + 1 : 0;
      rel_stall   <= (rel_valid && !rel_ready) ? rel_stall + 1 : 0;
      raise_stall <= (barrier_raise_valid && !barrier_raise_ready) ? raise_stall + 1 : 0;
      if (acq_stall == ACCEPT_BOUND) fail($sformatf("acquire not taken for %0d cycles", acq_stall));
      if (rel_stall == ACCEPT_BOUND) fail($sformatf("release not taken for %0d cycles", rel_stall));
      if (raise_stall == ACCEPT_BOUND && model.barriers[barrier_raise_ns].state == BARRIER_DOWN) begin
        fail(
            $sformatf(
            "barrier raise of namespace %0d not taken for %0d cycles", barrier_raise_ns, raise_stall
            ));
      end
      if (acq_stall > acq_stall_max) acq_stall_max <= acq_stall;
      if (rel_stall > rel_stall_max) rel_stall_max <= rel_stall;

      // Take the next items that are due
      if (!acq_busy && acq_plan.size() != 0 && acq_plan[0].at <= cycle + 1 && tag_free(
              int'(acq_plan[0].acq.tag)
          )) begin
        acq_item = acq_plan.pop_front();
        acq_busy = 1'b1;
      end
      if (!rel_busy && rel_plan.size() != 0 && rel_plan[0].at <= cycle + 1) begin
        rel_item = rel_plan.pop_front();
        rel_busy = 1'b1;
      end
      if (!raise_busy && raise_plan.size() != 0 && raise_plan[0].at <= cycle + 1) begin
        raise_item = raise_plan.pop_front();
        raise_busy = 1'b1;
      end

      // Present them
      acq_valid <= acq_busy;
      acq <= acq_busy ? acq_item.acq : 'x;
      rel_valid <= rel_busy;
      rel <= rel_busy ? rel_item.rel : 'x;
      barrier_raise_valid <= raise_busy;
      barrier_raise_ns <= raise_busy ? ns_t'(raise_item.ns) : 'x;
      if (lower_plan.size() != 0 && lower_plan[0].at <= cycle + 1) begin
        barrier_lower_valid <= 1'b1;
        barrier_lower_ns <= ns_t'(lower_plan.pop_front().ns);
      end else begin
        barrier_lower_valid <= 1'b0;
        barrier_lower_ns <= 'x;
      end
    end
  end

  // Pick a hold time for the random traffic
  function automatic int hold_time();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < hold_short_pct) return $urandom_range(0, 3);
    if (pick < hold_short_pct + hold_long_pct) return $urandom_range(100, 400);
    return $urandom_range(4, 40);
  endfunction

  // Release sorted by due cycle, so random hold times can overtake
  function automatic void plan_release(input int tag, input longint at);
    lock_piece piece;
    rel_item_t item;
    int position;
    piece = model.by_tag[tag];
    item.at = at;
    item.rel = '0;
    item.rel.tag = tag_t'(tag);
    item.rel.ns = ns_t'(piece.ns);
    item.rel.two = piece.two;
    item.rel.bucket0 = bucket_t'(piece.bucket0);
    item.rel.bucket1 = piece.two ? bucket_t'(piece.bucket1) : '0;
    position = rel_plan.size();
    while (position > 0 && rel_plan[position-1].at > at) position--;
    rel_plan.insert(position, item);
  endfunction

  // Feed the model in the order the table must see the events
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      // Readies are checked only while their valid is high, since idle inputs are driven unknown
      if ((acq_valid && $isunknown(
              acq_ready
          )) || (rel_valid && $isunknown(
              rel_ready
          )) || (barrier_raise_valid && $isunknown(
              barrier_raise_ready
          )) || $isunknown(
              gnt_valid
          ) || $isunknown(
              barrier_clear_valid
          )) begin
        fail($sformatf(
             "unknown value on a handshake output: acq_ready %b, rel_ready %b, gnt_valid %b, barrier_raise_ready %b, barrier_clear_valid %b",
             acq_ready,
             rel_ready,
             gnt_valid,
             barrier_raise_ready,
             barrier_clear_valid
             ));
      end
      if (trace) begin
        if (acq_valid) begin
          $display("%0d: acquire tag %0d ns %0d %s buckets %0d %0d two %0b ready %b", cycle,
                   acq.tag, acq.ns, mode_name(acq.mode), acq.bucket0, acq.bucket1, acq.two,
                   acq_ready);
        end
        if (rel_valid) begin
          $display("%0d: release tag %0d ns %0d buckets %0d %0d two %0b ready %b", cycle, rel.tag,
                   rel.ns, rel.bucket0, rel.bucket1, rel.two, rel_ready);
        end
        if (gnt_valid) $display("%0d: grant tag %0d", cycle, gnt_tag);
        if (barrier_raise_valid) begin
          $display("%0d: raise ns %0d ready %b", cycle, barrier_raise_ns, barrier_raise_ready);
        end
        if (barrier_clear_valid) $display("%0d: clear ns %0d", cycle, barrier_clear_ns);
        if (barrier_lower_valid) $display("%0d: lower ns %0d", cycle, barrier_lower_ns);
      end
      if (gnt_valid) begin
        if ($isunknown(gnt_tag)) begin
          fail("unknown grant tag");
        end else begin
          model.on_grant(int'(gnt_tag), cycle);
          if (auto_release && model.by_tag[gnt_tag] != null &&
              model.by_tag[gnt_tag].state == PIECE_GRANTED) begin
            plan_release(int'(gnt_tag), cycle + 1 + hold_time());
          end
        end
      end
      if (rel_valid && rel_ready) begin
        model.on_release(rel, cycle);
        tag_busy[rel.tag] = 1'b0;
      end
      if (barrier_clear_valid) begin
        if ($isunknown(barrier_clear_ns)) fail("unknown barrier clear namespace");
        else model.on_clear(int'(barrier_clear_ns), cycle);
      end
      if (barrier_lower_valid) begin
        model.on_lower(int'(barrier_lower_ns), cycle);
        lower_pending[barrier_lower_ns] = 1'b0;
      end
      if (acq_valid && acq_ready) begin
        model.on_acquire(acq, cycle);
        model.by_tag[acq.tag].presented_at = cycle - acq_stall;
      end
      if (barrier_raise_valid && barrier_raise_ready) begin
        model.on_raise(int'(barrier_raise_ns), cycle);
        raise_pending[barrier_raise_ns] = 1'b0;
      end
      model.check_progress(cycle);
    end
  end

  // Plans and waits used by the tests

  function automatic int bucket_of(input int ns, input int offset);
    return ns * NS_BUCKETS + offset % NS_BUCKETS;
  endfunction

  function automatic longint soon();
    return cycle + 3;
  endfunction

  function automatic void acquire_lock(input int tag, input int ns, input lock_mode_e mode,
                                       input int bucket0, input int bucket1 = -1,
                                       input longint at = 0);
    acq_item_t item;
    int position;
    item.at = at;
    item.acq = '0;
    item.acq.tag = tag_t'(tag);
    item.acq.ns = ns_t'(ns);
    item.acq.mode = mode;
    item.acq.two = bucket1 >= 0;
    item.acq.bucket0 = bucket_t'(bucket0);
    item.acq.bucket1 = bucket1 >= 0 ? bucket_t'(bucket1) : '0;
    tag_busy[tag] = 1'b1;
    position = acq_plan.size();
    while (position > 0 && acq_plan[position-1].at > at) position--;
    acq_plan.insert(position, item);
  endfunction

  function automatic void release_lock(input int tag, input longint at = 0);
    if (model.by_tag[tag] == null || model.by_tag[tag].state != PIECE_GRANTED) begin
      $fatal(1, "%0d: test releases tag %0d, which holds no lock", cycle, tag);
    end
    plan_release(tag, at);
  endfunction

  function automatic void raise_barrier(input int ns, input longint at = 0);
    ns_item_t item;
    item.at = at;
    item.ns = ns;
    raise_pending[ns] = 1'b1;
    raise_plan.push_back(item);
  endfunction

  function automatic void lower_barrier(input int ns, input longint at = 0);
    ns_item_t item;
    item.at = at;
    item.ns = ns;
    lower_pending[ns] = 1'b1;
    lower_plan.push_back(item);
  endfunction

  // Tests step on the falling edge, after the model has seen the rising one
  task automatic step();
    /*verilator no_inline_task*/
    @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    /*verilator no_inline_task*/
    repeat (count) step();
  endtask

  function automatic bit acquire_pending(input int tag);
    if (acq_busy && int'(acq_item.acq.tag) == tag) return 1'b1;
    foreach (acq_plan[i]) if (int'(acq_plan[i].acq.tag) == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit granted(input int tag);
    lock_piece piece;
    piece = model.piece_of(tag);
    return !acquire_pending(tag) && piece != null && piece.granted_at >= 0;
  endfunction

  function automatic bit accepted(input int tag);
    return !acquire_pending(tag) && model.by_tag[tag] != null;
  endfunction

  task automatic wait_accepted(input int tag);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!accepted(
        tag
    ) && waited < ACCEPT_BOUND) begin
      step();
      waited++;
    end
    if (!accepted(tag)) fail($sformatf("acquire of tag %0d never taken", tag));
  endtask

  task automatic wait_granted(input int tag, input string what, input int limit = GRANT_BOUND);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!granted(
        tag
    ) && waited < limit) begin
      step();
      waited++;
    end
    if (!granted(tag))
      fail($sformatf("%s: tag %0d not granted within %0d cycles", what, tag, limit));
  endtask

  function automatic void expect_waiting(input int tag, input string what);
    lock_piece piece;
    piece = model.by_tag[tag];
    if (piece == null || acquire_pending(tag))
      fail($sformatf("%s: tag %0d was never taken", what, tag));
    else if (piece.state == PIECE_GRANTED) fail($sformatf("%s: %s granted", what, piece.name()));
  endfunction

  function automatic longint grant_cycle(input int tag);
    lock_piece piece;
    piece = model.piece_of(tag);
    return piece == null ? -1 : piece.granted_at;
  endfunction

  task automatic wait_barrier(input int ns, input barrier_state_e state, input string what,
                              input int limit = 400);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (model.barriers[ns].state != state && waited < limit) begin
      step();
      waited++;
    end
    if (model.barriers[ns].state != state) begin
      fail($sformatf(
           "%s: barrier of namespace %0d not %s within %0d cycles",
           what,
           ns,
           state == BARRIER_CLEARED ? "cleared" : state == BARRIER_RAISED ? "raised" : "down",
           limit
           ));
    end
  endtask

  // Wait until every plan has gone and the model has nothing live
  task automatic wait_idle(input string what, input int limit = 20000);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while ((!model.idle() || acq_plan.size() != 0 || rel_plan.size() != 0 ||
            raise_plan.size() != 0 || lower_plan.size() != 0 || acq_busy || rel_busy ||
            raise_busy) && waited < limit) begin
      step();
      waited++;
    end
    if (!model.idle()) begin
      fail($sformatf("%s: not idle after %0d cycles", what, limit));
      model.dump(cycle);
    end
  endtask

  // Release every holder that is granted, then wait for the rest
  task automatic release_all(input string what, input int limit = 4000);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!model.idle() && waited < limit) begin
      foreach (model.by_tag[t]) begin
        if (model.by_tag[t] != null && model.by_tag[t].state == PIECE_GRANTED) begin
          bit planned;
          planned = 1'b0;
          foreach (rel_plan[i]) if (int'(rel_plan[i].rel.tag) == t) planned = 1'b1;
          if (rel_busy && int'(rel_item.rel.tag) == t) planned = 1'b1;
          if (!planned) release_lock(t, soon());
        end
      end
      foreach (model.barriers[n]) begin
        if (model.barriers[n].state == BARRIER_CLEARED && !lower_pending[n])
          lower_barrier(n, soon());
      end
      step();
      waited++;
    end
    wait_idle(what);
  endtask

  task automatic reset_unit();
    /*verilator no_inline_task*/
    int waited;

    // Assert the reset with the flops of a rising edge, then clear the plans at the falling edge
    @(posedge clk);
    rst_n <= 1'b0;
    step();
    acq_plan.delete();
    rel_plan.delete();
    raise_plan.delete();
    lower_plan.delete();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    foreach (raise_pending[n]) raise_pending[n] = 1'b0;
    foreach (lower_pending[n]) lower_pending[n] = 1'b0;
    auto_release = 1'b0;
    repeat (5) step();
    if (model != null) errors += model.errors;
    model = new(NUM_TAG, NUM_BUCKET, NUM_NS);
    rst_n <= 1'b1;
    repeat (3) step();

    // Let the unit finish its start-up before the first test step
    waited = 0;
    while (!(acq_ready === 1'b1 && rel_ready === 1'b1) && waited < READY_BOUND) begin
      step();
      waited++;
    end
    if (waited != 0) $display("unit ready %0d cycles after reset", waited + 3);
  endtask

  `include "tb_track_lock_tests.svh"

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    acq_valid = 1'b0;
    rel_valid = 1'b0;
    barrier_raise_valid = 1'b0;
    barrier_lower_valid = 1'b0;
    auto_release = 1'b0;
    hold_short_pct = 40;
    hold_long_pct = 3;
    acq_stall_max = 0;
    rel_stall_max = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "track_random";
    trace = $test$plusargs("trace");
    $display("lock table testbench: %0d tags, %0d buckets, %0d namespaces, test %s", NUM_TAG,
             NUM_BUCKET, NUM_NS, test_name);
    reset_unit();
    run_test(test_name);
    wait_cycles(20);
    if (model != null) begin
      model.check_idle(cycle);
      errors += model.errors;
      model.errors = 0;
    end
    $display("longest stall: acquire %0d cycles, release %0d cycles", acq_stall_max, rel_stall_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("cycle_limit=%d", limit)) limit = 2_000_000;
    wait (cycle >= limit);
    $error("cycle limit %0d reached", limit);
    if (model != null) model.dump(cycle);
    $display("TEST FAILED (cycle limit)");
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
