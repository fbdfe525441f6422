// FIFO test

module tb_fifo;

  localparam int unsigned SMALL_DEPTH = 5;
  localparam int unsigned LARGE_DEPTH = 16;
  localparam int unsigned LARGE_WIDTH = 600;
  localparam int unsigned CYCLES = 40000;

  typedef logic [LARGE_WIDTH-1:0] wide_t;
  typedef logic [11:0] narrow_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int small_moved = 0;
  int large_moved = 0;
  int large_full_cycles = 0;

  logic small_in_valid;
  logic small_in_ready;
  narrow_t small_in_data;
  logic small_out_valid;
  logic small_out_ready;
  narrow_t small_out_data;
  logic [$clog2(SMALL_DEPTH+1)-1:0] small_count;
  narrow_t small_model[$];

  logic large_in_valid;
  logic large_in_ready;
  wide_t large_in_data;
  logic large_out_valid;
  logic large_out_ready;
  wide_t large_out_data;
  logic [$clog2(LARGE_DEPTH+1)-1:0] large_count;
  wide_t large_model[$];

  int push_bias;
  int pop_bias;

  always #1 clk = ~clk;

  fxn_lib_fifo #(
      .T(narrow_t),
      .DEPTH(SMALL_DEPTH)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(small_in_valid),
      .in_ready(small_in_ready),
      .in_data(small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data(small_out_data),
      .count(small_count)
  );

  fxn_lib_fifo #(
      .T(wide_t),
      .DEPTH(LARGE_DEPTH)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(large_in_valid),
      .in_ready(large_in_ready),
      .in_data(large_in_data),
      .out_valid(large_out_valid),
      .out_ready(large_out_ready),
      .out_data(large_out_data),
      .count(large_count)
  );

  function automatic wide_t wide_random();
    wide_t value;
    for (int i = 0; i < LARGE_WIDTH; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  initial begin
    small_in_valid = 1'b0;
    small_out_ready = 1'b0;
    large_in_valid = 1'b0;
    large_out_ready = 1'b0;
    small_in_data = '0;
    large_in_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_fifo: flop and RAM FIFOs against a queue model for %0d cycles", CYCLES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix every few thousand cycles
      if (cycle % 4000 == 0) begin
        push_bias = $urandom_range(1, 9);
        pop_bias = $urandom_range(1, 9);
        $display("tb_fifo: cycle %0d push bias %0d pop bias %0d", cycle, push_bias, pop_bias);
      end

      // Offer new data and readiness
      if (!small_in_valid || small_in_ready) begin
        small_in_valid = ($urandom_range(0, 9) < push_bias);
        small_in_data = narrow_t'($urandom());
      end
      if (!large_in_valid || large_in_ready) begin
        large_in_valid = ($urandom_range(0, 9) < push_bias);
        large_in_data = wide_random();
      end
      small_out_ready = ($urandom_range(0, 9) < pop_bias);
      large_out_ready = ($urandom_range(0, 9) < pop_bias);

      @(posedge clk);

      // Check the handshakes of this edge
      if (small_out_valid && small_out_ready) begin
        if (small_model.size() == 0 || small_out_data !== small_model[0]) begin
          $error("tb_fifo: small FIFO popped %h, expected %h", small_out_data,
                 (small_model.size() == 0) ? narrow_t'('x) : small_model[0]);
          errors++;
        end else begin
          void'(small_model.pop_front());
          small_moved++;
        end
      end
      if (small_in_valid && small_in_ready) begin
        small_model.push_back(small_in_data);
      end
      if (large_out_valid && large_out_ready) begin
        if (large_model.size() == 0 || large_out_data !== large_model[0]) begin
          $error("tb_fifo: large FIFO popped wrong data");
          errors++;
        end else begin
          void'(large_model.pop_front());
          large_moved++;
        end
      end
      if (large_in_valid && large_in_ready) begin
        large_model.push_back(large_in_data);
      end
      if (!large_in_ready) begin
        large_full_cycles++;
      end

      @(negedge clk);

      // Compare occupancy with the model
      if (small_count != small_model.size()) begin
        $error("tb_fifo: small count %0d, model %0d", small_count, small_model.size());
        errors++;
      end
      if (large_count != large_model.size()) begin
        $error("tb_fifo: large count %0d, model %0d", large_count, large_model.size());
        errors++;
      end
    end

    // Drain at full rate and check back-to-back pops
    large_in_valid = 1'b0;
    small_in_valid = 1'b0;
    large_out_ready = 1'b1;
    small_out_ready = 1'b1;
    repeat (LARGE_DEPTH + 4) begin
      @(posedge clk);
      if (large_out_valid) begin
        if (large_out_data !== large_model[0]) begin
          $error("tb_fifo: large FIFO drain mismatch");
          errors++;
        end
        void'(large_model.pop_front());
        large_moved++;
      end
      @(negedge clk);
    end

    $display("tb_fifo: moved %0d small and %0d large entries, large FIFO full %0d cycles",
             small_moved, large_moved, large_full_cycles);
    if (large_model.size() != 0) begin
      $error("tb_fifo: %0d large entries left after the drain", large_model.size());
      errors++;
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
