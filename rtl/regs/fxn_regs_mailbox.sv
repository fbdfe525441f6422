// Admin command mailbox

module fxn_regs_mailbox
  import fxn_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter type ADMIN_T = admin_cmd_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         alive,
    input  logic                         admin_valid,
    output logic                         admin_ready,
    input  ADMIN_T                       admin,
    input  logic                         pop,
    input  logic                         read_en,
    output logic   [          SQE_W-1:0] read_sqe,
    output logic   [$clog2(DEPTH+1)-1:0] count,
    output slot_t                        oldest_slot,
    output logic                         oldest_valid
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  slot_t slots[DEPTH];
  logic push;
  logic take;

  assign admin_ready = alive && (count != COUNT_W'(DEPTH));
  assign push = admin_valid && admin_ready;
  assign take = pop && oldest_valid;
  assign oldest_valid = (count != '0);
  assign oldest_slot = slots[head];

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SQE_W)
  ) u_sqe_ram (
      .clk(clk),
      .write_en(push),
      .write_addr(tail),
      .write_data(admin.sqe),
      .read_en(read_en),
      .read_addr(head),
      .read_data(read_sqe)
  );

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (take) begin
        head <= head + 1'b1;
      end
      if (push && !take) begin
        count <= count + 1'b1;
      end else if (take && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        slots[i] <= '0;
      end
    end else if (push) begin
      slots[tail] <= admin.slot;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("fxn_regs_mailbox: count past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_valid && !admin_ready |=> admin_valid && $stable(
      admin
  ))
  else $error("fxn_regs_mailbox: admin command dropped or changed while waiting");
`endif

endmodule
