// Copy engine list checker before its first lookup

module fxn_cvs_m46_check
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
) (
    input logic                       clk,
    input ns_cfg_t                    ns_cfg           [CFG.num_ns],
    input logic                       ctx_valid,
    input cmd_ctx_t                   ctx,
    input logic                       list_landed_valid,
    input list_landed_t               list_landed,
    input logic                       list_req_ready,
    input logic                       list_data_valid,
    input logic         [HDATA_W-1:0] list_data,
    input logic                       piece_valid,
    input copy_piece_t                piece,
    input logic                       stage_ready,
    input logic                       pi_set_ready,
    input logic                       acq_ready,
    input logic                       rel_ready,
    input logic                       cmd_ready,
    input logic                       note_valid,
    input copy_note_t                 note,
    input logic                       step_ready,
    input logic                       done_valid,
    input slot_t                      done_slot
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_LOOKUP = 3'd1;

  logic rst_n;
  logic started;
  logic looked_up;
  logic before_lookup_quiet;

  fxn_cvs #(
      .CFG(CFG)
  ) u_cvs (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(),
      .list_landed(list_landed),
      .list_req_valid(),
      .list_req_ready(list_req_ready),
      .list_req(),
      .list_data_valid(list_data_valid),
      .list_data_ready(),
      .list_data(list_data),
      .piece_valid(piece_valid),
      .piece(piece),
      .piece_room(),
      .stage_valid(),
      .stage_ready(stage_ready),
      .stage(),
      .pi_set_valid(),
      .pi_set_ready(pi_set_ready),
      .pi_set(),
      .go_valid(),
      .go(),
      .acq_valid(),
      .acq_ready(acq_ready),
      .acq(),
      .rel_valid(),
      .rel_ready(rel_ready),
      .rel(),
      .cmd_valid(),
      .cmd_ready(cmd_ready),
      .cmd(),
      .note_valid(note_valid),
      .note_ready(),
      .note(note),
      .step_valid(),
      .step_ready(step_ready),
      .step(),
      .done_valid(done_valid),
      .done_slot(done_slot)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Note the first lookup, whose cycle writes range_out in both designs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up <= 1'b0;
    end else if (u_cvs.state == STATE_LOOKUP) begin
      looked_up <= 1'b1;
    end
  end

  // Every reader of range_out: the range pipeline, the judge state and the walk's init queue
  assign before_lookup_quiet = ((u_cvs.state == STATE_IDLE) || (u_cvs.state == STATE_LOOKUP))
      && !u_cvs.x_valid && !u_cvs.y_valid && !u_cvs.keep_list && !u_cvs.end_fire;

  assert property (@(posedge clk) !rst_n || looked_up || before_lookup_quiet);

endmodule
