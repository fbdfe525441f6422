// Admission unit testbench

`timescale 1ns / 1ps

module tb_rate;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_NS = CFG.num_ns;
  localparam int NUM_SLOT = CFG.num_slot;
  localparam int SHARE_TOLERANCE_PCT = 5;

  logic clk;
  logic rst_n;
  ns_cfg_t ns_cfg[NUM_NS];
  io_cfg_t io_cfg;
  logic [CFG.num_qp-1:0] sq_deleting;
  logic adm_req_valid;
  logic adm_req_ready;
  adm_req_t adm_req;
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  adm_cmd_t adm_cmd;
  logic win_release_valid;
  bytes_t win_release_bytes;

  fxn_rate #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(sq_deleting),
      .adm_req_valid(adm_req_valid),
      .adm_req_ready(adm_req_ready),
      .adm_req(adm_req),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Scoreboard
  typedef struct {
    int ns;
    int sqid;
    int tenant;
    longint bytes;
    int second_slot;
    bit fused;
    longint issue_cycle;
    bit deleting_at_issue;
  } request_t;

  typedef struct {
    longint due;
    longint bytes;
    int slot;
  } release_t;

  request_t pending[NUM_SLOT];
  bit in_flight[NUM_SLOT];
  int free_slots[$];
  int expect_order[NUM_NS][$];
  int queued[NUM_NS];
  release_t releases[$];

  longint cycle;
  int errors;
  longint observed_sum;
  longint admitted_count;
  longint aborted_count;
  longint last_admit_cycle[NUM_NS];
  bit sq_aborting[CFG.num_qp];

  // Stimulus controls
  bit drive_enable;
  int active_ns[$];
  int queue_target;
  int size_min_blocks;
  int size_max_blocks;
  int latency_min;
  int latency_max;
  int ready_pct;
  bit check_spacing;
  int sqid_choices[$];

  // Share measurement
  bit measure;
  longint measured_bytes[NUM_NS];
  longint measured_count[NUM_NS];

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Count cycles
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Issue requests to namespaces below their target depth
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_req_valid <= 1'b0;
      adm_req <= '0;
    end else begin
      if (adm_req_valid && adm_req_ready) begin
        request_t r;
        int slot;
        slot = int'(adm_req.slot);
        r.ns = int'(adm_req.ns);
        r.sqid = int'(adm_req.sqid);
        r.tenant = int'(adm_req.tenant);
        r.bytes = longint'(adm_req.bytes);
        r.second_slot = int'(adm_req.second_slot);
        r.fused = adm_req.fused;
        r.issue_cycle = cycle;
        r.deleting_at_issue = sq_aborting[r.sqid];
        pending[slot] = r;
        in_flight[slot] = 1'b1;
        expect_order[r.ns].push_back(slot);
      end
      if (!adm_req_valid || adm_req_ready) begin
        adm_req_valid <= 1'b0;
        if (drive_enable && free_slots.size() > 0 && active_ns.size() > 0) begin
          int ns;
          int blocks;
          int slot;
          ns = active_ns[$urandom_range(0, active_ns.size()-1)];
          if (queued[ns] < queue_target) begin
            slot   = free_slots.pop_front();
            blocks = $urandom_range(size_min_blocks, size_max_blocks);
            queued[ns]++;
            adm_req_valid <= 1'b1;
            adm_req.slot <= slot_t'(slot);
            adm_req.second_slot <= slot_t'($urandom_range(0, NUM_SLOT - 1));
            adm_req.fused <= ($urandom_range(0, 15) == 0);
            adm_req.sqid <= qid_t'(sqid_choices[$urandom_range(0, sqid_choices.size()-1)]);
            adm_req.ns <= ns_t'(ns);
            adm_req.tenant <= tenant_t'(ns);
            adm_req.is_write <= $urandom_range(0, 1);
            adm_req.bytes <= bytes_t'(blocks * 512);
            adm_req.blocks <= blkcnt_t'(blocks);
          end
        end
      end
    end
  end

  // Accept admitted commands and check them against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_cmd_ready <= 1'b0;
    end else begin
      adm_cmd_ready <= ($urandom_range(1, 100) <= ready_pct);
      if (adm_cmd_valid && adm_cmd_ready) begin
        int slot;
        int ns;
        request_t r;
        release_t rel;
        slot = int'(adm_cmd.slot);
        ns = int'(adm_cmd.ns);
        r = pending[slot];
        if (!in_flight[slot]) begin
          fail($sformatf("slot %0d admitted but not waiting", slot));
        end else begin
          if (expect_order[ns].size() == 0 || expect_order[ns][0] != slot) begin
            fail($sformatf("namespace %0d admitted slot %0d out of order", ns, slot));
          end else begin
            void'(expect_order[ns].pop_front());
          end
          if (r.ns != ns || r.sqid != int'(adm_cmd.sqid) || r.tenant != int'(adm_cmd.tenant) ||
              r.bytes != longint'(adm_cmd.bytes) || r.second_slot != int'(adm_cmd.second_slot) ||
              r.fused != adm_cmd.fused) begin
            fail($sformatf("slot %0d fields changed in admission", slot));
          end
          if (r.deleting_at_issue && !adm_cmd.abort) begin
            fail($sformatf("slot %0d of deleting SQ %0d not aborted", slot, r.sqid));
          end
          if (!sq_aborting[r.sqid] && adm_cmd.abort) begin
            fail($sformatf("slot %0d aborted but SQ %0d is not deleting", slot, r.sqid));
          end
          if (!adm_cmd.abort && observed_sum != 0 &&
              observed_sum + r.bytes > longint'(io_cfg.admit_window)) begin
            fail($sformatf(
                 "window exceeded: %0d + %0d > %0d", observed_sum, r.bytes, io_cfg.admit_window));
          end
          if (check_spacing && last_admit_cycle[ns] == cycle - 1) begin
            fail($sformatf("namespace %0d admitted in consecutive cycles", ns));
          end
          last_admit_cycle[ns] = cycle;
          in_flight[slot] = 1'b0;
          queued[ns]--;
          admitted_count++;
          if (adm_cmd.abort) aborted_count++;
          observed_sum += r.bytes;
          if (measure) begin
            measured_bytes[ns] += r.bytes;
            measured_count[ns]++;
          end
          rel.slot  = slot;
          rel.bytes = r.bytes;
          rel.due   = adm_cmd.abort ? cycle + 2 : cycle + $urandom_range(latency_min, latency_max);
          releases.push_back(rel);
        end
      end
    end
  end

  // Release finished commands, one a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      win_release_valid <= 1'b0;
      win_release_bytes <= '0;
    end else begin
      win_release_valid <= 1'b0;
      foreach (releases[i]) begin
        if (releases[i].due <= cycle) begin
          win_release_valid <= 1'b1;
          win_release_bytes <= bytes_t'(releases[i].bytes);
          observed_sum -= releases[i].bytes;
          free_slots.push_back(releases[i].slot);
          releases.delete(i);
          break;
        end
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(input string phase);
    int waited;
    drive_enable = 1'b0;
    waited = 0;
    while ((releases.size() > 0 || free_slots.size() != NUM_SLOT || adm_req_valid) &&
           waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    for (int n = 0; n < NUM_NS; n++) begin
      if (expect_order[n].size() != 0) begin
        fail($sformatf(
             "%s: namespace %0d still holds %0d commands", phase, n, expect_order[n].size()));
      end
    end
    if (observed_sum != 0) begin
      fail($sformatf("%s: %0d bytes never released", phase, observed_sum));
    end
    $display("[%0d] %s: drained, %0d commands admitted so far", cycle, phase, admitted_count);
  endtask

  task automatic set_rates(input int ns, input bit enable, input int bw, input int iops);
    ns_cfg[ns].rate_en = enable;
    ns_cfg[ns].bw_limit = 24'(bw);
    ns_cfg[ns].iops_limit = 24'(iops);
  endtask

  // Compare each namespace's share with its expected weight
  task automatic check_share(input string phase, input int weight[NUM_NS], input bit by_count);
    real total_measured;
    real total_weight;
    total_measured = 0.0;
    total_weight   = 0.0;
    foreach (active_ns[i]) begin
      total_measured += by_count ? real'(measured_count[active_ns[i]]) :
          real'(measured_bytes[active_ns[i]]);
      total_weight += real'(weight[active_ns[i]]);
    end
    foreach (active_ns[i]) begin
      int  n;
      real got;
      real want;
      real error_pct;
      n = active_ns[i];
      got = (by_count ? real'(measured_count[n]) : real'(measured_bytes[n])) / total_measured;
      want = real'(weight[n]) / total_weight;
      error_pct = 100.0 * (got - want) / want;
      if (error_pct < 0.0) error_pct = -error_pct;
      $display("[%0d] %s: namespace %0d share %0.4f expected %0.4f (%0.2f%%)", cycle, phase, n,
               got, want, error_pct);
      if (error_pct > real'(SHARE_TOLERANCE_PCT)) begin
        fail($sformatf("%s: namespace %0d share off by %0.2f%%", phase, n, error_pct));
      end
    end
  endtask

  task automatic reset_measure();
    for (int n = 0; n < NUM_NS; n++) begin
      measured_bytes[n] = 0;
      measured_count[n] = 0;
    end
  endtask

  initial begin
    int weight[NUM_NS];
    int sqid;

    errors = 0;
    observed_sum = 0;
    admitted_count = 0;
    aborted_count = 0;
    drive_enable = 1'b0;
    measure = 1'b0;
    check_spacing = 1'b0;
    ready_pct = 100;
    for (int s = 0; s < NUM_SLOT; s++) begin
      free_slots.push_back(s);
      in_flight[s] = 1'b0;
    end
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n] = '0;
      ns_cfg[n].valid = 1'b1;
      ns_cfg[n].tenant = tenant_t'(n);
      queued[n] = 0;
      last_admit_cycle[n] = -10;
    end
    for (int q = 0; q < CFG.num_qp; q++) sq_aborting[q] = 1'b0;
    sq_deleting = '0;
    io_cfg = '0;
    io_cfg.mdts = 4'd6;
    io_cfg.admit_window = 32'h0010_0000;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    // Random traffic, random backpressure
    $display("[%0d] random: 8 namespaces, window 64 KiB, random ready", cycle);
    io_cfg.admit_window = 32'h0001_0000;
    for (int n = 0; n < 8; n++) begin
      active_ns.push_back(n * 4 + 1);
      set_rates(n * 4 + 1, n[0], 500 + 700 * n, (n > 4) ? 2000 * n : 0);
    end
    sqid_choices = {1, 2, 3, 4, 5, 6, 7, 8};
    queue_target = 24;
    size_min_blocks = 1;
    size_max_blocks = 256;
    latency_min = 5;
    latency_max = 120;
    ready_pct = 70;
    wait_cycles(3000);
    drive_enable = 1'b1;
    wait_cycles(40000);
    drain("random");

    // One namespace alone, back-to-back check
    $display("[%0d] single: one namespace saturated, ready high", cycle);
    active_ns = {3};
    set_rates(3, 1'b0, 0, 0);
    io_cfg.admit_window = 32'hFFFF_FFFF;
    ready_pct = 100;
    check_spacing = 1'b1;
    size_min_blocks = 1;
    size_max_blocks = 1;
    latency_min = 1;
    latency_max = 4;
    queue_target = 64;
    drive_enable = 1'b1;
    measure = 1'b1;
    reset_measure();
    wait_cycles(4000);
    measure = 1'b0;
    $display("[%0d] single: %0d admissions in 4000 cycles", cycle, measured_count[3]);
    if (measured_count[3] < 1900) begin
      fail($sformatf("single: only %0d admissions in 4000 cycles", measured_count[3]));
    end
    drain("single");

    // Bandwidth shares among saturated namespaces
    $display("[%0d] bandwidth: 4 namespaces with RATE_BW 1000, 2000, 3000, 5000", cycle);
    active_ns = {0, 7, 12, 31};
    weight = '{default: 0};
    weight[0] = 1000;
    weight[7] = 2000;
    weight[12] = 3000;
    weight[31] = 5000;
    foreach (active_ns[i]) set_rates(active_ns[i], 1'b1, weight[active_ns[i]], 0);
    io_cfg.admit_window = 32'h0002_0000;
    size_min_blocks = 8;
    size_max_blocks = 64;
    latency_min = 150;
    latency_max = 350;
    queue_target = 40;
    wait_cycles(3000);
    drive_enable = 1'b1;
    wait_cycles(5000);
    reset_measure();
    measure = 1'b1;
    wait_cycles(250000);
    measure = 1'b0;
    check_share("bandwidth", weight, 1'b0);
    drain("bandwidth");

    // Command shares among saturated namespaces limited by RATE_IOPS
    $display("[%0d] iops: 3 namespaces with RATE_IOPS 1000, 3000, 6000", cycle);
    active_ns = {2, 9, 20};
    weight = '{default: 0};
    weight[2] = 1000;
    weight[9] = 3000;
    weight[20] = 6000;
    foreach (active_ns[i]) set_rates(active_ns[i], 1'b1, 0, weight[active_ns[i]]);
    io_cfg.admit_window = 32'h0000_8000;
    size_min_blocks = 1;
    size_max_blocks = 16;
    latency_min = 100;
    latency_max = 200;
    wait_cycles(3000);
    drive_enable = 1'b1;
    wait_cycles(5000);
    reset_measure();
    measure = 1'b1;
    wait_cycles(300000);
    measure = 1'b0;
    check_share("iops", weight, 1'b1);
    drain("iops");

    // Deleting SQ: its commands leave with abort set
    $display("[%0d] abort: SQ 5 deleting while its commands wait", cycle);
    check_spacing = 1'b0;
    active_ns = {4, 5, 6};
    foreach (active_ns[i]) set_rates(active_ns[i], 1'b0, 0, 0);
    sqid_choices = {5, 5, 9, 10};
    io_cfg.admit_window = 32'h0000_4000;
    size_min_blocks = 4;
    size_max_blocks = 16;
    latency_min = 200;
    latency_max = 400;
    ready_pct = 80;
    queue_target = 30;
    drive_enable = 1'b1;
    wait_cycles(3000);
    sq_aborting[5] = 1'b1;
    sq_deleting[5] = 1'b1;
    wait_cycles(6000);
    sqid = 0;
    foreach (pending[s]) begin
      if (in_flight[s] && pending[s].sqid == 5 && pending[s].deleting_at_issue) sqid++;
    end
    $display("[%0d] abort: %0d requests of SQ 5 issued while deleting still wait", cycle, sqid);
    drain("abort");
    $display("[%0d] abort: %0d commands left with abort set", cycle, aborted_count);
    if (aborted_count == 0) fail("abort: no command was aborted");
    sq_aborting[5] = 1'b0;
    sq_deleting[5] = 1'b0;

    if (errors == 0) begin
      $display("[%0d] %0d commands admitted", cycle, admitted_count);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
