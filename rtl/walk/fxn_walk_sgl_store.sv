// SGL descriptor line store

module fxn_walk_sgl_store
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_CTX = AXI_ID_SGL_NUM,
    localparam int unsigned CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned PAGE_LINE_W = $clog2(HOST_PAGE_BYTES / 64)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Beats of descriptor reads
    input  logic                   beat_valid,
    input  logic [      CTX_W-1:0] beat_index,
    input  logic [PAGE_LINE_W-1:0] beat_line,
    input  logic [    HDATA_W-1:0] beat_data,
    input  logic                   beat_err,
    output logic [    NUM_CTX-1:0] beat_written,
    // Line reads, one a cycle, answered in the next cycle
    input  logic [    NUM_CTX-1:0] read_req,
    input  logic [PAGE_LINE_W-1:0] read_line   [NUM_CTX],
    output logic [    NUM_CTX-1:0] read_grant,
    output logic [    HDATA_W-1:0] read_data,
    output logic                   read_err
);

  localparam int unsigned ENTRY_W = CTX_W + PAGE_LINE_W;
  localparam int unsigned DEPTH = NUM_CTX << PAGE_LINE_W;

  // Register each beat before its write
  logic write_valid;
  logic [ENTRY_W-1:0] write_entry;
  logic [HDATA_W-1:0] write_data;
  logic write_err;
  logic [CTX_W-1:0] write_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      write_entry <= {beat_index, beat_line};
      write_data  <= beat_data;
      write_err   <= beat_err;
    end
  end

  assign write_index = write_entry[ENTRY_W-1:PAGE_LINE_W];

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      beat_written[index] = write_valid && (write_index == CTX_W'(index));
    end
  end

  // Pick one context's read a cycle
  logic [CTX_W-1:0] read_index;
  logic read_any;
  logic [ENTRY_W-1:0] read_entry;

  fxn_lib_rr_arb #(
      .N(NUM_CTX)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_req),
      .advance(read_any),
      .grant(read_grant),
      .grant_index(read_index),
      .grant_valid(read_any)
  );

  assign read_entry = {read_index, read_line[read_index]};

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HDATA_W),
      .HOLD (1'b0)
  ) u_ram (
      .clk(clk),
      .write_en(write_valid),
      .write_addr(write_entry),
      .write_data(write_data),
      .read_en(read_any),
      .read_addr(read_entry),
      .read_data(read_data)
  );

  // Keep each line's response beside the RAM
  logic [DEPTH-1:0] line_bad;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      line_bad[write_entry] <= write_err;
    end
    if (read_any) begin
      read_err <= line_bad[read_entry];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) read_any && write_valid |->
      read_entry != write_entry)
  else $error("fxn_walk_sgl_store: line read in the cycle of its write");
`endif

endmodule
