// RAM-backed queue with prefetch

module fxn_dmov_qram #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic fetch;
  logic fetch_pending;
  logic push;
  logic prefetch_ready;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;
  T read_data;

  assign in_ready = (stored != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign fetch = (stored != '0) && ((32'(prefetch_count) + 32'(fetch_pending)) < PREFETCH_DEPTH);

  // Move pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      fetch_pending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(push) - COUNT_W'(fetch);
      fetch_pending <= fetch;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(T))
  ) u_ram (
      .clk(clk),
      .write_en(push),
      .write_addr(write_ptr),
      .write_data(in_data),
      .read_en(fetch),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

  fxn_lib_fifo #(
      .T(T),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetch_pending),
      .in_ready(prefetch_ready),
      .in_data(read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(prefetch_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending |-> prefetch_ready)
  else $error("fxn_dmov_qram: prefetch overflow");
  assert property (@(posedge clk) disable iff (!rst_n) stored <= COUNT_W'(DEPTH))
  else $error("fxn_dmov_qram: count past depth");
`endif

endmodule
