// Region lock table

module fxn_track_lock
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512,
    parameter int unsigned NUM_BUCKET = 1024,
    parameter int unsigned NUM_NS = 32,
    parameter type ACQ_T = lock_acq_t,
    parameter type REL_T = lock_rel_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic acq_valid,
    output logic acq_ready,
    input  ACQ_T acq,
    input  logic rel_valid,
    output logic rel_ready,
    input  REL_T rel,
    output logic gnt_valid,
    output tag_t gnt_tag,
    input  logic barrier_raise_valid,
    output logic barrier_raise_ready,
    input  ns_t  barrier_raise_ns,
    output logic barrier_clear_valid,
    output ns_t  barrier_clear_ns,
    input  logic barrier_lower_valid,
    input  ns_t  barrier_lower_ns
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);

  lock_acq_t acq_in;
  logic pass_valid;
  logic pass_ready;
  lock_acq_t pass;
  logic rel_take;
  logic unused_pass_ns;

  assign acq_in.tag = acq.tag;
  assign acq_in.ns = acq.ns;
  assign acq_in.mode = acq.mode;
  assign acq_in.two = acq.two;
  assign acq_in.bucket0 = acq.bucket0;
  assign acq_in.bucket1 = acq.bucket1;

  // Hold acquires of namespaces behind a barrier
  fxn_track_lock_gate #(
      .NUM_TAG(NUM_TAG),
      .NUM_NS (NUM_NS)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acq_valid),
      .in_ready(acq_ready),
      .in_acq(acq_in),
      .out_valid(pass_valid),
      .out_ready(pass_ready),
      .out_acq(pass),
      .release_valid(rel_take),
      .release_ns(rel.ns),
      .raise_valid(barrier_raise_valid),
      .raise_ready(barrier_raise_ready),
      .raise_ns(barrier_raise_ns),
      .clear_valid(barrier_clear_valid),
      .clear_ns(barrier_clear_ns),
      .lower_valid(barrier_lower_valid),
      .lower_ns(barrier_lower_ns)
  );

  assign rel_take = rel_valid && rel_ready;
  assign unused_pass_ns = ^pass.ns;

  // Take, queue and grant bucket locks
  fxn_track_lock_pipe #(
      .NUM_TAG(NUM_TAG),
      .NUM_BUCKET(NUM_BUCKET)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .acq_valid(pass_valid),
      .acq_ready(pass_ready),
      .acq_tag(pass.tag),
      .acq_mode(pass.mode),
      .acq_two(pass.two),
      .acq_bucket0(pass.bucket0),
      .acq_bucket1(pass.bucket1),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_tag(rel.tag),
      .rel_two(rel.two),
      .rel_bucket0(rel.bucket0),
      .rel_bucket1(rel.bucket1),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag)
  );

`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    PIECE_IDLE = 2'd0,
    PIECE_ASKED = 2'd1,
    PIECE_GRANTED = 2'd2
  } piece_phase_e;

  // Follow each tag from acquire to release
  piece_phase_e phase[NUM_TAG];
  lock_acq_t asked[NUM_TAG];
  logic rel_matches;

  assign rel_matches = (asked[TAG_IDX_W'(rel.tag)].ns == rel.ns)
      && (asked[TAG_IDX_W'(rel.tag)].two == rel.two)
      && (asked[TAG_IDX_W'(rel.tag)].bucket0 == rel.bucket0)
      && (!rel.two || (asked[TAG_IDX_W'(rel.tag)].bucket1 == rel.bucket1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        phase[t] <= PIECE_IDLE;
        asked[t] <= '0;
      end
    end else begin
      if (acq_valid && acq_ready) begin
        phase[TAG_IDX_W'(acq.tag)] <= PIECE_ASKED;
        asked[TAG_IDX_W'(acq.tag)] <= acq_in;
      end
      if (gnt_valid) begin
        phase[TAG_IDX_W'(gnt_tag)] <= PIECE_GRANTED;
      end
      if (rel_take) begin
        phase[TAG_IDX_W'(rel.tag)] <= PIECE_IDLE;
      end
    end
  end

  // Count the holders of each bucket from grant to release
  logic [TAG_IDX_W:0] holders[NUM_BUCKET];
  logic held_excl[NUM_BUCKET];
  lock_mode_e granted_mode;
  logic granted_two;
  bucket_t granted_bucket0;
  bucket_t granted_bucket1;
  logic released_two;
  bucket_t released_bucket0;
  bucket_t released_bucket1;
  logic [1:0] grant_hits[NUM_BUCKET];
  logic grant_clash;

  assign granted_mode = asked[TAG_IDX_W'(gnt_tag)].mode;
  assign granted_two = asked[TAG_IDX_W'(gnt_tag)].two;
  assign granted_bucket0 = asked[TAG_IDX_W'(gnt_tag)].bucket0;
  assign granted_bucket1 = asked[TAG_IDX_W'(gnt_tag)].bucket1;
  assign released_two = asked[TAG_IDX_W'(rel.tag)].two;
  assign released_bucket0 = asked[TAG_IDX_W'(rel.tag)].bucket0;
  assign released_bucket1 = asked[TAG_IDX_W'(rel.tag)].bucket1;

  always_comb begin
    grant_clash = 1'b0;
    for (int b = 0; b < NUM_BUCKET; b++) begin
      grant_hits[b] = '0;
      if (gnt_valid && ((32'(granted_bucket0) == b) || (granted_two && (32'(granted_bucket1) == b)))) begin
        grant_hits[b] = 2'd1;
        if ((granted_mode == LOCK_EXCL) ? (holders[b] != '0) : held_excl[b]) begin
          grant_clash = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKET; b++) begin
        holders[b]   <= '0;
        held_excl[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < NUM_BUCKET; b++) begin
        if (grant_hits[b] != '0) begin
          held_excl[b] <= (granted_mode == LOCK_EXCL);
        end else if (rel_take && ((32'(released_bucket0) == b)
            || (released_two && (32'(released_bucket1) == b)))) begin
          held_excl[b] <= 1'b0;
        end
        holders[b] <= holders[b] + (TAG_IDX_W + 1)'(grant_hits[b])
            - (TAG_IDX_W + 1)'(rel_take && ((32'(released_bucket0) == b)
            || (released_two && (32'(released_bucket1) == b))));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !grant_clash)
  else $error("fxn_track_lock: tag %0d granted a bucket that a conflicting holder keeps", gnt_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq
  ))
  else $error("fxn_track_lock: acquire changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ))
  else $error("fxn_track_lock: release changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && acq_ready |-> phase[TAG_IDX_W'(acq.tag)] == PIECE_IDLE)
  else $error("fxn_track_lock: tag %0d asks again before its release", acq.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take |-> phase[TAG_IDX_W'(rel.tag)] == PIECE_GRANTED)
  else $error("fxn_track_lock: release of tag %0d before its grant", rel.tag);
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> rel_matches)
  else $error("fxn_track_lock: release of tag %0d names other buckets than its acquire", rel.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_valid |-> phase[TAG_IDX_W'(gnt_tag)] == PIECE_ASKED)
  else $error("fxn_track_lock: grant to tag %0d, which has no acquire waiting", gnt_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid |-> 32'(acq.bucket0) < NUM_BUCKET && 32'(acq.bucket1) < NUM_BUCKET)
  else $error("fxn_track_lock: bucket out of range");
`endif

endmodule
