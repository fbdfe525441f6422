// Spare media tags for deallocate requests

module fxn_cvs_space_spare
  import fxn_pkg::*;
#(
    parameter int unsigned LIMIT = 15
) (
    input  logic clk,
    input  logic rst_n,
    // Some command could send another request on a spare tag
    input  logic want,
    // Tags lent by the tracker and given back to it
    output logic spare_want,
    input  logic spare_valid,
    input  tag_t spare_tag,
    output logic spare_return_valid,
    input  logic spare_return_ready,
    output tag_t spare_return_tag,
    // Spares toward the request stage
    output logic take_valid,
    input  logic take,
    output tag_t take_tag,
    // Tags whose response has been taken
    input  logic back_valid,
    input  tag_t back_tag
);

  localparam int unsigned DEPTH = LIMIT + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] held;
  logic unused_free_ready;
  logic [COUNT_W-1:0] free_count;
  logic idle_give;
  logic give_valid;
  logic give_ready;
  tag_t give_tag;
  logic [COUNT_W-1:0] give_count;
  logic return_fire;

  // Ask for one more while fewer than LIMIT are held, counting a tag that may be on its way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_want <= 1'b0;
    end else begin
      spare_want <= want && ((32'(held) + 32'(spare_valid) + 32'(spare_want)) < LIMIT);
    end
  end

  // Keep the tags not in use
  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(spare_valid),
      .in_ready(unused_free_ready),
      .in_data(spare_tag),
      .out_valid(take_valid),
      .out_ready(take || idle_give),
      .out_data(take_tag),
      .count(free_count)
  );

  // Give back each tag after its response, and every unused one once no command wants it
  assign idle_give = take_valid && !want && !take && !back_valid;
  assign give_valid = back_valid || idle_give;
  assign give_tag = back_valid ? back_tag : take_tag;

  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(DEPTH)
  ) u_return (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(give_valid),
      .in_ready(give_ready),
      .in_data(give_tag),
      .out_valid(spare_return_valid),
      .out_ready(spare_return_ready),
      .out_data(spare_return_tag),
      .count(give_count)
  );

  // Count every tag from its loan to its return
  assign return_fire = spare_return_valid && spare_return_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (spare_valid != return_fire) begin
      held <= spare_valid ? held + 1'b1 : held - 1'b1;
    end
  end

  logic unused_counts;
  assign unused_counts = ^{free_count, give_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> unused_free_ready)
  else $error("fxn_cvs_space_spare: lent tag finds no room");
  assert property (@(posedge clk) disable iff (!rst_n) give_valid |-> give_ready)
  else $error("fxn_cvs_space_spare: returned tag finds no room");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_valid)
  else $error("fxn_cvs_space_spare: spare taken with none free");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= LIMIT)
  else $error("fxn_cvs_space_spare: more than %0d tags held", LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_return_valid && !spare_return_ready |=> spare_return_valid && $stable(
      spare_return_tag
  ))
  else $error("fxn_cvs_space_spare: returned tag changed while waiting");
`endif

endmodule
