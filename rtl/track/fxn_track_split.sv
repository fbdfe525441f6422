// Tracker piece splitter

module fxn_track_split
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_NS = 32,
    parameter int unsigned NUM_TAG = 512,
    parameter int unsigned NUM_QP = 129,
    parameter int unsigned NUM_TENANT = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Commands from the namespace queues
    input  logic                        load_valid,
    input  ns_t                         load_ns,
    input  trk_load_t                   load,
    input  logic           [NUM_NS-1:0] load_flush_mask,
    output logic           [NUM_NS-1:0] active,
    // Finished pieces of the two kept-apart classes
    input  logic                        retire_valid,
    input  trk_class_t                  retire_class,
    // Zero pieces whose data has left on the media write stream
    input  logic                        zero_sent_valid,
    input  ns_t                         zero_sent_ns,
    // Failed pieces
    input  logic                        cancel_valid,
    input  ns_t                         cancel_ns,
    input  slot_t                       cancel_slot,
    // SQs being deleted, and waiting commands of theirs taken out of the namespace queues
    input  logic           [NUM_QP-1:0] sq_deleting,
    input  logic                        scrub_end_valid,
    output logic                        scrub_end_ready,
    input  slot_t                       scrub_end_slot,
    // Barrier commands finished by the space engine
    input  logic                        space_release_valid,
    input  ns_t                         space_release_ns,
    // Dataset Management lists checked by the space engine
    input  logic                        space_go_valid,
    input  ns_t                         space_go_ns,
    input  slot_t                       space_go_slot,
    input  logic                        space_go_ok,
    // Admission of each data piece by the rate limiter
    output logic                        piece_req_valid,
    output piece_req_t                  piece_req,
    input  logic                        piece_gnt_valid,
    output logic                        piece_gnt_ready,
    input  ns_t                         piece_gnt_ns,
    input  logic                        piece_gnt_free,
    // Namespaces whose requests belong to stopped commands only
    output logic           [NUM_NS-1:0] free_ns,
    // Grants of pieces dropped for SQ deletion, whose bytes go back to the window
    output logic                        drop_valid,
    input  logic                        drop_ready,
    output bytes_t                      drop_bytes,
    // Copy destination runs from the Copy engine
    input  logic                        copy_go_valid,
    input  copy_go_t                    copy_go,
    // Data bytes of each issued piece, by tag, for the window release
    output logic                        issue_valid,
    output tag_t                        issue_tag,
    output bytes_t                      issue_bytes,
    // Tags
    input  logic                        tag_valid,
    output logic                        tag_take,
    input  tag_t                        tag,
    // Pieces
    output logic                        piece_valid,
    input  logic                        piece_ready,
    output trk_piece_t                  piece,
    // End of splitting per command
    output logic                        split_end_valid,
    input  logic                        split_end_ready,
    output trk_split_end_t              split_end
);

  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;

  // Command state of each namespace
  logic [NUM_NS-1:0] cancel;
  logic [NUM_NS-1:0] deleted;
  logic [NUM_NS-1:0] delete_seen;
  logic [NUM_NS-1:0] data_kind;
  logic [NUM_NS-1:0] space_kind;
  logic [NUM_NS-1:0] list_open;
  logic [NUM_NS-1:0] class_wait;
  cmd_kind_e state_kind[NUM_NS];
  tenant_t state_tenant[NUM_NS];
  blkcnt_t state_blocks[NUM_NS];
  blkcnt_t state_left[NUM_NS];
  logic [4:0] state_shift[NUM_NS];
  logic [NUM_NS-1:0] state_4k;
  logic go_match;

  // Selected command and its step
  logic [NS_IDX_W-1:0] select_ns;
  logic pick_load;
  logic granted_fire;
  logic end_fire;
  blkcnt_t step_blocks;

  // Grants and requests
  logic gnt_select;
  logic [NS_IDX_W-1:0] gnt_index;
  logic [NUM_NS-1:0] ahead_none;
  logic [NUM_NS-1:0] space_blocked;
  blkcnt_t request_left[NUM_NS];

  fxn_track_split_request #(
      .NUM_NS(NUM_NS),
      .NUM_TENANT(NUM_TENANT)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ns(load_ns),
      .load(load),
      .active(active),
      .cancel(cancel),
      .deleted(deleted),
      .delete_seen(delete_seen),
      .data_kind(data_kind),
      .space_kind(space_kind),
      .list_open(list_open),
      .class_wait(class_wait),
      .state_kind(state_kind),
      .state_tenant(state_tenant),
      .state_blocks(state_blocks),
      .state_shift(state_shift),
      .state_4k(state_4k),
      .select_ns(select_ns),
      .pick_load(pick_load),
      .granted_fire(granted_fire),
      .end_fire(end_fire),
      .zero_sent_valid(zero_sent_valid),
      .zero_sent_ns(zero_sent_ns),
      .space_release_valid(space_release_valid),
      .space_release_ns(space_release_ns),
      .go_match(go_match),
      .copy_go(copy_go),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .piece_gnt_free(piece_gnt_free),
      .gnt_select(gnt_select),
      .gnt_index(gnt_index),
      .ahead_none(ahead_none),
      .space_blocked(space_blocked),
      .request_left(request_left),
      .free_ns(free_ns),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_bytes(drop_bytes)
  );

  fxn_track_split_step #(
      .NUM_NS (NUM_NS),
      .NUM_TAG(NUM_TAG),
      .NUM_QP (NUM_QP)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ns(load_ns),
      .load(load),
      .load_flush_mask(load_flush_mask),
      .active(active),
      .retire_valid(retire_valid),
      .retire_class(retire_class),
      .cancel_valid(cancel_valid),
      .cancel_ns(cancel_ns),
      .cancel_slot(cancel_slot),
      .space_go_valid(space_go_valid),
      .space_go_ns(space_go_ns),
      .space_go_slot(space_go_slot),
      .space_go_ok(space_go_ok),
      .sq_deleting(sq_deleting),
      .scrub_end_valid(scrub_end_valid),
      .scrub_end_ready(scrub_end_ready),
      .scrub_end_slot(scrub_end_slot),
      .copy_go_valid(copy_go_valid),
      .copy_go(copy_go),
      .go_match(go_match),
      .gnt_select(gnt_select),
      .gnt_index(gnt_index),
      .piece_gnt_free(piece_gnt_free),
      .ahead_none(ahead_none),
      .space_blocked(space_blocked),
      .cancel(cancel),
      .deleted(deleted),
      .delete_seen(delete_seen),
      .data_kind(data_kind),
      .space_kind(space_kind),
      .list_open(list_open),
      .class_wait(class_wait),
      .state_kind(state_kind),
      .state_tenant(state_tenant),
      .state_blocks(state_blocks),
      .state_left(state_left),
      .state_shift(state_shift),
      .state_4k(state_4k),
      .select_ns(select_ns),
      .pick_load(pick_load),
      .granted_fire(granted_fire),
      .end_fire(end_fire),
      .step_blocks(step_blocks),
      .issue_valid(issue_valid),
      .issue_tag(issue_tag),
      .issue_bytes(issue_bytes),
      .tag_valid(tag_valid),
      .tag_take(tag_take),
      .tag(tag),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .split_end_valid(split_end_valid),
      .split_end_ready(split_end_ready),
      .split_end(split_end)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_fire |-> request_left[select_ns] <= state_left[select_ns] - step_blocks)
  else $error("fxn_track_split: piece issued ahead of its request");
`endif

endmodule
