// Lock table pipeline

module fxn_track_lock_pipe
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512,
    parameter int unsigned NUM_BUCKET = 1024
) (
    input  logic       clk,
    input  logic       rst_n,
    // Acquires that passed the barrier gate
    input  logic       acq_valid,
    output logic       acq_ready,
    input  tag_t       acq_tag,
    input  lock_mode_e acq_mode,
    input  logic       acq_two,
    input  bucket_t    acq_bucket0,
    input  bucket_t    acq_bucket1,
    // Releases
    input  logic       rel_valid,
    output logic       rel_ready,
    input  tag_t       rel_tag,
    input  logic       rel_two,
    input  bucket_t    rel_bucket0,
    input  bucket_t    rel_bucket1,
    // Grants
    output logic       gnt_valid,
    output tag_t       gnt_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned BUCKET_IDX_W = $clog2(NUM_BUCKET);
  localparam int unsigned READERS_W = $clog2(NUM_TAG + 1);
  localparam int unsigned CONT_DEPTH = 4;
  localparam int unsigned CONT_COUNT_W = $clog2(CONT_DEPTH + 1);
  localparam int unsigned SECOND_COUNT_W = $clog2(NUM_TAG + 1);

  typedef logic [BUCKET_IDX_W-1:0] bucket_index_t;

  typedef enum logic [1:0] {
    LOP_ACQUIRE  = 2'd0,
    LOP_RELEASE  = 2'd1,
    LOP_CONTINUE = 2'd2
  } lock_op_e;

  typedef struct packed {
    logic writer;
    logic [READERS_W-1:0] readers;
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

  typedef struct packed {
    tag_t tag;
    lock_mode_e mode;
    bucket_t bucket;
  } second_t;

  // Reset sweep of the bucket RAM
  logic init_active;
  bucket_index_t init_index;

  // Stage A
  logic cont_valid;
  bucket_index_t cont_bucket;
  logic cont_pop;
  logic second_valid;
  second_t second_head;
  logic second_pop;
  logic rel_split_valid;
  tag_t rel_split_tag;
  bucket_index_t rel_split_bucket;
  logic rel_take;
  logic acq_take;
  logic a_valid;
  lock_op_e a_op;
  tag_t a_tag;
  lock_mode_e a_mode;
  bucket_index_t a_bucket;

  // Stage B
  logic b_valid;
  lock_op_e b_op;
  tag_t b_tag;
  lock_mode_e b_mode;
  bucket_index_t b_bucket;
  bucket_entry_t ram_entry;
  bucket_entry_t b_entry;
  bucket_entry_t b_next;
  logic b_try_head;
  logic b_grant;
  tag_t b_grant_tag;
  lock_mode_e b_grant_mode;
  logic b_dequeue;
  logic b_link;
  link_t b_link_data;

  // Stage C
  logic c_valid;
  bucket_index_t c_bucket;
  bucket_entry_t c_entry;
  logic c_grant;
  tag_t c_grant_tag;
  lock_mode_e c_grant_mode;
  logic c_dequeue;
  link_t c_link;
  tag_info_t c_info;
  bucket_entry_t c_final;
  logic c_second;
  logic c_last_grant;
  logic c_continue;
  second_t c_second_entry;

  // Write register
  logic write_valid;
  bucket_index_t write_bucket;
  bucket_entry_t write_entry;

  logic bucket_write_en;
  bucket_index_t bucket_write_addr;
  bucket_entry_t bucket_write_data;
  logic unused_cont_ready;
  logic unused_second_ready;
  logic [CONT_COUNT_W-1:0] cont_count;
  logic [SECOND_COUNT_W-1:0] unused_second_count;

  function automatic logic fits(input logic writer, input logic [READERS_W-1:0] readers,
                                input lock_mode_e mode);
    return !writer && ((mode == LOCK_SHARED) || (readers == '0));
  endfunction

  function automatic bucket_entry_t take(input bucket_entry_t entry, input lock_mode_e mode);
    bucket_entry_t result;
    result = entry;
    if (mode == LOCK_SHARED) begin
      result.readers = entry.readers + 1'b1;
    end else begin
      result.writer = 1'b1;
    end
    return result;
  endfunction

  // Clear every bucket after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_index  <= '0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_index == bucket_index_t'(NUM_BUCKET - 1)) begin
        init_active <= 1'b0;
      end
    end
  end

  // Select the operation for stage A
  assign cont_pop   = !init_active && cont_valid;
  assign second_pop = !init_active && !cont_valid && second_valid;
  assign rel_ready  = !init_active && !cont_valid && !second_valid && !rel_split_valid;
  assign rel_take   = rel_valid && rel_ready;
  assign acq_ready  = rel_ready && !rel_valid;
  assign acq_take   = acq_valid && acq_ready;

  always_comb begin
    a_valid  = 1'b1;
    a_op     = LOP_ACQUIRE;
    a_tag    = acq_tag;
    a_mode   = acq_mode;
    a_bucket = bucket_index_t'(acq_bucket0);
    if (cont_pop) begin
      a_op = LOP_CONTINUE;
      a_bucket = cont_bucket;
    end else if (second_pop) begin
      a_tag = second_head.tag;
      a_mode = second_head.mode;
      a_bucket = bucket_index_t'(second_head.bucket);
    end else if (!init_active && rel_split_valid) begin
      a_op = LOP_RELEASE;
      a_tag = rel_split_tag;
      a_bucket = rel_split_bucket;
    end else if (rel_take) begin
      a_op = LOP_RELEASE;
      a_tag = rel_tag;
      a_bucket = bucket_index_t'(rel_bucket0);
    end else if (!acq_take) begin
      a_valid = 1'b0;
    end
  end

  // Hold the second bucket of a release for the next pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_split_valid <= 1'b0;
      rel_split_tag <= '0;
      rel_split_bucket <= '0;
    end else if (rel_take && rel_two) begin
      rel_split_valid <= 1'b1;
      rel_split_tag <= rel_tag;
      rel_split_bucket <= bucket_index_t'(rel_bucket1);
    end else if (!init_active && !cont_valid && !second_valid) begin
      rel_split_valid <= 1'b0;
    end
  end

  // Keep the second bucket of each acquire by tag
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(tag_info_t))
  ) u_info (
      .clk(clk),
      .write_en(acq_take),
      .write_addr(TAG_IDX_W'(acq_tag)),
      .write_data({acq_two, acq_bucket1}),
      .read_en(b_valid && b_grant),
      .read_addr(TAG_IDX_W'(b_grant_tag)),
      .read_data(c_info)
  );

  // Read the bucket in stage A, write it back from stage C
  assign bucket_write_en   = init_active || c_valid;
  assign bucket_write_addr = init_active ? init_index : c_bucket;
  assign bucket_write_data = init_active ? '0 : c_final;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_BUCKET),
      .WIDTH($bits(bucket_entry_t))
  ) u_bucket (
      .clk(clk),
      .write_en(bucket_write_en),
      .write_addr(bucket_write_addr),
      .write_data(bucket_write_data),
      .read_en(a_valid),
      .read_addr(a_bucket),
      .read_data(ram_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_op <= a_op;
    b_tag <= a_tag;
    b_mode <= a_mode;
    b_bucket <= a_bucket;
  end

  // Forward stage C first, then the write register, then the RAM
  always_comb begin
    if (c_valid && (c_bucket == b_bucket)) begin
      b_entry = c_final;
    end else if (write_valid && (write_bucket == b_bucket)) begin
      b_entry = write_entry;
    end else begin
      b_entry = ram_entry;
    end
  end

  // Decide the operation
  always_comb begin
    b_next = b_entry;
    b_try_head = 1'b0;
    b_grant = 1'b0;
    b_grant_tag = b_tag;
    b_grant_mode = b_mode;
    b_dequeue = 1'b0;
    b_link = 1'b0;
    b_link_data.next = b_tag;
    b_link_data.next_mode = b_mode;
    case (b_op)
      LOP_ACQUIRE: begin
        if (!b_entry.waiting && fits(b_entry.writer, b_entry.readers, b_mode)) begin
          b_next  = take(b_entry, b_mode);
          b_grant = 1'b1;
        end else begin
          if (b_entry.waiting) begin
            b_link = 1'b1;
          end else begin
            b_next.waiting = 1'b1;
            b_next.head = b_tag;
            b_next.head_mode = b_mode;
          end
          b_next.tail = b_tag;
        end
      end
      LOP_RELEASE: begin
        if (b_entry.writer) begin
          b_next.writer = 1'b0;
        end else begin
          b_next.readers = b_entry.readers - 1'b1;
        end
        b_try_head = 1'b1;
      end
      default: begin
        b_try_head = 1'b1;
      end
    endcase

    // Grant the head waiter when it fits
    if (b_try_head && b_next.waiting && fits(b_next.writer, b_next.readers, b_next.head_mode)) begin
      b_grant = 1'b1;
      b_grant_tag = b_next.head;
      b_grant_mode = b_next.head_mode;
      b_next = take(b_next, b_next.head_mode);
      if (b_next.head == b_next.tail) begin
        b_next.waiting = 1'b0;
      end else begin
        b_dequeue = 1'b1;
      end
    end
  end

  // Link waiters behind the tail, and read the link of a dequeued head
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(link_t))
  ) u_link (
      .clk(clk),
      .write_en(b_valid && b_link),
      .write_addr(TAG_IDX_W'(b_entry.tail)),
      .write_data(b_link_data),
      .read_en(b_valid && b_dequeue),
      .read_addr(TAG_IDX_W'(b_grant_tag)),
      .read_data(c_link)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_bucket <= b_bucket;
    c_entry <= b_next;
    c_grant <= b_grant;
    c_grant_tag <= b_grant_tag;
    c_grant_mode <= b_grant_mode;
    c_dequeue <= b_dequeue;
  end

  // Take the new head from the link
  always_comb begin
    c_final = c_entry;
    if (c_dequeue) begin
      c_final.head = c_link.next;
      c_final.head_mode = c_link.next_mode;
    end
  end

  // Keep the value written for the next operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_bucket <= c_bucket;
    write_entry  <= c_final;
  end

  // Route the grant
  assign c_second = c_grant && c_info.two && (bucket_t'(c_bucket) != c_info.bucket1);
  assign c_last_grant = c_grant && !c_second;
  assign c_continue = c_grant && (c_grant_mode == LOCK_SHARED) && c_final.waiting
      && (c_final.head_mode == LOCK_SHARED) && !c_final.writer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid <= 1'b0;
      gnt_tag   <= '0;
    end else begin
      gnt_valid <= c_valid && c_last_grant;
      if (c_valid && c_last_grant) begin
        gnt_tag <= c_grant_tag;
      end
    end
  end

  // Queue the next reader of a bucket as a continuation
  fxn_lib_fifo #(
      .T(bucket_index_t),
      .DEPTH(CONT_DEPTH)
  ) u_cont (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(c_valid && c_continue),
      .in_ready(unused_cont_ready),
      .in_data(c_bucket),
      .out_valid(cont_valid),
      .out_ready(cont_pop),
      .out_data(cont_bucket),
      .count(cont_count)
  );

  // Queue the request for the second bucket, which a barrier never holds
  assign c_second_entry.tag = c_grant_tag;
  assign c_second_entry.mode = c_grant_mode;
  assign c_second_entry.bucket = c_info.bucket1;

  fxn_lib_fifo #(
      .T(second_t),
      .DEPTH(NUM_TAG)
  ) u_second (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(c_valid && c_second),
      .in_ready(unused_second_ready),
      .in_data(c_second_entry),
      .out_valid(second_valid),
      .out_ready(second_pop),
      .out_data(second_head),
      .count(unused_second_count)
  );

`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    SHADOW_IDLE = 2'd0,
    SHADOW_WAIT = 2'd1,
    SHADOW_HOLD = 2'd2
  } shadow_phase_e;

  // Shadow of what each tag asks for and holds, for the protocol checks
  shadow_phase_e shadow_phase[NUM_TAG];
  bucket_index_t shadow_wait_bucket[NUM_TAG];
  logic [1:0] shadow_held_count[NUM_TAG];
  bucket_index_t shadow_held[NUM_TAG][2];
  logic b_holds;
  logic c_waits;

  always_comb begin
    b_holds = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if ((32'(i) < 32'(shadow_held_count[TAG_IDX_W'(b_tag)]))
          && (shadow_held[TAG_IDX_W'(b_tag)][i] == b_bucket)) begin
        b_holds = 1'b1;
      end
    end
  end

  assign c_waits = (shadow_phase[TAG_IDX_W'(c_grant_tag)] == SHADOW_WAIT)
      && (shadow_wait_bucket[TAG_IDX_W'(c_grant_tag)] == c_bucket);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        shadow_phase[t] <= SHADOW_IDLE;
        shadow_wait_bucket[t] <= '0;
        shadow_held_count[t] <= '0;
        shadow_held[t][0] <= '0;
        shadow_held[t][1] <= '0;
      end
    end else begin
      if (c_valid && c_grant) begin
        shadow_phase[TAG_IDX_W'(c_grant_tag)] <= SHADOW_HOLD;
        shadow_held[TAG_IDX_W'(c_grant_tag)][shadow_held_count[TAG_IDX_W'(c_grant_tag)][0]]
            <= c_bucket;
        shadow_held_count[TAG_IDX_W'(c_grant_tag)]
            <= shadow_held_count[TAG_IDX_W'(c_grant_tag)] + 1'b1;
      end
      if (b_valid && (b_op == LOP_ACQUIRE)) begin
        shadow_phase[TAG_IDX_W'(b_tag)] <= SHADOW_WAIT;
        shadow_wait_bucket[TAG_IDX_W'(b_tag)] <= b_bucket;
      end
      if (b_valid && (b_op == LOP_RELEASE)) begin
        if (shadow_held[TAG_IDX_W'(b_tag)][0] == b_bucket) begin
          shadow_held[TAG_IDX_W'(b_tag)][0] <= shadow_held[TAG_IDX_W'(b_tag)][1];
        end
        shadow_held_count[TAG_IDX_W'(b_tag)] <= shadow_held_count[TAG_IDX_W'(b_tag)] - 1'b1;
        if (shadow_held_count[TAG_IDX_W'(b_tag)] == 2'd1) begin
          shadow_phase[TAG_IDX_W'(b_tag)] <= SHADOW_IDLE;
        end
      end
    end
  end

  // Protocol errors
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && (b_op == LOP_RELEASE) |-> b_holds)
  else
    $error(
        "fxn_track_lock_pipe: release of bucket %0d that tag %0d does not hold", b_bucket, b_tag
    );
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && (b_op == LOP_ACQUIRE) |-> !b_holds)
  else $error("fxn_track_lock_pipe: tag %0d asks for bucket %0d that it holds", b_tag, b_bucket);
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c_grant |-> c_waits)
  else
    $error(
        "fxn_track_lock_pipe: grant of bucket %0d to tag %0d, which is not waiting for it",
        c_bucket,
        c_grant_tag
    );

  // Bucket invariants
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && (b_op == LOP_RELEASE) |-> b_entry.writer || (b_entry.readers != '0))
  else $error("fxn_track_lock_pipe: release of bucket %0d with no holder", b_bucket);
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> !(b_entry.writer && (b_entry.readers != '0)))
  else $error("fxn_track_lock_pipe: bucket %0d has a writer and readers", b_bucket);
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_entry.waiting |-> b_entry.writer || (b_entry.readers != '0)
      || (b_op == LOP_CONTINUE) || (b_entry.head_mode == LOCK_SHARED))
  else $error("fxn_track_lock_pipe: bucket %0d has a waiting writer and no holder", b_bucket);

  // Grant each bucket in the order its requests reached it
  logic [TAG_IDX_W:0] ticket_next[NUM_BUCKET];
  logic [TAG_IDX_W:0] serve_next[NUM_BUCKET];
  logic [TAG_IDX_W:0] ticket[NUM_TAG];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKET; b++) begin
        ticket_next[b] <= '0;
        serve_next[b]  <= '0;
      end
      for (int t = 0; t < NUM_TAG; t++) begin
        ticket[t] <= '0;
      end
    end else begin
      if (b_valid && (b_op == LOP_ACQUIRE)) begin
        ticket[TAG_IDX_W'(b_tag)] <= ticket_next[b_bucket];
        ticket_next[b_bucket] <= ticket_next[b_bucket] + 1'b1;
      end
      if (c_valid && c_grant) begin
        serve_next[c_bucket] <= serve_next[c_bucket] + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_grant |-> ticket[TAG_IDX_W'(c_grant_tag)] == serve_next[c_bucket])
  else
    $error(
        "fxn_track_lock_pipe: tag %0d granted bucket %0d out of arrival order",
        c_grant_tag,
        c_bucket
    );

  // Queues and handshakes
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c_continue |-> unused_cont_ready)
  else $error("fxn_track_lock_pipe: continuation queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) cont_count <= CONT_COUNT_W'(3))
  else $error("fxn_track_lock_pipe: more than three continuations queued");
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c_second |-> unused_second_ready)
  else $error("fxn_track_lock_pipe: second bucket queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && acq_two |-> acq_bucket0 < acq_bucket1)
  else $error("fxn_track_lock_pipe: two buckets out of order or equal");
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rel_two |-> rel_bucket0 < rel_bucket1)
  else $error("fxn_track_lock_pipe: released buckets out of order or equal");
`endif

endmodule
