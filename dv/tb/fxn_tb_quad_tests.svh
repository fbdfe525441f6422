// Tests of the four-instance bench

  // Call a task of one instance by its index
  task automatic quad_setup_one(int index);
    case (index)
      0: port0.quad_setup();
      1: port1.quad_setup();
      2: port2.quad_setup();
      default: port3.quad_setup();
    endcase
  endtask

  task automatic quad_traffic_one(int index, int rounds);
    case (index)
      0: port0.quad_traffic(rounds);
      1: port1.quad_traffic(rounds);
      2: port2.quad_traffic(rounds);
      default: port3.quad_traffic(rounds);
    endcase
  endtask

  function automatic void quad_end_one(int index);
    case (index)
      0: port0.quad_end_traffic();
      1: port1.quad_end_traffic();
      2: port2.quad_end_traffic();
      default: port3.quad_end_traffic();
    endcase
  endfunction

  task automatic quad_quiet_one(int index);
    case (index)
      0: port0.quad_quiet();
      1: port1.quad_quiet();
      2: port2.quad_quiet();
      default: port3.quad_quiet();
    endcase
  endtask

  task automatic quad_reset_one(int index);
    case (index)
      0: port0.quad_reset();
      1: port1.quad_reset();
      2: port2.quad_reset();
      default: port3.quad_reset();
    endcase
  endtask

  task automatic quad_release_one(int index, bit write_first);
    case (index)
      0: port0.quad_release(write_first);
      1: port1.quad_release(write_first);
      2: port2.quad_release(write_first);
      default: port3.quad_release(write_first);
    endcase
  endtask

  function automatic void quad_check_cut_one(int index);
    case (index)
      0: port0.quad_check_cut_writes();
      1: port1.quad_check_cut_writes();
      2: port2.quad_check_cut_writes();
      default: port3.quad_check_cut_writes();
    endcase
  endfunction

  function automatic int rounds_of(int index);
    case (index)
      0: return port0.rounds_done;
      1: return port1.rounds_done;
      2: return port2.rounds_done;
      default: return port3.rounds_done;
    endcase
  endfunction

  function automatic int backend_holds(int index);
    case (index)
      0: return backend.gen_lane[0].model.outstanding_count;
      1: return backend.gen_lane[1].model.outstanding_count;
      2: return backend.gen_lane[2].model.outstanding_count;
      default: return backend.gen_lane[3].model.outstanding_count;
    endcase
  endfunction

  function automatic int errors_of(int index);
    case (index)
      0: return port0.env.errors;
      1: return port1.env.errors;
      2: return port2.env.errors;
      default: return port3.env.errors;
    endcase
  endfunction

  function automatic bit offers_read(int index);
    return med_rd_tvalid[index] || med_rsp_valid[index];
  endfunction

  function automatic void quad_fail(string message);
    $error("[%0d] %s", cycle, message);
    port0.env.errors++;
  endfunction

  // Bring up every instance at once
  task automatic quad_setup_all();
    fork
      quad_setup_one(0);
      quad_setup_one(1);
      quad_setup_one(2);
      quad_setup_one(3);
    join
    $display("[%0d] four instances ready", cycle);
  endtask

  // Stop one instance after some rounds, then wait until the backend holds its requests
  task automatic quad_stop_in_traffic(int index, int rounds, bit on_offer);
    longint unsigned limit = cycle + 400000;
    // Poll, because a wait on a function call is not woken in every simulator
    while (rounds_of(index) < rounds && cycle <= limit) @(posedge clk);
    quad_quiet_one(index);
    while (backend_holds(index) == 0 && cycle < limit) @(posedge clk);
    if (backend_holds(index) == 0) quad_fail($sformatf("instance %0d sent no media request to be caught by its reset", index));
    if (on_offer) begin
      longint unsigned wait_limit = cycle + 20000;
      while (!offers_read(index) && cycle < wait_limit) @(posedge clk);
    end
    $display("[%0d] instance %0d stopped with %0d requests in the backend, read beat or response offered %0d",
             cycle, index, backend_holds(index), offers_read(index));
  endtask

  // End the traffic of the instances beside the reset ones once those have recovered
  // The bystanders finish the round in progress. Rounds after the recovery would only repeat
  // the traffic of a bench without resets.
  function automatic void quad_end_bystanders(bit [Instances-1:0] reset_ones);
    for (int i = 0; i < Instances; i++) if (!reset_ones[i]) quad_end_one(i);
    $display("[%0d] traffic beside the reset ends with the rounds in progress", cycle);
  endfunction

  // Bring a reset instance back and give it traffic
  task automatic quad_recover(int index, bit write_first, int rounds);
    quad_release_one(index, write_first);
    quad_check_cut_one(index);
    quad_setup_one(index);
    quad_traffic_one(index, rounds);
    $display("[%0d] instance %0d ran %0d rounds after its reset", cycle, index, rounds_of(index));
  endtask

  // One instance reset in mid-traffic while the other three move data
  task automatic test_quad_reset_one();
    int rounds_before[Instances];
    quad_setup_all();
    fork
      quad_traffic_one(0, 100);
      quad_traffic_one(2, 100);
      quad_traffic_one(3, 100);
      begin
        quad_traffic_one(1, 100);
      end
      begin
        quad_stop_in_traffic(1, 1, 1);
        for (int i = 0; i < Instances; i++) rounds_before[i] = rounds_of(i);
        quad_reset_one(1);
        quad_recover(1, 0, 2);
        quad_end_bystanders(4'b0010);
      end
    join
    for (int i = 0; i < Instances; i++)
    if (i != 1 && rounds_of(i) <= rounds_before[i]) quad_fail($sformatf("instance %0d moved no data beside the reset", i));
  endtask

  // Two instances reset in the same cycle, the other two moving data
  task automatic test_quad_reset_two();
    quad_setup_all();
    fork
      quad_traffic_one(1, 100);
      quad_traffic_one(3, 100);
      quad_traffic_one(0, 100);
      quad_traffic_one(2, 100);
      begin
        fork
          quad_stop_in_traffic(0, 1, 0);
          quad_stop_in_traffic(2, 1, 0);
        join
        @(posedge clk);
        fork
          quad_reset_one(0);
          quad_reset_one(2);
        join
        fork
          quad_recover(0, 1, 2);
          quad_recover(2, 0, 2);
        join
        quad_end_bystanders(4'b0101);
      end
    join
  endtask

  // Accesses in the first cycle after the reset, twice, while the others move data
  task automatic test_quad_first_access();
    quad_setup_all();
    fork
      quad_traffic_one(0, 100);
      quad_traffic_one(1, 100);
      quad_traffic_one(2, 100);
      quad_traffic_one(3, 100);
      begin
        quad_stop_in_traffic(3, 1, 1);
        quad_reset_one(3);
        quad_release_one(3, 1);
        quad_check_cut_one(3);
        quad_setup_one(3);
        fork
          quad_traffic_one(3, 100);
        join_none
        quad_stop_in_traffic(3, rounds_of(3) + 1, 1);
        quad_reset_one(3);
        quad_recover(3, 0, 1);
        quad_end_bystanders(4'b1000);
      end
    join
  endtask

  task automatic run_quad_test(string name);
    case (name)
      "quad_reset_one": test_quad_reset_one();
      "quad_reset_two": test_quad_reset_two();
      "quad_first_access": test_quad_first_access();
      default: quad_fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Drain every instance, check its model and give the verdict
  task automatic finish_quad();
    int errors = 0;
    fork
      port0.wait_idle(100000);
      port1.wait_idle(100000);
      port2.wait_idle(100000);
      port3.wait_idle(100000);
    join
    port0.final_checks();
    port1.final_checks();
    port2.final_checks();
    port3.final_checks();
    for (int i = 0; i < Instances; i++) begin
      $display("instance %0d: %0d rounds, %0d mismatches, %0d media requests taken", i, rounds_of(i),
               errors_of(i), backend.taken[i]);
      errors += errors_of(i);
    end
    $display("%0d cycles", cycle);
    finished = 1;
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask
