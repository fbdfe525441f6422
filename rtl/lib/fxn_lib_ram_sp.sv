// Single-port RAM wrapper

module fxn_lib_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  // Read or write, one cycle read latency, no write mask
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_en) begin
        storage[addr] <= write_data;
      end else begin
        read_data <= storage[addr];
      end
    end
  end

endmodule
