// Two-level round-robin picker

module fxn_cpl_pick #(
    parameter int unsigned N = 512,
    parameter int unsigned GROUP = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [                      N-1:0] request,
    input  logic                               advance,
    output logic                               grant_valid,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned GROUP_N = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = (GROUP_N > 1) ? $clog2(GROUP_N) : 1;
  localparam int unsigned MEMBER_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned PADDED_N = (2 ** GROUP_W) * GROUP;

  logic [PADDED_N-1:0] padded;
  logic [GROUP_N-1:0] group_any;
  logic [GROUP_N-1:0] unused_group_grant;
  logic [GROUP-1:0] unused_member_grant;
  logic [GROUP_W-1:0] group_index;
  logic group_valid;
  logic [GROUP-1:0] members;
  logic [MEMBER_W-1:0] member_index;
  logic member_valid;

  assign padded = PADDED_N'(request);

  // Collapse each group
  always_comb begin
    for (int g = 0; g < GROUP_N; g++) begin
      group_any[g] = |padded[g*GROUP+:GROUP];
    end
  end

  fxn_lib_rr_arb #(
      .N(GROUP_N)
  ) u_group_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(group_any),
      .advance(advance),
      .grant(unused_group_grant),
      .grant_index(group_index),
      .grant_valid(group_valid)
  );

  assign members = padded[group_index*GROUP+:GROUP];

  fxn_lib_rr_arb #(
      .N(GROUP)
  ) u_member_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(members),
      .advance(advance),
      .grant(unused_member_grant),
      .grant_index(member_index),
      .grant_valid(member_valid)
  );

  assign grant_valid = group_valid && member_valid;
  assign grant_index = INDEX_W'(group_index * GROUP + member_index);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> request[grant_index])
  else $error("fxn_cpl_pick: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> grant_valid)
  else $error("fxn_cpl_pick: request not granted");
`endif

endmodule
