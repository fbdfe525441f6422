// Buffer read port sharing

module fxn_dmov_rshare
  import fxn_pkg::*;
#(
    parameter int unsigned LINE_AW = 12,
    parameter int unsigned USERS = 2,
    localparam int unsigned USER_W = (USERS > 1) ? $clog2(USERS) : 1,
    // Reads between the grant and the taken result, the buffer's queue and result FIFO included
    parameter int unsigned ORDER_DEPTH = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Requesters
    input  logic [  USERS-1:0]              user_rd_valid,
    output logic [  USERS-1:0]              user_rd_ready,
    input  logic [  USERS-1:0][LINE_AW-1:0] user_rd_line,
    output logic [  USERS-1:0]              user_rd_data_valid,
    input  logic [  USERS-1:0]              user_rd_data_ready,
    // Shared buffer read port
    output logic                            rd_valid,
    input  logic                            rd_ready,
    output logic [LINE_AW-1:0]              rd_line,
    input  logic                            rd_data_valid,
    output logic                            rd_data_ready
);

  localparam int unsigned SLOTS = 2 ** USER_W;

  logic [USERS-1:0] request;
  logic [USERS-1:0] grant;
  logic [USER_W-1:0] grant_index;
  logic grant_valid;
  logic order_ready;
  logic order_valid;
  logic [USER_W-1:0] order_head;
  logic issue;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [SLOTS-1:0][LINE_AW-1:0] slot_rd_line;
  logic [SLOTS-1:0] slot_rd_data_ready;

  // Fill the requester slots up to a power of two, so that no index reads past the end
  assign slot_rd_line = (SLOTS * LINE_AW)'(user_rd_line);
  assign slot_rd_data_ready = SLOTS'(user_rd_data_ready);

  // Take waiting requesters in turn
  assign request = user_rd_valid & {USERS{order_ready && rd_ready}};

  fxn_lib_rr_arb #(
      .N(USERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign issue = grant_valid;
  assign rd_valid = issue;
  assign rd_line = slot_rd_line[grant_index];
  assign user_rd_ready = grant;

  // Remember who asked, so results go back in order
  fxn_lib_fifo #(
      .T(logic [USER_W-1:0]),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(order_ready),
      .in_data(grant_index),
      .out_valid(order_valid),
      .out_ready(rd_data_valid && rd_data_ready),
      .out_data(order_head),
      .count(order_count)
  );

  always_comb begin
    for (int user = 0; user < USERS; user++) begin
      user_rd_data_valid[user] = rd_data_valid && order_valid && (order_head == USER_W'(user));
    end
  end

  assign rd_data_ready = order_valid && slot_rd_data_ready[order_head];

  logic unused_count;
  assign unused_count = ^order_count;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> rd_ready && order_ready)
  else $error("fxn_dmov_rshare: read granted without room");
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> order_valid)
  else $error("fxn_dmov_rshare: read result without a requester");
  assert property (@(posedge clk) disable iff (!rst_n) order_valid |-> 32'(order_head) < USERS)
  else $error("fxn_dmov_rshare: read result for a requester past the last");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("fxn_dmov_rshare: two requesters granted");
  for (genvar user = 0; user < USERS; user++) begin : g_user_check
    assert property (@(posedge clk) disable iff (!rst_n)
        user_rd_valid[user] && !user_rd_ready[user] |=> user_rd_valid[user] && $stable(
        user_rd_line[user]
    ))
    else $error("fxn_dmov_rshare: read request %0d changed while waiting", user);
  end
`endif

endmodule
