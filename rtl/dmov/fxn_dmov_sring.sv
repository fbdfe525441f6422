// Host segment ring for host-out

module fxn_dmov_sring
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned NUM_TAG = 512,
    parameter int unsigned NUM_TENANT = 32,
    parameter int unsigned ORDER_DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned TAG_AW = $clog2(NUM_TAG),
    localparam int unsigned TENANT_AW = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Walker answers in arrival order
    input  logic                             in_valid,
    output logic                             in_ready,
    input  seg_t                             in_seg,
    // Turns to serve, by tag, in service order
    input  logic                             order_valid,
    output logic                             order_ready,
    input  logic [               TAG_AW-1:0] order_tag,
    input  logic [            TENANT_AW-1:0] order_tenant,
    input  logic                             order_resume,
    output logic [$clog2(ORDER_DEPTH+1)-1:0] order_count,
    // Segments in service order
    output logic                             out_valid,
    input  logic                             out_ready,
    output seg_t                             out_seg,
    // Turn ends from the builder, with what is left of its segment at a pause
    input  logic                             turn_end_valid,
    input  logic                             turn_end_pause,
    input  logic                             rest_valid,
    input  seg_t                             rest_seg,
    // Newest answer, and whether the ring holds it alone, one cycle late
    output logic [               TAG_AW-1:0] last_tag,
    output logic                             last_open,
    output logic                             last_alone,
    output logic                             ring_full,
    output logic [    DMOV_LIST_BYTES_W-1:0] last_bytes
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic [TAG_AW-1:0] tag;
    logic [TENANT_AW-1:0] tenant;
    logic resume;
  } order_t;

  typedef struct packed {
    logic [TAG_AW-1:0] tag;
    logic [TENANT_AW-1:0] tenant;
  } turn_t;

  // A start of empty means the answer has no entries left in the ring
  typedef struct packed {
    logic empty;
    logic [PTR_W-1:0] ptr;
  } start_t;

  // Only the fields a builder sets in a rest are kept. A rest with err set is a failed segment that
  // the builder met before the pause, kept so that the next turn meets it again.
  typedef struct packed {
    logic valid;
    addr_t addr;
    logic [SEG_LEN_W-1:0] length;
    logic last;
    logic err;
    logic bucket;
  } rest_t;

  typedef struct packed {
    seg_t seg;
    logic owned;
    logic [PTR_W-1:0] ptr;
  } out_entry_t;

  logic [PTR_W:0] write_ptr;
  logic [PTR_W:0] tail_ptr;
  logic [DEPTH-1:0] released;
  logic push;
  logic in_first;
  logic tail_advance;
  order_t order_in;
  order_t order_head;
  logic order_head_valid;
  logic lookup;
  logic lookup_q;
  logic [TAG_AW-1:0] lookup_tag_q;
  logic lookup_resume_q;
  start_t start_read;
  rest_t rest_read;
  logic cursor_valid;
  logic [PTR_W-1:0] cursor_ptr;
  logic [TAG_AW-1:0] cursor_tag;
  logic inject_valid;
  seg_t inject_seg;
  logic inject;
  logic read_issue;
  logic read_stop;
  logic read_q;
  logic [PTR_W-1:0] read_ptr_q;
  seg_t read_data;
  out_entry_t out_in;
  out_entry_t out_head;
  logic out_head_valid;
  logic out_pop;
  logic out_in_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_room;

  // Write answers behind the oldest entry still unconsumed
  logic rewind_pending;
  logic full;

  assign full = (write_ptr - tail_ptr) == (PTR_W + 1)'(DEPTH);
  assign in_ready = !full && !rewind_pending;
  assign push = in_valid && in_ready;
  assign tail_advance = (tail_ptr != write_ptr) && released[tail_ptr[PTR_W-1:0]];

  fxn_lib_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(seg_t))
  ) u_segs (
      .clk(clk),
      .write_en(push),
      .write_addr(write_ptr[PTR_W-1:0]),
      .write_data(in_seg),
      .read_en(read_issue),
      .read_addr(cursor_ptr),
      .read_data(read_data)
  );

  // Note where each answer starts, and move the start on at every pause
  logic start_write_en;
  logic [TAG_AW-1:0] start_write_tag;
  start_t start_write;
  logic [TAG_AW-1:0] rewind_tag;
  start_t rewind_start;
  logic rewind_moves;
  logic [TENANT_AW-1:0] rewind_tenant;
  rest_t rewind_rest;

  always_comb begin
    start_write_en = push && in_first;
    start_write_tag = in_seg.tag[TAG_AW-1:0];
    start_write.empty = 1'b0;
    start_write.ptr = write_ptr[PTR_W-1:0];
    if (rewind_pending) begin
      start_write_en  = rewind_moves;
      start_write_tag = rewind_tag;
      start_write     = rewind_start;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(start_t))
  ) u_starts (
      .clk(clk),
      .write_en(start_write_en),
      .write_addr(start_write_tag),
      .write_data(start_write),
      .read_en(lookup),
      .read_addr(order_head.tag),
      .read_data(start_read)
  );

  // Keep each tenant's part-used segment until its piece's next turn
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TENANT),
      .WIDTH($bits(rest_t))
  ) u_rests (
      .clk(clk),
      .write_en(rewind_pending),
      .write_addr(rewind_tenant),
      .write_data(rewind_rest),
      .read_en(lookup),
      .read_addr(order_head.tenant),
      .read_data(rest_read)
  );

  // Queue turns in service order
  assign order_in.tag = order_tag;
  assign order_in.tenant = order_tenant;
  assign order_in.resume = order_resume;

  logic order_in_ready;
  logic [COUNT_W-1:0] lookup_count;

  fxn_lib_fifo #(
      .T(order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(order_valid && order_ready),
      .in_ready(order_in_ready),
      .in_data(order_in),
      .out_valid(order_head_valid),
      .out_ready(lookup),
      .out_data(order_head),
      .count(lookup_count)
  );

  // Keep every turn until the builder ends it, looked up or not
  logic turn_in_ready;
  logic turn_head_valid;
  turn_t turn_in;
  turn_t turn_head;
  logic [COUNT_W-1:0] turn_count;

  assign turn_in.tag = order_tag;
  assign turn_in.tenant = order_tenant;
  assign order_ready = order_in_ready && turn_in_ready;
  assign order_count = turn_count;

  fxn_lib_fifo #(
      .T(turn_t),
      .DEPTH(ORDER_DEPTH)
  ) u_turns (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(order_valid && order_ready),
      .in_ready(turn_in_ready),
      .in_data(turn_in),
      .out_valid(turn_head_valid),
      .out_ready(turn_end_valid),
      .out_data(turn_head),
      .count(turn_count)
  );

  // Look up a resumed turn only once every turn looked up before it has ended, so that its start
  // and its rest are current. A turn of a failed piece can end before its lookup, which leaves
  // fewer turns than lookups waiting.
  logic drop_active;
  logic resume_wait;

  assign resume_wait = order_head.resume && ((turn_count > lookup_count) || turn_end_valid);
  assign lookup = order_head_valid && !cursor_valid && !lookup_q && !inject_valid &&
      !drop_active && !rewind_pending && !resume_wait;

  // Read the answer's segments back to back, and stop as its last one comes out. An answer still
  // being written is read up to the write position.
  logic cursor_written;

  assign out_room = ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_q)) <
      (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign read_stop = read_q && read_data.last;
  assign cursor_written = (cursor_ptr != write_ptr[PTR_W-1:0]) || full;
  assign read_issue = cursor_valid && !read_stop && !inject_valid && out_room && cursor_written;
  assign inject = inject_valid && out_room;

  // Stop a paused turn's reads, and drop what it has queued
  logic pause_now;
  logic [TAG_AW-1:0] drop_tag;
  logic drop_pop;
  logic drop_done;

  assign pause_now = turn_end_valid && turn_end_pause;
  assign drop_pop = drop_active && out_head_valid && (out_head.seg.tag[TAG_AW-1:0] == drop_tag);
  assign drop_done = drop_active && !drop_pop && !read_q &&
      !(cursor_valid && cursor_tag == drop_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      tail_ptr <= '0;
      in_first <= 1'b1;
      lookup_q <= 1'b0;
      cursor_valid <= 1'b0;
      inject_valid <= 1'b0;
      read_q <= 1'b0;
      drop_active <= 1'b0;
      rewind_pending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
        in_first  <= in_seg.last;
      end
      if (tail_advance) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      lookup_q <= lookup;
      read_q   <= read_issue;
      if (lookup_q) begin
        cursor_valid <= !lookup_resume_q || !start_read.empty;
        inject_valid <= lookup_resume_q && rest_read.valid;
      end else begin
        if (read_stop || (pause_now && cursor_tag == turn_head.tag)) begin
          cursor_valid <= 1'b0;
        end
        if (inject) begin
          inject_valid <= 1'b0;
        end
      end
      rewind_pending <= pause_now;
      if (pause_now) begin
        drop_active <= 1'b1;
      end else if (drop_done) begin
        drop_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      lookup_tag_q <= order_head.tag;
      lookup_resume_q <= order_head.resume;
    end
    if (lookup_q) begin
      cursor_ptr <= start_read.ptr;
      cursor_tag <= lookup_tag_q;
      inject_seg <= '0;
      inject_seg.tag <= TAG_W'(lookup_tag_q);
      inject_seg.addr <= rest_read.addr;
      inject_seg.length <= rest_read.length;
      inject_seg.last <= rest_read.last;
      inject_seg.err <= rest_read.err;
      inject_seg.bucket <= rest_read.bucket;
    end else if (read_issue) begin
      cursor_ptr <= cursor_ptr + 1'b1;
    end
    if (read_issue) begin
      read_ptr_q <= cursor_ptr;
    end
    if (pause_now) begin
      drop_tag <= turn_head.tag;
    end
  end

  // Follow the builder's place in the ring, so a pause knows where its answer goes on
  logic popped_owned;
  logic [PTR_W-1:0] popped_next;
  logic popped_last;

  assign out_pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_owned <= 1'b0;
    end else if (out_pop && out_head.owned) begin
      popped_owned <= 1'b1;
    end else if (turn_end_valid) begin
      popped_owned <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop && out_head.owned) begin
      popped_next <= out_head.ptr + 1'b1;
      popped_last <= out_head.seg.last;
    end
    if (pause_now) begin
      rewind_tag <= turn_head.tag;
      rewind_tenant <= turn_head.tenant;
      rewind_moves <= popped_owned;
      rewind_start.empty <= popped_last;
      rewind_start.ptr <= popped_next;
      rewind_rest.valid <= rest_valid;
      rewind_rest.addr <= rest_seg.addr;
      rewind_rest.length <= rest_seg.length;
      rewind_rest.last <= rest_seg.last;
      rewind_rest.err <= rest_seg.err;
      rewind_rest.bucket <= rest_seg.bucket;
    end
  end

  // Free each entry once the builder takes it. Dropped entries stay for the next turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (out_pop && out_head.owned && out_head.ptr == PTR_W'(entry)) begin
          released[entry] <= 1'b1;
        end else if (tail_advance && tail_ptr[PTR_W-1:0] == PTR_W'(entry)) begin
          released[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    out_in.seg   = read_data;
    out_in.owned = 1'b1;
    out_in.ptr   = read_ptr_q;
    if (inject) begin
      out_in.seg   = inject_seg;
      out_in.owned = 1'b0;
      out_in.ptr   = '0;
    end
  end

  fxn_lib_fifo #(
      .T(out_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_q || inject),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .out_valid(out_head_valid),
      .out_ready(out_pop || drop_pop),
      .out_data(out_head),
      .count(out_count)
  );

  assign out_valid = out_head_valid && !drop_active;
  assign out_seg   = out_head.seg;

  // Note where the newest answer starts and how many bytes it has, and report the ring's state as
  // one snapshot
  logic [PTR_W-1:0] newest_start;
  logic [TAG_AW-1:0] newest_tag;
  logic [DMOV_LIST_BYTES_W-1:0] newest_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_start <= '0;
      newest_tag <= '0;
      newest_bytes <= '0;
      last_bytes <= '0;
      last_tag <= '0;
      last_open <= 1'b0;
      last_alone <= 1'b0;
      ring_full <= 1'b0;
    end else begin
      if (push && in_first) begin
        newest_start <= write_ptr[PTR_W-1:0];
        newest_tag   <= in_seg.tag[TAG_AW-1:0];
        newest_bytes <= DMOV_LIST_BYTES_W'(in_seg.length);
      end else if (push) begin
        newest_bytes <= newest_bytes + DMOV_LIST_BYTES_W'(in_seg.length);
      end
      last_tag   <= newest_tag;
      last_bytes <= newest_bytes;
      last_open  <= !in_first;
      last_alone <= (write_ptr != tail_ptr) && (newest_start == tail_ptr[PTR_W-1:0]);
      ring_full  <= full;
    end
  end

  logic unused_status;
  assign unused_status = ^{out_in_ready, rest_seg.tag, rest_seg.status, rest_seg.sgl};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) (read_q || inject) |-> out_in_ready)
  else $error("fxn_dmov_sring: segment read with no room to keep it");
  assert property (@(posedge clk) disable iff (!rst_n) !(read_q && inject))
  else $error("fxn_dmov_sring: rest and read in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> !released[read_ptr_q])
  else $error("fxn_dmov_sring: segment read after it was freed");
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q |-> (PTR_W + 1)'(PTR_W'(read_ptr_q - tail_ptr[PTR_W-1:0])) < (write_ptr - tail_ptr))
  else $error("fxn_dmov_sring: segment read outside the ring");
  assert property (@(posedge clk) disable iff (!rst_n) push && in_seg.err |-> in_seg.last)
  else $error("fxn_dmov_sring: error segment not last");
  assert property (@(posedge clk) disable iff (!rst_n) order_valid && !order_ready |=> order_valid)
  else $error("fxn_dmov_sring: answer order withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) turn_end_valid |-> turn_head_valid)
  else $error("fxn_dmov_sring: turn end without a turn");
  assert property (@(posedge clk) disable iff (!rst_n) pause_now |-> !drop_active && !rewind_pending)
  else $error("fxn_dmov_sring: pause while the last one is still dropped");
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> !drop_pop)
  else $error("fxn_dmov_sring: segment taken while dropped");
  assert property (@(posedge clk) disable iff (!rst_n)
      pause_now && rest_valid |-> rest_seg.err ? rest_seg.last : rest_seg.length != '0)
  else $error("fxn_dmov_sring: empty rest, or a failed one that does not end its answer");
`endif

endmodule
