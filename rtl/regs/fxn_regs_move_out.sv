// Mailbox RAM to host beats

module fxn_regs_move_out
  import fxn_pkg::*;
#(
    parameter int unsigned LINES = 128,
    parameter type HWR_BEAT_T = hwr_beat_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Lines of the move
    input  logic                          start,
    input  logic      [$clog2(LINES)-1:0] first_line,
    input  logic      [$clog2(LINES)-1:0] last_line,
    input  logic      [              5:0] host_line,
    input  logic      [      HSTRB_W-1:0] first_mask,
    input  logic      [      HSTRB_W-1:0] last_mask,
    output logic                          active,
    // RAM read port
    output logic                          ram_read_en,
    output logic      [$clog2(LINES)-1:0] ram_read_line,
    input  logic      [      HDATA_W-1:0] ram_read_data,
    // Beats toward the host write port
    output logic                          beat_valid,
    input  logic                          beat_ready,
    output HWR_BEAT_T                     beat
);

  localparam int unsigned RAM_LINE_W = $clog2(LINES);
  localparam int unsigned DEPTH = 3;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PAGE_LAST_LINE = 63;

  typedef struct packed {
    logic [HSTRB_W-1:0] strb;
    logic last;
  } line_info_t;

  logic running;
  logic [RAM_LINE_W-1:0] line;
  logic [5:0] page_line;
  logic final_line;
  logic inflight;
  line_info_t issue_info;
  line_info_t inflight_info;
  logic fifo_in_ready;
  HWR_BEAT_T fifo_in;
  logic [COUNT_W-1:0] fifo_count;

  // Read a line while the FIFO has room for it. Three entries keep one line a cycle going.
  assign final_line = (line == last_line);
  assign ram_read_en = running && (32'(fifo_count) + 32'(inflight) < DEPTH);
  assign ram_read_line = line;

  always_comb begin
    issue_info.strb = '1;
    if (line == first_line) begin
      issue_info.strb = issue_info.strb & first_mask;
    end
    if (final_line) begin
      issue_info.strb = issue_info.strb & last_mask;
    end
    issue_info.last = final_line || (page_line == 6'(PAGE_LAST_LINE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      line <= '0;
      page_line <= '0;
      inflight <= 1'b0;
    end else begin
      inflight <= ram_read_en;
      if (start) begin
        running <= 1'b1;
        line <= first_line;
        page_line <= host_line;
      end else if (ram_read_en) begin
        running <= !final_line;
        line <= line + 1'b1;
        page_line <= page_line + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_en) begin
      inflight_info <= issue_info;
    end
  end

  // Queue the beats
  always_comb begin
    fifo_in = '0;
    fifo_in.data = ram_read_data;
    fifo_in.strb = inflight_info.strb;
    fifo_in.last = inflight_info.last;
  end

  fxn_lib_fifo #(
      .T(HWR_BEAT_T),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(inflight),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(fifo_count)
  );

  assign active = running || inflight || beat_valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) inflight |-> fifo_in_ready)
  else $error("fxn_regs_move_out: beat FIFO overrun");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("fxn_regs_move_out: start while a move streams");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat.strb != '0)
  else $error("fxn_regs_move_out: beat without strobes");
`endif

endmodule
