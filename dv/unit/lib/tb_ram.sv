// RAM wrapper test

module tb_ram;

  localparam int unsigned DEPTH_A = 300;
  localparam int unsigned WIDTH_A = 100;
  localparam int unsigned DEPTH_B = 512;
  localparam int unsigned WIDTH_B = 576;
  localparam int unsigned DEPTH_C = 16;
  localparam int unsigned WIDTH_C = 40;
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  int errors = 0;

  logic a_write_en;
  logic [$clog2(DEPTH_A)-1:0] a_write_addr;
  logic [WIDTH_A-1:0] a_write_data;
  logic a_read_en;
  logic [$clog2(DEPTH_A)-1:0] a_read_addr;
  logic [WIDTH_A-1:0] a_read_data;
  logic [WIDTH_A-1:0] a_model[DEPTH_A];
  logic [WIDTH_A-1:0] a_expect;
  logic a_known[DEPTH_A];
  logic a_expect_known;

  logic b_enable;
  logic b_write_en;
  logic [$clog2(DEPTH_B)-1:0] b_addr;
  logic [WIDTH_B-1:0] b_write_data;
  logic [WIDTH_B-1:0] b_read_data;
  logic [WIDTH_B-1:0] b_model[DEPTH_B];
  logic [WIDTH_B-1:0] b_expect;
  logic b_known[DEPTH_B];
  logic b_expect_known;

  logic c_write_en;
  logic [$clog2(DEPTH_C)-1:0] c_write_addr;
  logic [WIDTH_C-1:0] c_write_data;
  logic c_read_en;
  logic [$clog2(DEPTH_C)-1:0] c_read_addr;
  logic [WIDTH_C-1:0] c_read_data;
  logic [WIDTH_C-1:0] c_model[DEPTH_C];
  logic [WIDTH_C-1:0] c_expect;
  logic c_known[DEPTH_C];
  logic c_expect_known;

  always #1 clk = ~clk;

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH_A),
      .WIDTH(WIDTH_A)
  ) u_ram_a (
      .clk(clk),
      .write_en(a_write_en),
      .write_addr(a_write_addr),
      .write_data(a_write_data),
      .read_en(a_read_en),
      .read_addr(a_read_addr),
      .read_data(a_read_data)
  );

  fxn_lib_ram_sp #(
      .DEPTH(DEPTH_B),
      .WIDTH(WIDTH_B)
  ) u_ram_b (
      .clk(clk),
      .enable(b_enable),
      .write_en(b_write_en),
      .addr(b_addr),
      .write_data(b_write_data),
      .read_data(b_read_data)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH_C),
      .WIDTH(WIDTH_C)
  ) u_ram_c (
      .clk(clk),
      .write_en(c_write_en),
      .write_addr(c_write_addr),
      .write_data(c_write_data),
      .read_en(c_read_en),
      .read_addr(c_read_addr),
      .read_data(c_read_data)
  );

  function automatic logic [WIDTH_B-1:0] wide_random();
    logic [WIDTH_B-1:0] value;
    for (int i = 0; i < WIDTH_B; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  initial begin
    a_write_en = 1'b0;
    a_read_en = 1'b0;
    b_enable = 1'b0;
    b_write_en = 1'b0;
    c_write_en = 1'b0;
    c_read_en = 1'b0;
    for (int i = 0; i < DEPTH_A; i++) a_known[i] = 1'b0;
    for (int i = 0; i < DEPTH_B; i++) b_known[i] = 1'b0;
    for (int i = 0; i < DEPTH_C; i++) c_known[i] = 1'b0;
    c_expect_known = 1'b0;
    a_expect_known = 1'b0;
    b_expect_known = 1'b0;
    $display("tb_ram: random reads and writes against a plain array for %0d cycles", CYCLES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive new requests
      a_write_en <= ($urandom_range(0, 1) == 1);
      a_write_addr <= $urandom_range(0, DEPTH_A - 1);
      a_write_data <= WIDTH_A'(wide_random());
      a_read_en <= ($urandom_range(0, 2) != 0);
      a_read_addr <= $urandom_range(0, DEPTH_A - 1);
      b_enable <= ($urandom_range(0, 3) != 0);
      b_write_en <= ($urandom_range(0, 1) == 1);
      b_addr <= $urandom_range(0, DEPTH_B - 1);
      b_write_data <= wide_random();
      c_write_en <= ($urandom_range(0, 1) == 1);
      c_write_addr <= $urandom_range(0, DEPTH_C - 1);
      c_write_data <= WIDTH_C'(wide_random());
      c_read_en <= ($urandom_range(0, 2) != 0);
      c_read_addr <= $urandom_range(0, DEPTH_C - 1);
      @(posedge clk);
      @(negedge clk);

      // Check read data of the previous cycle's reads
      if (a_read_en) begin
        a_expect = a_model[a_read_addr];
        a_expect_known = a_known[a_read_addr];
      end
      if (b_enable && !b_write_en) begin
        b_expect = b_model[b_addr];
        b_expect_known = b_known[b_addr];
      end
      if (c_read_en) begin
        c_expect = c_model[c_read_addr];
        c_expect_known = c_known[c_read_addr];
      end
      if (c_write_en) begin
        c_model[c_write_addr] = c_write_data;
        c_known[c_write_addr] = 1'b1;
      end
      if (a_write_en) begin
        a_model[a_write_addr] = a_write_data;
        a_known[a_write_addr] = 1'b1;
      end
      if (b_enable && b_write_en) begin
        b_model[b_addr] = b_write_data;
        b_known[b_addr] = 1'b1;
      end
      if (a_expect_known && a_read_data !== a_expect) begin
        $error("tb_ram: 1r1w read %h expected %h", a_read_data, a_expect);
        errors++;
      end
      if (c_expect_known && c_read_data !== c_expect) begin
        $error("tb_ram: flop 1r1w read %h expected %h", c_read_data, c_expect);
        errors++;
      end
      if (b_expect_known && b_read_data !== b_expect) begin
        $error("tb_ram: single-port read mismatch");
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d mismatches)", errors);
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
