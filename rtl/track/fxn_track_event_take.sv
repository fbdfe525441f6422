// Tracker event intake

module fxn_track_event_take
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512
) (
    input  logic          clk,
    input  logic          rst_n,
    // Events from the data mover and the media port
    input  logic          dmov_evt_valid,
    output logic          dmov_evt_ready,
    input  piece_evt_t    dmov_evt,
    input  logic          media_evt_valid,
    output logic          media_evt_ready,
    input  piece_evt_t    media_evt,
    // Staged Copy pieces
    input  logic          copy_step_valid,
    output logic          copy_step_ready,
    input  copy_step_t    copy_step,
    // Lock grants
    input  logic          gnt_valid,
    input  tag_t          gnt_tag,
    // Room in the output queues
    input  logic          room,
    input  logic          note_room,
    // Events in the record read stage and in the work stage
    output logic          fetch_valid,
    output trk_work_evt_t fetch_evt,
    output logic          work_valid,
    output trk_work_evt_t work_evt
);

  localparam int unsigned GRANT_COUNT_W = $clog2(NUM_TAG + 1);

  logic [3:0] source_request;
  logic [3:0] source_grant;
  logic [1:0] unused_source_index;
  logic unused_source_valid;
  logic unused_grant_ready;
  logic [GRANT_COUNT_W-1:0] unused_grant_count;
  logic grant_valid;
  tag_t grant_tag;
  logic grant_pop;
  trk_work_evt_t next_evt;

  // Queue grants, which have no ready
  fxn_lib_fifo #(
      .T(tag_t),
      .DEPTH(NUM_TAG)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gnt_valid),
      .in_ready(unused_grant_ready),
      .in_data(gnt_tag),
      .out_valid(grant_valid),
      .out_ready(grant_pop),
      .out_data(grant_tag),
      .count(unused_grant_count)
  );

  // Take one event a cycle while the outputs have room for every event in flight
  assign source_request = {copy_step_valid, grant_valid && note_room, dmov_evt_valid,
                           media_evt_valid && note_room} & {4{room}};

  fxn_lib_rr_arb #(
      .N(4)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .request(source_request),
      .advance(1'b1),
      .grant(source_grant),
      .grant_index(unused_source_index),
      .grant_valid(unused_source_valid)
  );

  assign media_evt_ready = source_grant[0];
  assign dmov_evt_ready = source_grant[1];
  assign grant_pop = source_grant[2];
  assign copy_step_ready = source_grant[3];

  // A staged Copy piece arrives as a landing event with its cut
  always_comb begin
    next_evt.grant = source_grant[2];
    next_evt.staged = source_grant[3];
    next_evt.fail_range = copy_step.fail_range;
    next_evt.low_range = copy_step.low_range;
    if (source_grant[3]) begin
      next_evt.evt.tag = copy_step.tag;
      next_evt.evt.kind = PEV_WR_LANDED;
      next_evt.evt.status = copy_step.status;
      next_evt.evt.blk = copy_step.cut;
    end else if (source_grant[2]) begin
      next_evt.evt = '0;
      next_evt.evt.tag = grant_tag;
    end else if (source_grant[1]) begin
      next_evt.evt = dmov_evt;
    end else begin
      next_evt.evt = media_evt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      work_valid  <= 1'b0;
    end else begin
      fetch_valid <= source_grant != '0;
      work_valid  <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    fetch_evt <= next_evt;
    work_evt  <= fetch_evt;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> unused_grant_ready)
  else $error("fxn_track_event_take: grant queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      dmov_evt_valid |-> dmov_evt.kind != PEV_MEDIA_DONE)
  else $error("fxn_track_event_take: media event from the data mover");
  assert property (@(posedge clk) disable iff (!rst_n)
      media_evt_valid |-> media_evt.kind == PEV_MEDIA_DONE)
  else $error("fxn_track_event_take: data mover event from the media port");
`endif

endmodule
