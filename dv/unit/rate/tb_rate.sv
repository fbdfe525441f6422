// Rate limiter unit testbench

`timescale 1ns / 1ps

module tb_rate;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_NS = CFG.num_ns;
  localparam int PIECE_AHEAD = 2;
  localparam int SHARE_TOLERANCE_PCT = 5;
  localparam real REFILL_TOLERANCE_PCT = 0.1;
  // The model refills every cycle and the design every 32, so allow 64 cycles of tokens
  localparam real PHASE_CYCLES = 64.0;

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
  logic piece_req_valid;
  piece_req_t piece_req;
  logic piece_gnt_valid;
  logic piece_gnt_ready;
  logic piece_gnt_free;
  logic [NUM_NS-1:0] free_ns;
  ns_t piece_gnt_ns;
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
      .tenant_hold('0),
      .free_ns(free_ns),
      .adm_req_valid(adm_req_valid),
      .adm_req_ready(adm_req_ready),
      .adm_req(adm_req),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .piece_gnt_free(piece_gnt_free),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    longint bytes;
    bit is_write;
    bit first;
    bit fused;
    int command_blocks;
    int left_before;
    int left_after;
  } piece_t;

  typedef struct {
    longint due;
    longint bytes;
  } release_t;

  // Bucket order: total bytes, write bytes, total commands, write commands
  real level[NUM_NS][4];
  piece_t requested[NUM_NS][$];
  int outstanding[NUM_NS];
  release_t releases[$];

  longint cycle;
  int errors;
  longint in_progress;
  longint last_grant_cycle[NUM_NS];
  longint grant_cycles[$];
  int pairs_two_apart[NUM_NS];

  // Stimulus controls
  bit drive_enable;
  int active_ns[$];
  int piece_min;
  int piece_max;
  int write_pct;
  int command_pieces;
  int pieces_left[NUM_NS];
  int command_bytes[NUM_NS][$];
  int command_total[NUM_NS];
  int command_done[NUM_NS];
  bit command_write[NUM_NS];
  // Requests still to send, or -1 for no limit
  int request_budget;
  int latency_min;
  int latency_max;
  int ready_pct;

  // Measurement
  bit measure;
  longint measure_span;
  longint measured_bytes[NUM_NS];
  longint measured_count[NUM_NS];
  real measured_charge[NUM_NS][4];

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Charges of one piece, from the charge table of the specification. A command's charge
  // is shared over its pieces by their blocks.
  function automatic void piece_charges(input int ns, input piece_t p, output real charge[4],
                                        output bit hits[4]);
    real wrbwr;
    real wriops;
    real share;
    bit writes;
    wrbwr = real'(ns_cfg[ns].wr_bw_ratio) / 16.0;
    wriops = real'(ns_cfg[ns].wr_iops_ratio) / 16.0;
    writes = p.is_write || p.fused;
    share = real'(p.left_before - p.left_after) / real'(p.command_blocks);
    charge[0] = p.fused ? real'(p.bytes) * (1.0 + wrbwr) :
        p.is_write ? real'(p.bytes) * wrbwr : real'(p.bytes);
    charge[1] = writes ? real'(p.bytes) : 0.0;
    charge[2] = share * (p.fused ? 1.0 + wriops : p.is_write ? wriops : 1.0);
    charge[3] = writes ? share : 0.0;
    for (int k = 0; k < 4; k++) begin
      bit on;
      on = ns_cfg[ns].rate_en && ((k < 2) ? ns_cfg[ns].bw_limit != 0 : ns_cfg[ns].iops_limit != 0);
      hits[k] = on && ((k < 2) ? (p.bytes != 0) && (k == 0 || writes) :
          (p.left_before != p.left_after) && (k == 2 || writes));
    end
  endfunction

  // The command share may lag its proportional part by 1/60 of the command charge
  function automatic real share_lag(input int ns, input int k);
    real wriops;
    wriops = real'(ns_cfg[ns].wr_iops_ratio) / 16.0;
    if (k < 2) return 0.0;
    return ((wriops > 1.0) ? 1.0 + wriops : 2.0) / 60.0 + 1.0 / 16384.0;
  endfunction

  function automatic real rate_per_cycle(input int ns, input int k);
    return (k < 2) ? real'(ns_cfg[ns].bw_limit) / 1024.0 :
        real'(ns_cfg[ns].iops_limit) / 1048576.0;
  endfunction

  // Sum the charges the design applies to its total bytes and command buckets
  localparam real UNITS_PER_COMMAND = 32768.0;
  real applied_units[NUM_NS];
  real applied_commands[NUM_NS][4];
  real model_commands[NUM_NS][4];

  always @(posedge clk) begin
    if (rst_n && dut.u_bucket.write_charge[0]) begin
      applied_units[int'(dut.u_bucket.charge_index)] += real'(dut.u_bucket.charge_units[0]);
    end
    for (int k = 2; k < 4; k++) begin
      if (rst_n && dut.u_bucket.write_charge[k]) begin
        applied_commands[int'(dut.u_bucket.charge_index)][k] +=
            real'(dut.u_bucket.charge_units[k]) / UNITS_PER_COMMAND;
      end
    end
  end

  // Check the design's command charges against the shares of the model. Every whole command
  // matches exactly, and the one left part way may lag by its share's rounding.
  task automatic check_command_shares(input string phase, input int ns);
    for (int k = 2; k < 4; k++) begin
      real lag;
      lag = model_commands[ns][k] - applied_commands[ns][k];
      $display("[%0d] %s: namespace %0d bucket %0d charged %0.5f commands, model %0.5f", cycle,
               phase, ns, k, applied_commands[ns][k], model_commands[ns][k]);
      if (lag < -1.0e-6 || lag > share_lag(ns, k)) begin
        fail($sformatf("%s: namespace %0d bucket %0d command charge off the model by %0.5f", phase,
                       ns, k, lag));
      end
    end
  endtask

  // Count cycles in which a namespace made eligible by the Soft rule is no longer admissible
  // because another bucket has just turned positive, and nothing else holds credit
  bit race_watch;
  int race_count;

  always @(posedge clk) begin
    if (rst_n && race_watch && ((dut.eligible & ~dut.admissible) != '0) && !dut.charge_pending
        && (dut.admissible != '0) && (((dut.admissible | dut.lingering) & dut.credit) == '0)) begin
      race_count++;
    end
  end

  // Count cycles
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Refill the model buckets every cycle up to 1024 cycles of tokens
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        for (int k = 0; k < 4; k++) begin
          real depth;
          depth = rate_per_cycle(n, k) * 1024.0;
          if (!ns_cfg[n].rate_en || depth == 0.0) begin
            level[n][k] = 0.0;
          end else if (level[n][k] < depth) begin
            level[n][k] += rate_per_cycle(n, k);
            if (level[n][k] > depth) level[n][k] = depth;
          end
        end
      end
    end
  end

  // Request pieces, at most two of a namespace ahead of its grants
  always @(posedge clk) begin
    if (!rst_n) begin
      piece_req_valid <= 1'b0;
      piece_req <= '0;
    end else begin
      piece_req_valid <= 1'b0;
      if (drive_enable && active_ns.size() > 0) begin
        int ns;
        ns = active_ns[$urandom_range(0, active_ns.size() - 1)];
        if (outstanding[ns] < PIECE_AHEAD && request_budget != 0) begin
          piece_t p;
          p.first = (pieces_left[ns] == 0);
          // Size every piece of a new command first, so its length is known
          if (p.first) begin
            pieces_left[ns] = $urandom_range(1, command_pieces);
            command_bytes[ns].delete();
            command_total[ns] = 0;
            command_done[ns] = 0;
            command_write[ns] = ($urandom_range(1, 100) <= write_pct);
            for (int i = 0; i < pieces_left[ns]; i++) begin
              command_bytes[ns].push_back(512 * $urandom_range(piece_min / 512, piece_max / 512));
              command_total[ns] += command_bytes[ns][i] / 512;
            end
          end
          p.bytes = command_bytes[ns].pop_front();
          p.is_write = command_write[ns];
          p.fused = 1'b0;
          p.command_blocks = command_total[ns];
          p.left_before = command_total[ns] - command_done[ns];
          command_done[ns] += int'(p.bytes / 512);
          p.left_after = command_total[ns] - command_done[ns];
          pieces_left[ns]--;
          if (request_budget > 0) request_budget--;
          requested[ns].push_back(p);
          outstanding[ns]++;
          piece_req_valid <= 1'b1;
          piece_req.ns <= ns_t'(ns);
          piece_req.bytes <= bytes_t'(p.bytes);
          piece_req.is_write <= p.is_write;
          piece_req.first <= p.first;
          piece_req.fused <= p.fused;
          piece_req.command_blocks <= cmd_blocks_t'(p.command_blocks);
          piece_req.left_before <= cmd_blocks_t'(p.left_before);
          piece_req.left_after <= cmd_blocks_t'(p.left_after);
          piece_req.copy <= 1'b0;
        end
      end
    end
  end

  // Charge the model as the design selects a piece; grants follow once the window has room
  piece_t selected[NUM_NS][$];

  always @(posedge clk) begin
    if (rst_n && dut.select) begin
      int ns;
      piece_t p;
      real charge[4];
      bit hits[4];
      bit holds;
      ns = int'(dut.grant_ns);
      if (requested[ns].size() == 0) begin
        fail($sformatf("namespace %0d selected with no piece requested", ns));
      end else begin
        p = requested[ns].pop_front();
        piece_charges(ns, p, charge, hits);
        holds = 1'b1;
        for (int k = 0; k < 4; k++) begin
          if (hits[k] && level[ns][k] <= -PHASE_CYCLES * rate_per_cycle(ns, k) - share_lag(ns, k)) begin
            holds = 1'b0;
          end
        end
        if (ns_cfg[ns].rate_en && ns_cfg[ns].rate_hard && !holds) begin
          fail($sformatf("Hard namespace %0d admitted without tokens (bytes %0.1f, cmds %0.3f)",
                         ns, level[ns][0], level[ns][2]));
        end
        if (holds) begin
          for (int k = 0; k < 4; k++) begin
            if (hits[k]) level[ns][k] -= charge[k];
          end
        end
        if (ns_cfg[ns].rate_en && ns_cfg[ns].rate_hard) begin
          for (int k = 2; k < 4; k++) begin
            if (hits[k]) model_commands[ns][k] += charge[k];
          end
        end
        if (measure) grant_cycles.push_back(cycle);
        if (last_grant_cycle[ns] == cycle - 1) begin
          fail($sformatf("namespace %0d selected in consecutive cycles", ns));
        end
        if (last_grant_cycle[ns] == cycle - 2) pairs_two_apart[ns]++;
        last_grant_cycle[ns] = cycle;
        if (measure) begin
          measured_bytes[ns] += p.bytes;
          measured_count[ns]++;
          for (int k = 0; k < 4; k++) begin
            if (hits[k]) measured_charge[ns][k] += charge[k];
          end
        end
        selected[ns].push_back(p);
      end
    end
  end

  // Move a stopped namespace's piece to the grant order without a charge
  bit selected_free[NUM_NS][$];
  int free_taken;
  logic [NUM_NS-1:0] free_before;
  logic [NUM_NS-1:0] free_before2;
  bit free_charge_last;
  logic [$bits(dut.window_sum)-1:0] free_sum_last;

  always @(posedge clk) begin
    if (rst_n && dut.select) begin
      selected_free[int'(dut.grant_ns)].push_back(1'b0);
    end
    if (rst_n && dut.free_go) begin
      int ns;
      ns = int'(dut.free_index);
      if (!free_before[ns]) begin
        fail($sformatf("namespace %0d admitted free without its free bit", ns));
      end
      if (requested[ns].size() == 0) begin
        fail($sformatf("namespace %0d admitted free with no piece requested", ns));
      end else begin
        selected[ns].push_back(requested[ns].pop_front());
        selected_free[ns].push_back(1'b1);
        free_taken++;
      end
    end
    if (rst_n && dut.charge_pending && !dut.charge_free && free_ns[int'(dut.charge_ns)]
        && free_before[int'(dut.charge_ns)] && free_before2[int'(dut.charge_ns)]) begin
      fail($sformatf("namespace %0d charged while its free bit was set", int'(dut.charge_ns)));
    end
    if (rst_n && free_charge_last && (dut.window_sum != free_sum_last)) begin
      fail("free piece added to the window");
    end
    free_before <= free_ns;
    free_before2 <= free_before;
    free_charge_last <= rst_n && dut.charge_pending && dut.charge_free;
    free_sum_last <= dut.sum_after_release;
  end

  // Take grants in selection order and check the window
  always @(posedge clk) begin
    if (!rst_n) begin
      piece_gnt_ready <= 1'b0;
    end else begin
      piece_gnt_ready <= ($urandom_range(1, 100) <= ready_pct);
      if (piece_gnt_valid && piece_gnt_ready) begin
        int ns;
        piece_t p;
        release_t rel;
        ns = int'(piece_gnt_ns);
        if (selected[ns].size() == 0) begin
          fail($sformatf("grant for namespace %0d with no piece selected", ns));
        end else begin
          bit free;
          p = selected[ns].pop_front();
          free = selected_free[ns].pop_front();
          outstanding[ns]--;
          if (piece_gnt_free != free) begin
            fail($sformatf("grant for namespace %0d with free flag %0d, expected %0d", ns,
                           piece_gnt_free, free));
          end
          // A free piece holds no window bytes, so it is never released
          if (!free) begin
            if (in_progress != 0 && in_progress + p.bytes > longint'(io_cfg.admit_window)) begin
              fail($sformatf("window exceeded: %0d + %0d > %0d", in_progress, p.bytes,
                             io_cfg.admit_window));
            end
            in_progress += p.bytes;
            rel.bytes = p.bytes;
            rel.due = cycle + $urandom_range(latency_min, latency_max);
            releases.push_back(rel);
          end
        end
      end
    end
  end

  // Return finished pieces to the window, one a cycle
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
          in_progress -= releases[i].bytes;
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
    while (waited < 400000) begin
      int left;
      left = releases.size();
      foreach (outstanding[n]) left += outstanding[n];
      if (left == 0) break;
      @(posedge clk);
      waited++;
    end
    for (int n = 0; n < NUM_NS; n++) begin
      if (outstanding[n] != 0) begin
        fail($sformatf("%s: namespace %0d still waits for %0d grants", phase, n, outstanding[n]));
      end
      pieces_left[n] = 0;
    end
    $display("[%0d] %s: drained", cycle, phase);
  endtask

  task automatic set_limits(input int ns, input bit enable, input bit hard, input int bw,
                            input int iops, input int wrbwr, input int wriops);
    ns_cfg[ns].rate_en = enable;
    ns_cfg[ns].rate_hard = hard;
    ns_cfg[ns].bw_limit = 24'(bw);
    ns_cfg[ns].iops_limit = 24'(iops);
    ns_cfg[ns].wr_bw_ratio = 8'(wrbwr);
    ns_cfg[ns].wr_iops_ratio = 8'(wriops);
  endtask

  // Run traffic past a warm-up, then measure it over a window and give the window's length
  task automatic measure_window(input int warm_cycles, input int window_cycles, output longint span);
    longint first;
    drive_enable = 1'b1;
    wait_cycles(warm_cycles);
    reset_measure();
    first = cycle;
    measure = 1'b1;
    wait_cycles(window_cycles);
    measure = 1'b0;
    span = cycle - first;
  endtask

  task automatic reset_measure();
    for (int n = 0; n < NUM_NS; n++) begin
      measured_bytes[n] = 0;
      measured_count[n] = 0;
      pairs_two_apart[n] = 0;
      for (int k = 0; k < 4; k++) measured_charge[n][k] = 0.0;
    end
  endtask

  // Compare each namespace's share of bytes or commands with its weight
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
    $display("[%0d] %s: %0.4f %s a cycle over all namespaces", cycle, phase,
             total_measured / real'(measure_span), by_count ? "pieces" : "bytes");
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

  // Check a saturated Hard namespace against its ceiling over the measured interval
  task automatic check_ceiling(input string phase, input int ns, input int k, input longint span,
                               input real largest_charge);
    real expected;
    real slack;
    real got;
    expected = rate_per_cycle(ns, k) * real'(span);
    slack = rate_per_cycle(ns, k) * (1024.0 + PHASE_CYCLES) + largest_charge + share_lag(ns, k);
    got = measured_charge[ns][k];
    $display("[%0d] %s: namespace %0d bucket %0d charged %0.1f, ceiling %0.1f (%0.3f%%), bound %0.1f",
             cycle, phase, ns, k, got, expected, 100.0 * (got - expected) / expected, slack);
    if (got > expected + slack || got < expected - slack) begin
      fail($sformatf("%s: namespace %0d charged %0.1f against %0.1f +- %0.1f", phase, ns, got,
                     expected, slack));
    end
  endtask

  // Tokens gained by a bucket of the design over an interval, against the configured rate
  task automatic check_refill(input string phase, input int ns, input int k, input longint span,
                              input real gained_units, input real units_per_token);
    real expected;
    real error_pct;
    expected = rate_per_cycle(ns, k) * real'(span);
    error_pct = 100.0 * (gained_units / units_per_token - expected) / expected;
    $display("[%0d] %s: namespace %0d bucket %0d gained %0.2f tokens, expected %0.2f (%0.4f%%)",
             cycle, phase, ns, k, gained_units / units_per_token, expected, error_pct);
    if (error_pct > REFILL_TOLERANCE_PCT || error_pct < -REFILL_TOLERANCE_PCT) begin
      fail($sformatf("%s: refill error %0.4f%%", phase, error_pct));
    end
  endtask

  initial begin
    int weight[NUM_NS];
    longint start_cycle;
    longint span;
    real start_level[4];
    real end_level[4];

    errors = 0;
    in_progress = 0;
    drive_enable = 1'b0;
    measure = 1'b0;
    race_watch = 1'b0;
    ready_pct = 100;
    adm_req_valid = 1'b0;
    adm_req = '0;
    adm_cmd_ready = 1'b1;
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n] = '0;
      ns_cfg[n].valid = 1'b1;
      ns_cfg[n].tenant = tenant_t'(n);
      outstanding[n] = 0;
      pieces_left[n] = 0;
      last_grant_cycle[n] = -10;
      for (int k = 0; k < 4; k++) begin
        level[n][k] = 0.0;
        applied_commands[n][k] = 0.0;
        model_commands[n][k] = 0.0;
      end
      applied_units[n] = 0.0;
    end
    sq_deleting = '0;
    free_ns = '0;
    free_taken = 0;
    io_cfg = '0;
    io_cfg.mdts = 4'd6;
    io_cfg.admit_window = 32'h0010_0000;
    request_budget = -1;
    reset_measure();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    // Random traffic on mixed limits, random grant backpressure
    $display("[%0d] random: 8 namespaces, Hard and Soft, window 64 KiB", cycle);
    io_cfg.admit_window = 32'h0001_0000;
    for (int n = 0; n < 8; n++) begin
      active_ns.push_back(n * 4 + 1);
      set_limits(n * 4 + 1, n != 0, n[0], (n < 5) ? 500 + 700 * n : 0, (n > 3) ? 2000 * n : 0,
                 8 + 4 * n, 16 + 8 * n);
    end
    piece_min = 512;
    piece_max = 65536;
    write_pct = 50;
    command_pieces = 4;
    latency_min = 5;
    latency_max = 300;
    ready_pct = 70;
    wait_cycles(3000);
    drive_enable = 1'b1;
    wait_cycles(60000);
    drain("random");

    // One unlimited namespace: two entries waiting are admitted two cycles apart
    $display("[%0d] back-to-back: one namespace, grants always taken", cycle);
    active_ns = {3};
    set_limits(3, 1'b0, 1'b0, 0, 0, 16, 16);
    io_cfg.admit_window = 32'hFFFF_FFFF;
    ready_pct = 100;
    piece_min = 512;
    piece_max = 512;
    command_pieces = 1;
    latency_min = 1;
    latency_max = 4;
    reset_measure();
    measure = 1'b1;
    drive_enable = 1'b1;
    wait_cycles(4000);
    measure = 1'b0;
    drain("back-to-back");
    $display("[%0d] back-to-back: %0d admissions, %0d two cycles after the previous", cycle,
             measured_count[3], pairs_two_apart[3]);
    if (pairs_two_apart[3] < 100) fail("back-to-back: entries of one namespace not admitted two cycles apart");

    // Hard namespace at zero slack: each piece empties the bucket exactly
    $display("[%0d] zero slack: Hard namespace, piece charge equal to the bucket depth", cycle);
    active_ns = {6};
    set_limits(6, 1'b1, 1'b1, 4096, 0, 16, 16);
    piece_min = 4096;
    piece_max = 4096;
    write_pct = 0;
    latency_min = 10;
    latency_max = 20;
    wait_cycles(2000);
    reset_measure();
    start_cycle = cycle;
    measure = 1'b1;
    drive_enable = 1'b1;
    wait_cycles(20000);
    measure = 1'b0;
    check_ceiling("zero slack", 6, 0, cycle - start_cycle, 4096.0);
    drain("zero slack");

    // Hard byte ceiling with writes at WRBWR 1.5, and exact refill
    $display("[%0d] hard bytes: WRBWR 1.5, mixed reads and writes", cycle);
    active_ns = {9};
    set_limits(9, 1'b1, 1'b1, 2330, 0, 24, 16);
    piece_min = 512;
    piece_max = 4096;
    write_pct = 50;
    command_pieces = 8;
    latency_min = 50;
    latency_max = 200;
    drive_enable = 1'b1;
    wait_cycles(5000);
    reset_measure();
    for (int k = 0; k < 4; k++) start_level[k] = real'(dut.u_bucket.bucket[k][9]);
    applied_units[9] = 0.0;
    start_cycle = cycle;
    measure = 1'b1;
    wait_cycles(200000);
    measure = 1'b0;
    for (int k = 0; k < 4; k++) end_level[k] = real'(dut.u_bucket.bucket[k][9]);
    check_ceiling("hard bytes", 9, 0, cycle - start_cycle, 4096.0 * 1.5);
    check_refill("hard bytes", 9, 0, cycle - start_cycle,
                 end_level[0] - start_level[0] + applied_units[9], 32.0);
    drain("hard bytes");

    // Hard byte ceiling on writes at WRBWR 0.5, where the write bytes bucket binds
    $display("[%0d] hard write bytes: WRBWR 0.5, writes only", cycle);
    active_ns = {10};
    set_limits(10, 1'b1, 1'b1, 2330, 0, 8, 16);
    piece_min = 512;
    piece_max = 4096;
    write_pct = 100;
    command_pieces = 8;
    latency_min = 50;
    latency_max = 200;
    measure_window(5000, 100000, span);
    check_ceiling("hard write bytes", 10, 1, span, 4096.0);
    drain("hard write bytes");

    // Hard command ceiling with WRIOPSR 2
    $display("[%0d] hard commands: WRIOPSR 2, writes only", cycle);
    active_ns = {12};
    set_limits(12, 1'b1, 1'b1, 0, 1200, 16, 32);
    piece_min = 512;
    piece_max = 4096;
    write_pct = 100;
    command_pieces = 1;
    measure_window(5000, 200000, span);
    check_ceiling("hard commands", 12, 2, span, 2.0);
    drain("hard commands");
    check_command_shares("hard commands", 12);

    // Hard command ceiling with commands of up to 8 pieces, each charged its share
    $display("[%0d] hard command shares: WRIOPSR 2, commands of 1 to 8 pieces", cycle);
    active_ns = {13};
    set_limits(13, 1'b1, 1'b1, 0, 3000, 16, 32);
    piece_min = 512;
    piece_max = 65536;
    write_pct = 50;
    command_pieces = 8;
    measure_window(5000, 200000, span);
    check_ceiling("hard command shares", 13, 2, span, 2.0);
    drain("hard command shares");
    check_command_shares("hard command shares", 13);

    // Two pieces of one Hard namespace whose bucket holds exactly two commands go two cycles
    // apart, or four when the deficit round robin refills in between. With exactly one command
    // the bucket is at zero after the first, and the second waits for a bucket refill, which
    // lands within four cycles of the charge in about 1 round of 8.
    $display("[%0d] zero slack: one Hard namespace, bucket depth of two and of one command", cycle);
    active_ns = {16};
    piece_min = 4096;
    piece_max = 4096;
    write_pct = 0;
    command_pieces = 1;
    latency_min = 10;
    latency_max = 20;
    for (int depth = 2; depth >= 1; depth--) begin
      int apart;
      set_limits(16, 1'b1, 1'b1, 0, 1024 * depth, 16, 16);
      apart = 0;
      request_budget = 0;
      drive_enable = 1'b1;
      for (int round = 0; round < 20; round++) begin
        wait_cycles(2400);
        grant_cycles.delete();
        measure = 1'b1;
        request_budget = 2;
        wait_cycles(1200);
        measure = 1'b0;
        if (grant_cycles.size() > 0) begin
          $display("[%0d] zero slack: round %0d, %0d admissions, first at %0d, last at %0d", cycle,
                   round, grant_cycles.size(), grant_cycles[0], grant_cycles[$]);
        end
        if (grant_cycles.size() != 2) begin
          fail($sformatf("zero slack: %0d admissions in a round, not 2", grant_cycles.size()));
        end else if (grant_cycles[1] - grant_cycles[0] <= 4) begin
          apart++;
        end
      end
      drain("zero slack");
      request_budget = -1;
      $display("[%0d] zero slack: depth %0d commands, %0d of 20 rounds admitted within four cycles",
               cycle, depth, apart);
      if (depth == 2 && apart != 20) fail("zero slack: full bucket did not admit back to back");
      if (depth == 1 && apart > 6) fail("zero slack: empty bucket admitted its second piece");
    end

    // Soft namespace alone takes spare capacity, Hard beside it does not
    $display("[%0d] soft spare: Soft and Hard namespaces at 500 bytes per 1024 cycles", cycle);
    active_ns = {14, 15};
    set_limits(14, 1'b1, 1'b0, 500, 0, 16, 16);
    set_limits(15, 1'b1, 1'b1, 500, 0, 16, 16);
    piece_min = 512;
    piece_max = 512;
    write_pct = 0;
    latency_min = 20;
    latency_max = 40;
    drive_enable = 1'b1;
    write_pct = 0;
    wait_cycles(2000);
    reset_measure();
    start_cycle = cycle;
    measure = 1'b1;
    wait_cycles(50000);
    measure = 1'b0;
    check_ceiling("soft spare", 15, 0, cycle - start_cycle, 512.0);
    $display("[%0d] soft spare: Soft namespace moved %0d bytes against a limit of %0.0f", cycle,
             measured_bytes[14], rate_per_cycle(14, 0) * real'(cycle - start_cycle));
    if (real'(measured_bytes[14]) < 10.0 * rate_per_cycle(14, 0) * real'(cycle - start_cycle)) begin
      fail("soft spare: Soft namespace did not use spare capacity");
    end
    drain("soft spare");

    // Soft byte limits sharing a window-bound backend
    $display("[%0d] soft bytes: RATE_BW 80000, 160000, 240000, 400000 behind a 32 KiB window", cycle);
    active_ns = {0, 7, 20, 31};
    weight = '{default: 0};
    weight[0] = 80000;
    weight[7] = 160000;
    weight[20] = 240000;
    weight[31] = 400000;
    foreach (active_ns[i]) set_limits(active_ns[i], 1'b1, 1'b0, weight[active_ns[i]], 0, 16, 16);
    io_cfg.admit_window = 32'h0000_8000;
    piece_min = 512;
    piece_max = 8192;
    command_pieces = 4;
    latency_min = 150;
    latency_max = 350;
    drive_enable = 1'b1;
    wait_cycles(5000);
    reset_measure();
    measure = 1'b1;
    wait_cycles(200000);
    measure = 1'b0;
    measure_span = 200000;
    check_share("soft bytes", weight, 1'b0);
    drain("soft bytes");

    // Soft command limits, 200k and 100k IOPS equivalents, behind a window
    $display("[%0d] soft commands: RATE_IOPS 46600 and 23300 behind an 8 KiB window", cycle);
    active_ns = {2, 21};
    weight = '{default: 0};
    weight[2] = 46600;
    weight[21] = 23300;
    foreach (active_ns[i]) set_limits(active_ns[i], 1'b1, 1'b0, 0, weight[active_ns[i]], 16, 16);
    io_cfg.admit_window = 32'h0000_2000;
    piece_min = 512;
    piece_max = 4096;
    command_pieces = 1;
    latency_min = 100;
    latency_max = 200;
    drive_enable = 1'b1;
    wait_cycles(5000);
    reset_measure();
    measure = 1'b1;
    wait_cycles(200000);
    measure = 1'b0;
    measure_span = 200000;
    check_share("soft commands", weight, 1'b1);
    drain("soft commands");

    // Pieces up to four times the window: one of them alone may pass it, and no other piece
    // may join it until it has finished
    $display("[%0d] small window: pieces of 512 bytes to 32 KiB behind an 8 KiB window", cycle);
    active_ns = {12, 13, 14};
    foreach (active_ns[i]) set_limits(active_ns[i], 1'b0, 1'b0, 0, 0, 16, 16);
    io_cfg.admit_window = 32'h0000_2000;
    piece_min = 512;
    piece_max = 32768;
    write_pct = 50;
    command_pieces = 2;
    latency_min = 20;
    latency_max = 200;
    ready_pct = 100;
    reset_measure();
    measure = 1'b1;
    drive_enable = 1'b1;
    wait_cycles(30000);
    measure = 1'b0;
    drain("small window");
    begin
      longint admitted;
      admitted = 0;
      foreach (active_ns[i]) admitted += measured_count[active_ns[i]];
      $display("[%0d] small window: %0d pieces admitted", cycle, admitted);
      if (admitted < 100) fail($sformatf("small window: only %0d pieces admitted", admitted));
    end

    // Soft namespaces on spare capacity while Hard buckets turn positive one at a time
    $display("[%0d] soft race: 4 Soft namespaces without tokens, 8 slow Hard namespaces", cycle);
    active_ns = {4, 5, 10, 11, 17, 18, 19, 22, 23, 24, 25, 26};
    for (int i = 0; i < 4; i++) set_limits(active_ns[i], 1'b1, 1'b0, 2000, 0, 16, 16);
    for (int i = 4; i < 12; i++) set_limits(active_ns[i], 1'b1, 1'b1, 60 + 7 * i, 0, 16, 16);
    io_cfg.admit_window = 32'hFFFF_FFFF;
    piece_min = 512;
    piece_max = 512;
    write_pct = 0;
    command_pieces = 1;
    latency_min = 1;
    latency_max = 4;
    ready_pct = 40;
    race_count = 0;
    race_watch = 1'b1;
    drive_enable = 1'b1;
    wait_cycles(100000);
    race_watch = 1'b0;
    drain("soft race");
    $display("[%0d] soft race: %0d cycles in which an eligible Soft namespace lost its turn to tokens",
             cycle, race_count);
    if (race_count == 0) fail("soft race: tokens never turned on beside an eligible Soft namespace");

    // Stopped commands: pieces of a Hard namespace deep in debt are taken at once and not charged
    $display("[%0d] free: Hard namespace in debt beside an unlimited busy one", cycle);
    begin
      longint free_start;
      io_cfg.admit_window = 32'h0002_0000;
      set_limits(9, 1'b1, 1'b1, 1, 0, 16, 16);
      set_limits(10, 1'b0, 1'b0, 0, 0, 16, 16);
      piece_min = 65536;
      piece_max = 65536;
      command_pieces = 1;
      write_pct = 50;
      latency_min = 200;
      latency_max = 400;
      ready_pct = 80;
      wait_cycles(200);
      active_ns = {9};
      request_budget = 3;
      drive_enable = 1'b1;
      wait_cycles(100);
      active_ns = {10};
      request_budget = -1;
      wait_cycles(3000);
      if (outstanding[9] != 2) begin
        fail($sformatf("free: namespace 9 has %0d pieces waiting before its free bit, expected 2",
                       outstanding[9]));
      end
      free_start = cycle;
      free_taken = 0;
      free_ns[9] = 1'b1;
      while (outstanding[9] != 0 && cycle - free_start < 200) @(posedge clk);
      $display("[%0d] free: %0d pieces granted free %0d cycles after the free bit", cycle,
               free_taken, cycle - free_start);
      if (outstanding[9] != 0 || free_taken != 2) begin
        fail($sformatf("free: %0d pieces left and %0d taken free after 200 cycles", outstanding[9],
                       free_taken));
      end
      if (cycle - free_start > 40) begin
        fail($sformatf("free: pieces took %0d cycles, bound 40", cycle - free_start));
      end
      free_ns[9] = 1'b0;
      drain("free");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
