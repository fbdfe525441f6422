// One-read one-write RAM wrapper

module fxn_lib_ram_1r1w #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [WIDTH-1:0]         write_data,
    input  logic                     read_en,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [WIDTH-1:0]         read_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_en) begin
      storage[write_addr] <= write_data;
    end
  end

  // Read port, one cycle latency, old data on a same-address write
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= storage[read_addr];
    end
  end

endmodule
