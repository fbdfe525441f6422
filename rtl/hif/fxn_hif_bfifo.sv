// Write response order queue

module fxn_hif_bfifo #(
    parameter int unsigned WIDTH = 10,
    parameter int unsigned DEPTH = 256
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AHEAD = 4;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_pending;
  logic [WIDTH-1:0] read_data;
  logic ahead_in_ready;
  logic [$clog2(AHEAD+1)-1:0] ahead_count;

  // Hold entries in the RAM
  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write_en(in_valid),
      .write_addr(write_ptr),
      .write_data(in_data),
      .read_en(read_issue),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

  assign read_issue = (stored != '0) && (32'(ahead_count) + 32'(read_pending) < AHEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
      count <= '0;
    end else begin
      if (in_valid) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(in_valid) - COUNT_W'(read_issue);
      read_pending <= read_issue;
      count <= count + COUNT_W'(in_valid) - COUNT_W'(out_valid && out_ready);
    end
  end

  // Keep the head ready ahead of the RAM latency
  fxn_lib_fifo #(
      .T(logic [WIDTH-1:0]),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(ahead_in_ready),
      .in_data(read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(ahead_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> count < COUNT_W'(DEPTH))
  else $error("fxn_hif_bfifo: overflow");
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> ahead_in_ready)
  else $error("fxn_hif_bfifo: look-ahead overflow");
`endif

endmodule
