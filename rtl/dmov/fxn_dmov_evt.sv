// Data mover event merge

module fxn_dmov_evt
  import fxn_pkg::*;
#(
    parameter type PEVT_T = piece_evt_t
) (
    input  logic       clk,
    input  logic       rst_n,
    // Events of each source
    input  logic       hin_evt_valid,
    output logic       hin_evt_ready,
    input  piece_evt_t hin_evt,
    input  logic       hwr_evt_valid,
    output logic       hwr_evt_ready,
    input  piece_evt_t hwr_evt,
    input  logic       mout_evt_valid,
    output logic       mout_evt_ready,
    input  piece_evt_t mout_evt,
    input  logic       cmp_evt_valid,
    output logic       cmp_evt_ready,
    input  piece_evt_t cmp_evt,
    input  logic       list_evt_valid,
    output logic       list_evt_ready,
    input  piece_evt_t list_evt,
    // Events to the tracker
    output logic       evt_valid,
    input  logic       evt_ready,
    output PEVT_T      evt
);

  localparam int unsigned EVT_SOURCES = 5;

  logic [EVT_SOURCES-1:0] evt_request;
  logic [EVT_SOURCES-1:0] evt_grant;
  logic [2:0] evt_index;
  logic evt_pick;
  logic evt_in_ready;
  logic wr_sent_valid;
  piece_evt_t evt_pick_data;

  logic hin_held_valid;
  logic hin_held_ready;
  piece_evt_t hin_held;
  logic mout_held_valid;
  logic mout_held_ready;
  piece_evt_t mout_held;

  // Register the events of host-in and media-out where they enter, so that no path from these
  // inputs runs through the arbiter, which hold buffers on the input would stretch
  fxn_lib_skid #(
      .T(piece_evt_t)
  ) u_hin_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hin_evt_valid),
      .in_ready(hin_evt_ready),
      .in_data(hin_evt),
      .out_valid(hin_held_valid),
      .out_ready(hin_held_ready),
      .out_data(hin_held)
  );

  fxn_lib_skid #(
      .T(piece_evt_t)
  ) u_mout_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mout_evt_valid),
      .in_ready(mout_evt_ready),
      .in_data(mout_evt),
      .out_valid(mout_held_valid),
      .out_ready(mout_held_ready),
      .out_data(mout_held)
  );

  assign wr_sent_valid = mout_held_valid;
  assign evt_request = {list_evt_valid, cmp_evt_valid, wr_sent_valid, hwr_evt_valid, hin_held_valid} &
      {EVT_SOURCES{evt_in_ready}};

  fxn_lib_rr_arb #(
      .N(EVT_SOURCES)
  ) u_evt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(evt_request),
      .advance(1'b1),
      .grant(evt_grant),
      .grant_index(evt_index),
      .grant_valid(evt_pick)
  );

  assign hin_held_ready  = evt_grant[0];
  assign hwr_evt_ready   = evt_grant[1];
  assign mout_held_ready = evt_grant[2];
  assign cmp_evt_ready   = evt_grant[3];
  assign list_evt_ready  = evt_grant[4];

  always_comb begin
    case (evt_index)
      3'd1: evt_pick_data = hwr_evt;
      3'd2: evt_pick_data = mout_held;
      3'd3: evt_pick_data = cmp_evt;
      3'd4: evt_pick_data = list_evt;
      default: evt_pick_data = hin_held;
    endcase
  end

  fxn_lib_skid #(
      .T(piece_evt_t)
  ) u_evt_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(evt_pick),
      .in_ready(evt_in_ready),
      .in_data(evt_pick_data),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else $error("fxn_dmov_evt: event changed under backpressure");
`endif

endmodule
