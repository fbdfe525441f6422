// Valid/ready FIFO

module fxn_lib_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  logic push;
  logic pop;
  logic accepting;

  assign in_ready = accepting && (count != CNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Refuse input until the cycle after reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push && !pop) begin
      count <= count + 1'b1;
    end else if (pop && !push) begin
      count <= count - 1'b1;
    end
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    T storage[DEPTH];
    T readable[2**PTR_W];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;

    // Read zero past the last entry of a depth that is not a power of two
    for (genvar entry = 0; entry < 2 ** PTR_W; entry++) begin : g_readable
      if (entry < DEPTH) begin : g_entry
        assign readable[entry] = storage[entry];
      end else begin : g_past_end
        assign readable[entry] = '0;
      end
    end

    assign out_valid = (count != '0);
    assign out_data = readable[read_ptr];

    // Advance pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr <= '0;
      end else begin
        if (push) begin
          write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        end
        if (pop) begin
          read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
      end
    end

    // Store entries
    always_ff @(posedge clk) begin
      if (push) begin
        storage[write_ptr] <= in_data;
      end
    end

  end else begin : g_ram

    // Large FIFOs keep their entries in a RAM and prefetch the head into two output registers
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic [CNT_W-1:0] ram_count;
    logic [1:0] out_count;
    logic inflight;
    logic read_issue;
    logic [WIDTH-1:0] ram_read_data;
    T out_entry[2];
    logic [1:0] kept;

    assign out_valid = (out_count != 2'd0);
    assign out_data = out_entry[0];
    assign read_issue = (ram_count != '0) &&
        ((3'(out_count) + 3'(inflight)) < (3'd2 + 3'(pop)));
    assign kept = out_count - 2'(pop);

    fxn_lib_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .HOLD (1'b0)
    ) u_ram (
        .clk(clk),
        .write_en(push),
        .write_addr(write_ptr),
        .write_data(in_data),
        .read_en(read_issue),
        .read_addr(read_ptr),
        .read_data(ram_read_data)
    );

    // Advance RAM pointers and the prefetch state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr <= '0;
        ram_count <= '0;
        inflight <= 1'b0;
        out_count <= 2'd0;
      end else begin
        if (push) begin
          write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        end
        if (read_issue) begin
          read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
        if (push && !read_issue) begin
          ram_count <= ram_count + 1'b1;
        end else if (read_issue && !push) begin
          ram_count <= ram_count - 1'b1;
        end
        inflight <= read_issue;
        out_count <= kept + 2'(inflight);
      end
    end

    // Shift out the popped head and place arriving data behind the kept entries
    always_ff @(posedge clk) begin
      if (pop) begin
        out_entry[0] <= out_entry[1];
      end
      if (inflight) begin
        out_entry[kept[0]] <= T'(ram_read_data);
      end
    end

  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("fxn_lib_fifo: output dropped");
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop)
  else $error("fxn_lib_fifo: underflow");
  assert property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) |-> !push)
  else $error("fxn_lib_fifo: overflow");
`endif

endmodule
