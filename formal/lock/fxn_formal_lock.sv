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

`ifdef CHECK_INDUCTION
  // Same layouts as the pipeline's own records
  typedef struct packed {
    logic writer;
    logic [$clog2(NUM_TAG + 1)-1:0] readers;
    logic waiting;
    tag_t head;
    tag_t tail;
    lock_mode_e head_mode;
  } bucket_entry_t;

  typedef struct packed {
    tag_t next;
    lock_mode_e next_mode;
  } link_t;

  typedef struct packed {
    logic two;
    bucket_t bucket1;
  } tag_info_t;

  localparam int unsigned BUCKET_IDX_W = $clog2(NUM_BUCKET);
  localparam int unsigned SECOND_PTR_W = $clog2(NUM_TAG);
  localparam logic [1:0] OP_ACQUIRE = 2'd0;
  localparam logic [1:0] OP_RELEASE = 2'd1;

  // Which buckets each tag holds or waits for inside the pipeline, as stage B decides
  logic [NUM_TAG-1:0][NUM_BUCKET-1:0] hold;
  logic [NUM_TAG-1:0] waits;
  logic [NUM_TAG-1:0][BUCKET_IDX_W-1:0] wait_bucket;
  logic [TAG_IDX_W-1:0] b_tag;
  logic [TAG_IDX_W-1:0] b_grant_tag;
  logic [BUCKET_IDX_W-1:0] b_bucket;

  assign b_tag = TAG_IDX_W'(u_pipe.b_tag);
  assign b_grant_tag = TAG_IDX_W'(u_pipe.b_grant_tag);
  assign b_bucket = BUCKET_IDX_W'(u_pipe.b_bucket);

  logic [TAG_IDX_W-1:0] c_tag;
  logic [TAG_IDX_W-1:0] split_tag;

  assign c_tag = TAG_IDX_W'(u_pipe.c_grant_tag);
  assign split_tag = TAG_IDX_W'(u_pipe.rel_split_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
      waits <= '0;
      wait_bucket <= '0;
    end else if (u_pipe.b_valid) begin
      if ((u_pipe.b_op == OP_ACQUIRE) && !u_pipe.b_grant) begin
        waits[b_tag] <= 1'b1;
        wait_bucket[b_tag] <= b_bucket;
      end
      if (u_pipe.b_op == OP_RELEASE) begin
        hold[b_tag][b_bucket] <= 1'b0;
      end
      if (u_pipe.b_grant) begin
        hold[b_grant_tag][b_bucket] <= 1'b1;
        waits[b_grant_tag] <= 1'b0;
      end
    end
  end

  // Bucket state once the operation in stage C is written
  bucket_entry_t stored[NUM_BUCKET];
  bucket_entry_t committed[NUM_BUCKET];
  link_t link[NUM_TAG];
  tag_info_t info[NUM_TAG];

  for (genvar b = 0; b < NUM_BUCKET; b++) begin : g_bucket_state
    assign stored[b] = u_pipe.u_bucket.g_flops.storage[b];
    assign committed[b] = (u_pipe.c_valid && (u_pipe.c_bucket == b)) ? u_pipe.c_final : stored[b];
  end

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_tag_state
    assign link[t] = u_pipe.u_link.g_flops.storage[t];
    assign info[t] = u_pipe.u_info.g_flops.storage[t];
  end

  function automatic logic [BUCKET_IDX_W-1:0] first_bucket(input int t);
    return BUCKET_IDX_W'(request[t].bucket0);
  endfunction

  function automatic logic [BUCKET_IDX_W-1:0] last_bucket(input int t);
    return BUCKET_IDX_W'(request[t].two ? request[t].bucket1 : request[t].bucket0);
  endfunction

  // Counts and queues of every bucket agree with the holders and waiters
  logic [NUM_BUCKET-1:0][5:0] bucket_sane;
  logic [NUM_TAG-1:0][9:0] tag_sane;
  logic [7:0] pipe_sane;
  logic [NUM_TAG-1:0] second_sane;
  logic [NUM_TAG-1:0] tag_last;

  always_comb begin
    for (int b = 0; b < NUM_BUCKET; b++) begin
      logic [3:0] readers;
      logic [3:0] writers;
      logic [3:0] queued;
      logic [3:0] chain;
      logic [TAG_IDX_W-1:0] walk;
      logic reached;
      readers = '0;
      writers = '0;
      queued  = '0;
      for (int t = 0; t < NUM_TAG; t++) begin
        if (hold[t][b] && (request[t].mode == LOCK_SHARED)) begin
          readers = readers + 1'b1;
        end
        if (hold[t][b] && (request[t].mode == LOCK_EXCL)) begin
          writers = writers + 1'b1;
        end
        if (waits[t] && (wait_bucket[t] == b)) begin
          queued = queued + 1'b1;
        end
      end

      // Walk the queue from its head to its tail
      chain = '0;
      reached = !committed[b].waiting;
      walk = TAG_IDX_W'(committed[b].head);
      for (int i = 0; i < NUM_TAG; i++) begin
        if (!reached) begin
          chain = chain + 1'b1;
          if (walk == TAG_IDX_W'(committed[b].tail)) begin
            reached = 1'b1;
          end else begin
            walk = TAG_IDX_W'(link[walk].next);
          end
        end
      end

      bucket_sane[b][0] = (committed[b].writer == (writers != '0)) && (writers <= 4'd1)
          && (!committed[b].writer || (committed[b].readers == '0));
      bucket_sane[b][1] = (4'(committed[b].readers) == readers);
      bucket_sane[b][2] = !committed[b].waiting
          || ((32'(committed[b].head) < NUM_TAG) && (32'(committed[b].tail) < NUM_TAG)
          && waits[TAG_IDX_W'(committed[b].head)]
          && (wait_bucket[TAG_IDX_W'(committed[b].head)] == b)
          && (committed[b].head_mode == request[TAG_IDX_W'(committed[b].head)].mode)
          && waits[TAG_IDX_W'(committed[b].tail)]
          && (wait_bucket[TAG_IDX_W'(committed[b].tail)] == b));
      bucket_sane[b][3] = reached && (chain == queued);
      bucket_sane[b][4] = 1'b1;
      bucket_sane[b][5] = 1'b1;
    end
  end

  // Every waiter that is not a tail links to another waiter of its bucket
  always_comb begin
    for (int t = 0; t < NUM_TAG; t++) begin
      logic [BUCKET_IDX_W-1:0] b;
      logic [TAG_IDX_W-1:0] next;
      b = wait_bucket[t];
      next = TAG_IDX_W'(link[t].next);
      tag_sane[t][0] = !waits[t] || (TAG_IDX_W'(committed[b].tail) == t)
          || ((32'(link[t].next) < NUM_TAG) && waits[next] && (wait_bucket[next] == b)
          && (next != t) && (link[t].next_mode == request[next].mode));
      tag_sane[t][1] = !waits[t] || (phase[t] == TAG_ASKED);
      tag_sane[t][2] = !waits[t] || !hold[t][wait_bucket[t]];
      tag_sane[t][3] = !waits[t] || (wait_bucket[t] == first_bucket(t)) ||
          (request[t].two && (wait_bucket[t] == last_bucket(t)) && hold[t][first_bucket(t)]);
      tag_sane[t][4] = (phase[t] != TAG_HELD) ||
          (hold[t][first_bucket(t)] && hold[t][last_bucket(t)]);
      tag_sane[t][5] = (phase[t] == TAG_IDLE) || ((info[t].two == request[t].two)
          && (!request[t].two || (info[t].bucket1 == request[t].bucket1)));
      tag_sane[t][6] = ((hold[t] & ~((NUM_BUCKET'(1) << first_bucket(t)) |
                                     (NUM_BUCKET'(1) << last_bucket(t)))) == '0);
      tag_sane[t][7] = (phase[t] != TAG_IDLE) || !waits[t];
      tag_sane[t][8] = (32'(request[t].bucket0) < NUM_BUCKET) && (32'(request[t].bucket1) < NUM_BUCKET)
          && (!request[t].two || (request[t].bucket0 < request[t].bucket1));
      tag_sane[t][9] = (phase[t] != TAG_IDLE) || (hold[t] == '0)
          || ((hold[t] & ~(((u_pipe.b_valid && (u_pipe.b_op == OP_RELEASE) && (b_tag == t))
          ? (NUM_BUCKET'(1) << b_bucket) : '0) | ((u_pipe.rel_split_valid && (split_tag == t))
          ? (NUM_BUCKET'(1) << u_pipe.rel_split_bucket) : '0))) == '0);
      tag_last[t] = (phase[t] != TAG_ASKED) || !hold[t][last_bucket(t)] ||
          (u_pipe.c_valid && u_pipe.c_grant && (c_tag == t) &&
           (u_pipe.c_bucket == last_bucket(t))) || (gnt_valid && (TAG_IDX_W'(gnt_tag) == t));
    end
  end

  // Operations in flight belong to tags in the matching state
  logic [1:0] c_op;
  logic [TAG_IDX_W-1:0] c_op_tag;


  always_ff @(posedge clk) begin
    c_op <= u_pipe.b_op;
    c_op_tag <= b_tag;
  end

  always_comb begin
    for (int i = 0; i < NUM_TAG; i++) begin
      logic [SECOND_PTR_W-1:0] index;
      logic [TAG_IDX_W-1:0] t;
      index = SECOND_PTR_W'(u_pipe.u_second.g_flops.read_ptr + SECOND_PTR_W'(i));
      t = TAG_IDX_W'(u_pipe.u_second.g_flops.storage[index].tag);
      second_sane[i] = (32'(i) >= 32'(u_pipe.unused_second_count))
          || ((32'(u_pipe.u_second.g_flops.storage[index].tag) < NUM_TAG)
          && (phase[t] == TAG_ASKED) && request[t].two && !waits[t]
          && hold[t][first_bucket(t)] && !hold[t][last_bucket(t)] &&
          (u_pipe.u_second.g_flops.storage[index].mode == request[t].mode) &&
          (u_pipe.u_second.g_flops.storage[index].bucket == request[t].bucket1));
    end
  end

  logic [NUM_BUCKET-1:0] cleared;

  always_comb begin
    for (int b = 0; b < NUM_BUCKET; b++) begin
      cleared[b] = (b >= 32'(u_pipe.init_index)) || (stored[b] == '0);
    end
  end

  // A tag is in the second bucket queue at most once, and nowhere else in the pipeline
  logic [NUM_TAG-1:0][TAG_IDX_W-1:0] queued_tag;
  logic [NUM_TAG-1:0] second_used;
  logic second_apart;

  always_comb begin
    second_apart = 1'b1;
    for (int i = 0; i < NUM_TAG; i++) begin
      queued_tag[i] = TAG_IDX_W'(u_pipe.u_second.g_flops.storage[SECOND_PTR_W'(
          u_pipe.u_second.g_flops.read_ptr + SECOND_PTR_W'(i))].tag);
      second_used[i] = 32'(i) < 32'(u_pipe.unused_second_count);
    end
    for (int i = 0; i < NUM_TAG; i++) begin
      if (second_used[i] && u_pipe.b_valid && (u_pipe.b_op == OP_ACQUIRE)
          && (queued_tag[i] == b_tag)) begin
        second_apart = 1'b0;
      end
      if (second_used[i] && u_pipe.c_valid && u_pipe.c_grant && (queued_tag[i] == c_tag)) begin
        second_apart = 1'b0;
      end
      for (int j = 0; j < NUM_TAG; j++) begin
        if ((i < j) && second_used[j] && (queued_tag[i] == queued_tag[j])) begin
          second_apart = 1'b0;
        end
      end
    end
  end

  // Every tag that asked is somewhere in the pipeline
  logic [NUM_TAG-1:0] tag_where;

  always_comb begin
    for (int t = 0; t < NUM_TAG; t++) begin
      logic queued;
      logic starts;
      logic placed;
      logic second_placed;
      logic one_bucket;
      queued = 1'b0;
      for (int i = 0; i < NUM_TAG; i++) begin
        if (second_used[i] && (queued_tag[i] == t)) begin
          queued = 1'b1;
        end
      end
      starts = u_pipe.b_valid && (u_pipe.b_op == OP_ACQUIRE) && (b_tag == t);
      placed = starts || waits[t] || hold[t][first_bucket(t)];
      second_placed = queued || starts || waits[t] || (u_pipe.c_valid && u_pipe.c_grant
          && (c_tag == t) && (u_pipe.c_bucket == first_bucket(t)));
      one_bucket = !request[t].two || !hold[t][first_bucket(t)] || hold[t][last_bucket(t)];
      tag_where[t] = (phase[t] != TAG_ASKED) || (placed && (one_bucket || second_placed));
    end
  end

  assign pipe_sane[0] = !u_pipe.b_valid || (u_pipe.b_op == 2'd2) || (32'(u_pipe.b_tag) < NUM_TAG);
  assign pipe_sane[1] = !u_pipe.b_valid || (u_pipe.b_op != OP_ACQUIRE)
      || ((phase[b_tag] == TAG_ASKED) && !waits[b_tag] && (u_pipe.b_mode == request[b_tag].mode)
      && !hold[b_tag][b_bucket]
      && (((b_bucket == first_bucket(
      b_tag
  )) && (hold[b_tag] == '0)) || (request[b_tag].two && (b_bucket == last_bucket(
      b_tag
  )) && hold[b_tag][first_bucket(
      b_tag
  )])));
  assign pipe_sane[2] = !u_pipe.b_valid || (u_pipe.b_op != OP_RELEASE) || (hold[b_tag][b_bucket]
      && (phase[b_tag] == TAG_IDLE));
  assign pipe_sane[3] = !u_pipe.rel_split_valid || ((32'(u_pipe.rel_split_tag) < NUM_TAG)
      && hold[split_tag][u_pipe.rel_split_bucket] && (phase[split_tag] == TAG_IDLE)
      && request[split_tag].two && (u_pipe.rel_split_bucket == last_bucket(
      split_tag
  )));
  assign pipe_sane[4] = !u_pipe.c_valid || !u_pipe.c_grant || ((32'(u_pipe.c_grant_tag) < NUM_TAG)
      && hold[c_tag][u_pipe.c_bucket] && (phase[c_tag] == TAG_ASKED)
      && (u_pipe.c_grant_mode == request[c_tag].mode) && (u_pipe.c_info == info[c_tag]));
  assign pipe_sane[5] = (!u_pipe.write_valid
      || (stored[u_pipe.write_bucket] == u_pipe.write_entry))
      && (!u_pipe.b_valid || (u_pipe.c_valid && (u_pipe.c_bucket == u_pipe.b_bucket))
      || (u_pipe.write_valid && (u_pipe.write_bucket == u_pipe.b_bucket))
      || (u_pipe.ram_entry == stored[u_pipe.b_bucket]));
  assign pipe_sane[6] = !gnt_valid || ((32'(gnt_tag) < NUM_TAG)
      && (phase[TAG_IDX_W'(gnt_tag)] == TAG_ASKED) && !waits[TAG_IDX_W'(gnt_tag)]
      && hold[TAG_IDX_W'(gnt_tag)][first_bucket(
      TAG_IDX_W'(gnt_tag)
  )] && hold[TAG_IDX_W'(gnt_tag)][last_bucket(
      TAG_IDX_W'(gnt_tag)
  )]);
  assign pipe_sane[7] = !u_pipe.init_active || ((hold == '0) && (waits == '0)
      && !u_pipe.b_valid && !u_pipe.c_valid && !u_pipe.write_valid && !gnt_valid
      && !u_pipe.rel_split_valid && !u_pipe.cont_valid && (u_pipe.unused_second_count == '0)
      && (cleared == '1));

  assert property (@(posedge clk) !rst_n || u_pipe.init_active || (bucket_sane[0] == '1));
  assert property (@(posedge clk) !rst_n || u_pipe.init_active || (bucket_sane[1] == '1));
  assert property (@(posedge clk) !rst_n || (tag_sane[0] == '1));
  assert property (@(posedge clk) !rst_n || (tag_sane[1] == '1));
  assert property (@(posedge clk) !rst_n || (tag_sane[2] == '1));
  assert property (@(posedge clk) !rst_n || (tag_sane[3] == '1));
  assert property (@(posedge clk) !rst_n || (second_sane == '1));
  assert property (@(posedge clk) !rst_n || (tag_last == '1));
  assert property (@(posedge clk) !rst_n || second_apart);
  assert property (@(posedge clk) !rst_n || (tag_where == '1));
  assert property (@(posedge clk) !rst_n || u_pipe.init_active || (u_pipe.u_second.accepting
      && u_pipe.u_cont.accepting));
  assert property (@(posedge clk) !rst_n || ((32'(u_pipe.unused_second_count) <= NUM_TAG)
      && (u_pipe.u_second.g_flops.write_ptr == SECOND_PTR_W'(u_pipe.u_second.g_flops.read_ptr
      + SECOND_PTR_W'(u_pipe.unused_second_count)))));
  assert property (@(posedge clk) !rst_n || pipe_sane[0]);
  assert property (@(posedge clk) !rst_n || pipe_sane[1]);
  assert property (@(posedge clk) !rst_n || pipe_sane[2]);
  assert property (@(posedge clk) !rst_n || pipe_sane[3]);
  assert property (@(posedge clk) !rst_n || pipe_sane[4]);
  assert property (@(posedge clk) !rst_n || pipe_sane[5]);
  assert property (@(posedge clk) !rst_n || pipe_sane[6]);
  assert property (@(posedge clk) !rst_n || pipe_sane[7]);
`endif

`ifdef CHECK_ORDER
  // FIFO order on a shared first bucket
  assert property (@(posedge clk) !rst_n || !first_ahead || !gnt_valid
      || (TAG_IDX_W'(gnt_tag) != second_tag));
`endif

`ifdef CHECK_ORDER_INDUCTION
  // Lemmas for the order proof, while the first tag is ahead of the second on its first bucket
  logic [BUCKET_IDX_W-1:0] order_bucket;
  logic [NUM_TAG-1:0][2:0] position;
  logic [6:0] order_sane;
  logic first_waits;
  logic second_waits;
  logic second_starts;

  assign order_bucket = first_bucket(first_tag);
  assign first_waits = waits[first_tag] && (wait_bucket[first_tag] == order_bucket);
  assign second_waits = waits[second_tag] && (wait_bucket[second_tag] == order_bucket);
  assign second_starts = u_pipe.b_valid && (u_pipe.b_op == OP_ACQUIRE) && (b_tag == second_tag)
      && (b_bucket == order_bucket);

  // Place every waiter of the watched bucket in its queue
  always_comb begin
    logic [TAG_IDX_W-1:0] walk;
    logic reached;
    for (int t = 0; t < NUM_TAG; t++) begin
      position[t] = 3'd7;
    end
    reached = !committed[order_bucket].waiting;
    walk = TAG_IDX_W'(committed[order_bucket].head);
    for (int i = 0; i < NUM_TAG; i++) begin
      if (!reached) begin
        position[walk] = 3'(i);
        if (walk == TAG_IDX_W'(committed[order_bucket].tail)) begin
          reached = 1'b1;
        end else begin
          walk = TAG_IDX_W'(link[walk].next);
        end
      end
    end
  end

  assign order_sane[0] = !first_ahead || ((phase[first_tag] == TAG_ASKED)
      && (phase[second_tag] == TAG_ASKED) && (request[second_tag].bucket0 == request[first_tag].bucket0)
      && (!request[first_tag].two || (request[first_tag].mode == LOCK_EXCL)
      || (request[second_tag].mode == LOCK_EXCL)));
  assign order_sane[1] = !first_ahead || first_waits || hold[first_tag][order_bucket];
  assign order_sane[2] = !first_ahead || second_starts || second_waits
      || hold[second_tag][order_bucket];
  assign order_sane[3] = !first_ahead || !first_waits || !second_waits
      || (position[first_tag] < position[second_tag]);
  assign order_sane[4] = !first_ahead || !hold[second_tag][order_bucket]
      || (gnt_valid && (TAG_IDX_W'(gnt_tag) == first_tag));
  assign order_sane[5] = !first_ahead || !first_waits || !hold[second_tag][order_bucket];
  assign order_sane[6] = !first_ahead || !(u_pipe.b_valid && (u_pipe.b_op == OP_ACQUIRE)
      && (b_tag == first_tag) && (b_bucket == order_bucket));

  assert property (@(posedge clk) !rst_n || order_sane[0]);
  assert property (@(posedge clk) !rst_n || order_sane[1]);
  assert property (@(posedge clk) !rst_n || order_sane[2]);
  assert property (@(posedge clk) !rst_n || order_sane[3]);
  assert property (@(posedge clk) !rst_n || order_sane[4]);
  assert property (@(posedge clk) !rst_n || order_sane[5]);
  assert property (@(posedge clk) !rst_n || order_sane[6]);
`endif

`ifdef CHECK_BOUND
  // Grant within the bound once nothing conflicting remains
  assert property (@(posedge clk) !rst_n || (clear_wait != WAIT_W'(GRANT_BOUND)));
`endif

endmodule
