// Cycle watchdog of the unit benches

module fxn_tb_watchdog #(
    parameter longint unsigned DefaultLimit = 1_000_000
) (
    input logic clk
);
  longint unsigned cycles;
  longint unsigned limit;

  // Take the limit of the test
  initial begin
    cycles = 0;
    limit  = DefaultLimit;
    if ($value$plusargs("max_cycles=%d", limit)) $display("watchdog: limit %0d cycles", limit);
  end

  // Fail a test that runs past its limit
  // The limit counts clock cycles, so a hanging test fails after the same simulated time on
  // every machine, whatever its load.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles + 1 >= limit) begin
      $display("ERROR: cycle watchdog: no end after %0d cycles", limit);
      $display("TEST FAILED (cycle watchdog)");
      $finish;
    end
  end

  // Report the length of the run
  final $display("watchdog: %0d cycles run", cycles);
endmodule
