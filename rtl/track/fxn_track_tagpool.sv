// Media tag free list

module fxn_track_tagpool
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512
) (
    input  logic clk,
    input  logic rst_n,
    output logic take_valid,
    input  logic take,
    output tag_t take_tag,
    input  logic free_valid,
    input  tag_t free_tag
);

  localparam int unsigned INDEX_W = $clog2(NUM_TAG);
  localparam int unsigned COUNT_W = $clog2(NUM_TAG + 1);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic [COUNT_W-1:0] fresh;
  logic fresh_left;
  logic [INDEX_W-1:0] write_ptr;
  logic [INDEX_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_pending;
  logic [TAG_W-1:0] read_data;
  logic prefetch_valid;
  tag_t prefetch_tag;
  logic prefetch_pop;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic unused_prefetch_ready;

  // Hand out never-used tags first, so the list needs no fill after reset
  assign fresh_left = (fresh != COUNT_W'(NUM_TAG));
  assign take_valid = fresh_left || prefetch_valid;
  assign take_tag = fresh_left ? TAG_W'(fresh) : prefetch_tag;
  assign prefetch_pop = take && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
    end else if (take && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // Keep returned tags in RAM
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH(TAG_W)
  ) u_list (
      .clk(clk),
      .write_en(free_valid),
      .write_addr(write_ptr),
      .write_data(free_tag),
      .read_en(read_issue),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

  assign read_issue = (stored != '0)
      && ((32'(prefetch_count) + 32'(read_pending)) < PREFETCH_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (free_valid) begin
        write_ptr <= (write_ptr == INDEX_W'(NUM_TAG - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= (read_ptr == INDEX_W'(NUM_TAG - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (free_valid && !read_issue) begin
        stored <= stored + 1'b1;
      end else if (read_issue && !free_valid) begin
        stored <= stored - 1'b1;
      end
      read_pending <= read_issue;
    end
  end

  // Prefetch the head of the list
  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(unused_prefetch_ready),
      .in_data(read_data),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data(prefetch_tag),
      .count(prefetch_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_valid)
  else $error("fxn_track_tagpool: take with no tag");
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (32'(stored) + 32'(prefetch_count) + 32'(read_pending)) < 32'(fresh))
  else $error("fxn_track_tagpool: more tags returned than exist");
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> unused_prefetch_ready)
  else $error("fxn_track_tagpool: prefetch overflow");
`endif

endmodule
