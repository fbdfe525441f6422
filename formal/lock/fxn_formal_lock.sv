// Lock table proof harness

module fxn_formal_lock
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 4,
    parameter int unsigned NUM_BUCKET = 2,
    // Cycles a waiter may wait once no conflicting piece asks for or holds its buckets
    parameter int unsigned GRANT_BOUND = 16
) (
    input logic       clk,
    input logic       acq_valid,
    input tag_t       acq_tag,
    input lock_mode_e acq_mode,
    input logic       acq_two,
    input bucket_t    acq_bucket0,
    input bucket_t    acq_bucket1,
    input logic       rel_valid,
    input tag_t       rel_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 1);

  typedef enum logic [1:0] {
    TAG_IDLE  = 2'd0,
    TAG_ASKED = 2'd1,
    TAG_HELD  = 2'd2
  } tag_phase_e;

  typedef struct packed {
    lock_mode_e mode;
    logic two;
    bucket_t bucket0;
    bucket_t bucket1;
  } request_t;

  logic rst_n;
  logic started;
  logic acq_ready;
  logic rel_ready;
  logic gnt_valid;
  tag_t gnt_tag;
  logic acq_take;
  logic rel_take;
  logic acq_held;
  logic rel_held;
  request_t acq_request;
  request_t acq_last;
  tag_t acq_tag_last;
  tag_t rel_tag_last;

  tag_phase_e phase[NUM_TAG];
  request_t request[NUM_TAG];

  // Two watched tags, fixed for the whole run
  logic [TAG_IDX_W-1:0] first_tag;
  logic [TAG_IDX_W-1:0] second_tag;
  logic first_ahead;
  logic [WAIT_W-1:0] clear_wait;
  logic first_blocked;

  // Checked values, as plain signals for the proof front end
  logic acq_tag_idle;
  logic rel_tag_held;
  logic gnt_tag_asked;
  logic pair_conflict;
  logic pair_held;

  assign acq_request = '{
          mode: acq_mode,
          two: acq_two,
          bucket0: acq_bucket0,
          bucket1: acq_bucket1
      };

  fxn_track_lock_pipe #(
      .NUM_TAG(NUM_TAG),
      .NUM_BUCKET(NUM_BUCKET)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq_tag(acq_tag),
      .acq_mode(acq_mode),
      .acq_two(acq_two),
      .acq_bucket0(acq_bucket0),
      .acq_bucket1(acq_bucket1),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_tag(rel_tag),
      .rel_two(request[TAG_IDX_W'(rel_tag)].two),
      .rel_bucket0(request[TAG_IDX_W'(rel_tag)].bucket0),
      .rel_bucket1(request[TAG_IDX_W'(rel_tag)].bucket1),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag)
  );

  function automatic logic overlap(input request_t a, input request_t b);
    return (a.bucket0 == b.bucket0) || (a.two && (a.bucket1 == b.bucket0))
        || (b.two && (a.bucket0 == b.bucket1)) || (a.two && b.two && (a.bucket1 == b.bucket1));
  endfunction

  function automatic logic conflict(input request_t a, input request_t b);
    return overlap(a, b) && ((a.mode == LOCK_EXCL) || (b.mode == LOCK_EXCL));
  endfunction

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;
  assign acq_take = acq_valid && acq_ready;
  assign rel_take = rel_valid && rel_ready;

  // Follow each tag from acquire to release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        phase[t]   <= TAG_IDLE;
        request[t] <= '0;
      end
    end else begin
      if (acq_take) begin
        phase[TAG_IDX_W'(acq_tag)]   <= TAG_ASKED;
        request[TAG_IDX_W'(acq_tag)] <= acq_request;
      end
      if (gnt_valid) begin
        phase[TAG_IDX_W'(gnt_tag)] <= TAG_HELD;
      end
      if (rel_take) begin
        phase[TAG_IDX_W'(rel_tag)] <= TAG_IDLE;
      end
    end
  end

  // Keep waiting requests for the hold assumptions
  always_ff @(posedge clk) begin
    acq_held <= rst_n && acq_valid && !acq_ready;
    rel_held <= rst_n && rel_valid && !rel_ready;
    acq_last <= acq_request;
    acq_tag_last <= acq_tag;
    rel_tag_last <= rel_tag;
  end

  assign acq_tag_idle = (phase[TAG_IDX_W'(acq_tag)] == TAG_IDLE);
  assign rel_tag_held = (phase[TAG_IDX_W'(rel_tag)] == TAG_HELD);
  assign gnt_tag_asked = (32'(gnt_tag) < NUM_TAG) && (phase[TAG_IDX_W'(gnt_tag)] == TAG_ASKED);
  assign pair_conflict = conflict(request[first_tag], request[second_tag]);
  assign pair_held = (phase[first_tag] == TAG_HELD) && (phase[second_tag] == TAG_HELD);

  // Environment, as the tracker drives the lock table
  assume property (@(posedge clk) !acq_valid || (32'(acq_tag) < NUM_TAG));
  assume property (@(posedge clk) !acq_valid || ((32'(acq_bucket0) < NUM_BUCKET)
      && (32'(acq_bucket1) < NUM_BUCKET)));
  assume property (@(posedge clk) !acq_valid || !acq_two || (acq_bucket0 < acq_bucket1));
  assume property (@(posedge clk) !acq_valid || acq_tag_idle);
  assume property (@(posedge clk) !acq_held || (acq_valid && (acq_tag == acq_tag_last)
      && (acq_request == acq_last)));
  assume property (@(posedge clk) !rel_valid || (32'(rel_tag) < NUM_TAG));
  assume property (@(posedge clk) !rel_valid || rel_tag_held);
  assume property (@(posedge clk) !rel_held || (rel_valid && (rel_tag == rel_tag_last)));

  // Pick the watched tags once
  always_ff @(posedge clk) begin
    first_tag  <= first_tag;
    second_tag <= second_tag;
  end

  assume property (@(posedge clk) (first_tag != second_tag) && (32'(first_tag) < NUM_TAG)
      && (32'(second_tag) < NUM_TAG));

  // Remember that the first tag asked before the second while it still waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_ahead <= 1'b0;
    end else if (gnt_valid && (TAG_IDX_W'(gnt_tag) == first_tag)) begin
      first_ahead <= 1'b0;
    end else if (acq_take && (TAG_IDX_W'(acq_tag) == second_tag)
        && (phase[first_tag] == TAG_ASKED)
        && (request[first_tag].bucket0 == acq_bucket0)
        && (!request[first_tag].two || (request[first_tag].mode == LOCK_EXCL)
        || (acq_mode == LOCK_EXCL))) begin
      first_ahead <= 1'b1;
    end
  end

  // Count the cycles that the first tag waits with no conflicting piece asking or holding
  always_comb begin
    first_blocked = 1'b0;
    for (int t = 0; t < NUM_TAG; t++) begin
      if ((TAG_IDX_W'(t) != first_tag) && (phase[t] != TAG_IDLE) && conflict(
              request[t], request[first_tag]
          )) begin
        first_blocked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (phase[first_tag] != TAG_ASKED) || first_blocked) begin
      clear_wait <= '0;
    end else if (clear_wait != WAIT_W'(GRANT_BOUND)) begin
      clear_wait <= clear_wait + 1'b1;
    end
  end

`ifdef CHECK_EXCLUSIVE
  // Exclusive ownership, and grants only to waiting tags
  assert property (@(posedge clk) !rst_n || !pair_held || !pair_conflict);
  assert property (@(posedge clk) !rst_n || !gnt_valid || gnt_tag_asked);
`endif

`ifdef CHECK_ORDER
  // FIFO order on a shared first bucket
  assert property (@(posedge clk) !rst_n || !first_ahead || !gnt_valid
      || (TAG_IDX_W'(gnt_tag) != second_tag));
`endif

`ifdef CHECK_BOUND
  // Grant within the bound once nothing conflicting remains
  assert property (@(posedge clk) !rst_n || (clear_wait != WAIT_W'(GRANT_BOUND)));
`endif

endmodule
