// Round-robin arbiter

module fxn_lib_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [N-1:0]                    request,
    input  logic                            advance,
    output logic [N-1:0]                    grant,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index,
    output logic                            grant_valid
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & mask;

  // Pick lowest set bit above the last grant, else lowest overall
  always_comb begin
    masked_grant = masked_request & (~masked_request + 1'b1);
    plain_grant = request & (~request + 1'b1);
    grant = (masked_request != '0) ? masked_grant : plain_grant;
    grant_valid = (request != '0);
  end

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = IDX_W'(i);
      end
    end
  end

  // Move priority past the winner
  if (N > 1) begin : g_rotate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask <= '1;
      end else if (advance && grant_valid) begin
        mask <= ~({grant[N-2:0], 1'b0} - 1'b1);
      end
    end
  end else begin : g_single
    logic unused_advance;

    assign mask = '1;
    assign unused_advance = advance;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("fxn_lib_rr_arb: grant not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("fxn_lib_rr_arb: grant without request");
`endif

endmodule
