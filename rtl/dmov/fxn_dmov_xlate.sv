// Virtual to physical line translation

module fxn_dmov_xlate #(
    parameter type T = logic [7:0],
    parameter int unsigned PCHUNK_W = 9,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned VLINE_W = VCHUNK_W + 3,
    localparam int unsigned LINE_AW = PCHUNK_W + 3
) (
    input  logic                clk,
    input  logic                rst_n,
    // Chunk map updates and fill state
    input  logic                map_write_en,
    input  logic [VCHUNK_W-1:0] map_write_addr,
    input  logic [PCHUNK_W-1:0] map_write_data,
    input  logic [VCHUNK_W-1:0] map_tail,
    input  logic [  VCHUNK_W:0] map_filled,
    // Requests by virtual line
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [ VLINE_W-1:0] in_vline,
    input  T                    in_data,
    // Requests by buffer line
    output logic                out_valid,
    input  logic                out_ready,
    output logic [ LINE_AW-1:0] out_line,
    output T                    out_data
);

  localparam int unsigned NUM_VCHUNK = 2 ** VCHUNK_W;

  logic lookup_valid;
  logic [VLINE_W-1:0] lookup_vline;
  T lookup_data;
  logic [2:0] result_offset;
  logic [PCHUNK_W-1:0] map_read_data;
  logic [VCHUNK_W-1:0] distance;
  logic filled;
  logic advance;

  // Wait until the chunk map entry has been written
  assign distance = lookup_vline[VLINE_W-1:3] - map_tail;
  assign filled   = {1'b0, distance} < map_filled;
  assign advance  = lookup_valid && filled && (!out_valid || out_ready);
  assign in_ready = !lookup_valid || advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (in_ready) begin
        lookup_valid <= in_valid;
      end
      if (advance) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      lookup_vline <= in_vline;
      lookup_data  <= in_data;
    end
    if (advance) begin
      result_offset <= lookup_vline[2:0];
      out_data <= lookup_data;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_VCHUNK),
      .WIDTH(PCHUNK_W)
  ) u_map (
      .clk(clk),
      .write_en(map_write_en),
      .write_addr(map_write_addr),
      .write_data(map_write_data),
      .read_en(advance),
      .read_addr(lookup_vline[VLINE_W-1:3]),
      .read_data(map_read_data)
  );

  assign out_line = {map_read_data, result_offset};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_line
  ))
  else $error("fxn_dmov_xlate: output changed under backpressure");
`endif

endmodule
