// Host-out tenant round robin

module fxn_dmov_hsched
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SEG_DEPTH = 512,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag),
    localparam int unsigned NBLK_W = DMOV_NBLK_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Read pieces and their segment summaries, in grant order
    input  logic                                piece_valid,
    output logic                                piece_ready,
    input  dmov_piece_t                         piece,
    input  logic                                summary_valid,
    output logic                                summary_ready,
    input  logic                                summary_err,
    input  status_t                             summary_status,
    // Host segments of read pieces, in grant order
    input  logic                                data_seg_valid,
    output logic                                data_seg_ready,
    input  seg_t                                data_seg,
    input  logic                                meta_seg_valid,
    output logic                                meta_seg_ready,
    input  seg_t                                meta_seg,
    // Media reads granted, and the first block of each as it lands
    input  logic                                grant_valid,
    input  logic        [           TAG_AW-1:0] grant_tag,
    input  logic                                land_valid,
    input  logic        [           TAG_AW-1:0] land_tag,
    // Pieces in service order
    output logic                                out_valid,
    input  logic                                out_ready,
    output dmov_piece_t                         out_piece,
    output logic                                out_err,
    output status_t                             out_status,
    output logic        [           NBLK_W-1:0] out_start_block,
    output logic                                out_hold,
    output logic                                out_pending,
    output logic                                out_late,
    output logic                                out_stopped,
    output logic                                others_waiting,
    // Summary of a piece taken before its answer ended
    output logic                                late_valid,
    output tag_t                                late_tag,
    output logic                                late_err,
    output status_t                             late_status,
    // Bytes of the newest answers in the rings, and whether either ring is full
    output logic        [DMOV_LIST_BYTES_W-1:0] stream_data_bytes,
    output logic                                stream_data_open,
    output logic        [DMOV_LIST_BYTES_W-1:0] stream_meta_bytes,
    output logic                                stream_meta_open,
    output logic                                stream_full,
    // Ends of held turns from host-out
    input  logic                                turn_valid,
    input  tenant_t                             turn_tenant,
    input  logic                                turn_finished,
    input  logic        [           NBLK_W-1:0] turn_next_block,
    input  logic                                turn_hold_next,
    input  logic                                turn_stopped,
    input  logic        [DMOV_LIST_BYTES_W-1:0] turn_need_data,
    input  logic        [DMOV_LIST_BYTES_W-1:0] turn_need_meta,
    // Segments in service order
    output logic                                out_data_seg_valid,
    input  logic                                out_data_seg_ready,
    output seg_t                                out_data_seg,
    output logic                                out_meta_seg_valid,
    input  logic                                out_meta_seg_ready,
    output seg_t                                out_meta_seg,
    // Turn ends of the data and metadata builders
    input  logic                                data_turn_end_valid,
    input  logic                                data_turn_end_pause,
    input  logic                                data_rest_valid,
    input  seg_t                                data_rest_seg,
    input  logic                                meta_turn_end_valid,
    input  logic                                meta_turn_end_pause,
    input  logic                                meta_rest_valid,
    input  seg_t                                meta_rest_seg
);

  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam int unsigned TENANT_AW = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1;
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    dmov_piece_t piece;
    logic err;
    status_t status;
    logic pending;
    logic late;
  } entry_t;

  typedef logic [TAG_AW-1:0] tag_index_t;

  typedef struct packed {
    tag_index_t tag;
    logic hold;
  } link_t;

  // A piece is held over several turns when it has more than 4 KiB of data left
  function automatic logic more_than_turn(input logic [NBLK_W-1:0] blocks_left, input logic lba_4k);
    return lba_4k ? (blocks_left > NBLK_W'(1)) : (blocks_left > NBLK_W'(8));
  endfunction

  // Per-tenant lists of pieces, linked by tag in grant order
  logic [NUM_TENANT-1:0] list_valid;
  logic [NUM_TENANT-1:0] list_pending;
  logic [NUM_TENANT-1:0] list_landed;
  logic [NUM_TENANT-1:0] list_busy;
  logic [NUM_TENANT-1:0] head_hold;
  logic [NUM_TENANT-1:0] head_stopped;
  logic [NUM_TENANT-1:0] list_single;
  tag_index_t list_head[NUM_TENANT];
  tag_index_t list_tail[NUM_TENANT];
  logic [NBLK_W-1:0] head_progress[NUM_TENANT];

  // First block landed, by tag
  logic [CFG.num_tag-1:0] tag_landed;
  logic land_q;
  tag_index_t land_tag_q;

  logic enqueue;
  tag_index_t enqueue_tag;
  logic [TENANT_AW-1:0] enqueue_tenant;
  entry_t enqueue_entry;
  logic enqueue_landed;

  logic [NUM_TENANT-1:0] eligible;
  logic [NUM_TENANT-1:0] pick_grant;
  logic [TENANT_AW-1:0] pick_tenant;
  logic pick_valid;
  logic pop_room;
  logic pop;
  tag_index_t pop_tag;
  logic pop_hold;
  logic pop_stopped;
  logic [NBLK_W-1:0] pop_start;
  logic pop_q;
  logic pop_hold_q;
  logic pop_stopped_q;
  logic [NBLK_W-1:0] pop_start_q;
  logic [TENANT_AW-1:0] pop_tenant_q;
  entry_t entry_read;
  logic advance;
  logic [TENANT_AW-1:0] advance_tenant;
  logic [NUM_TENANT-1:0] advance_grant;
  tag_index_t advance_tag;
  logic advance_last;
  logic follow_q;
  logic [TENANT_AW-1:0] follow_tenant_q;
  link_t next_read;
  link_t enqueue_link;
  logic next_landed;
  logic [TENANT_AW-1:0] report_tenant;
  logic report_pause;

  logic data_order_ready;
  logic meta_order_ready;
  logic [ORDER_COUNT_W-1:0] data_order_count;
  logic [ORDER_COUNT_W-1:0] meta_order_count;

  // State of the rings, for a piece whose answer is longer than a ring
  logic [TAG_AW-1:0] data_last_tag;
  logic data_last_open;
  logic data_last_alone;
  logic data_full;
  logic [DMOV_LIST_BYTES_W-1:0] data_last_bytes;
  logic [TAG_AW-1:0] meta_last_tag;
  logic meta_last_open;
  logic meta_last_alone;
  logic meta_full;
  logic [DMOV_LIST_BYTES_W-1:0] meta_last_bytes;
  logic data_stuck;
  logic meta_stuck;
  logic data_clear;
  logic meta_clear;
  logic early;

  // A piece taken early, until its summary comes, with the bytes its next block needs in each ring
  logic pending_active;
  tag_index_t pending_tag;
  dmov_piece_t pending_piece;
  logic [DMOV_LIST_BYTES_W-1:0] pending_need_data;
  logic [DMOV_LIST_BYTES_W-1:0] pending_need_meta;
  logic data_covered;
  logic meta_covered;
  logic stream_covered;
  logic stream_paused;
  logic stream_wait;
  logic late_take;
  logic entry_write;
  tag_index_t entry_write_tag;
  entry_t entry_write_data;

  // Take a piece once its segments are all in, or early once a ring holds nothing but its answer
  // and the answer goes on. Only the oldest piece without a summary can be in that state.
  assign data_stuck = data_full && data_last_open && data_last_alone &&
      (data_last_tag == piece.tag[TAG_AW-1:0]);
  assign meta_stuck = meta_full && meta_last_open && meta_last_alone &&
      (meta_last_tag == piece.tag[TAG_AW-1:0]);
  assign data_clear = data_last_alone && (data_last_tag == piece.tag[TAG_AW-1:0]);
  assign meta_clear = !piece.has_meta ||
      (meta_last_alone && meta_last_tag == piece.tag[TAG_AW-1:0]);
  assign early = !summary_valid && (data_stuck || (piece.has_meta && meta_stuck)) && data_clear &&
      meta_clear;

  assign piece_ready = piece_valid && !pending_active && (summary_valid || early);
  assign late_take = pending_active && summary_valid;
  assign summary_ready = (piece_ready && summary_valid) || late_take;
  assign enqueue = piece_ready;
  assign enqueue_tag = piece.tag[TAG_AW-1:0];
  assign enqueue_tenant = piece.tenant[TENANT_AW-1:0];
  assign enqueue_entry.piece = piece;
  assign enqueue_entry.err = summary_valid && summary_err;
  assign enqueue_entry.status = summary_valid ? summary_status : STATUS_SUCCESS;
  assign enqueue_entry.pending = !summary_valid;
  assign enqueue_entry.late = 1'b0;
  assign enqueue_landed = tag_landed[enqueue_tag] || (land_q && land_tag_q == enqueue_tag);
  assign enqueue_link.tag = enqueue_tag;
  assign enqueue_link.hold = more_than_turn(piece.blocks, piece.lba_4k) || !summary_valid;

  // Rewrite the entry of the piece taken early once its summary comes
  always_comb begin
    entry_write = enqueue || late_take;
    entry_write_tag = enqueue_tag;
    entry_write_data = enqueue_entry;
    if (late_take) begin
      entry_write_tag = pending_tag;
      entry_write_data.piece = pending_piece;
      entry_write_data.err = summary_err;
      entry_write_data.status = summary_status;
      entry_write_data.pending = 1'b0;
      entry_write_data.late = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_active <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      if (enqueue && !summary_valid) begin
        pending_active <= 1'b1;
      end else if (late_take) begin
        pending_active <= 1'b0;
      end
      if (late_take) begin
        late_valid <= 1'b1;
      end else if (enqueue && enqueue_tag == late_tag[TAG_AW-1:0]) begin
        late_valid <= 1'b0;
      end
    end
  end

  // Keep a piece that streams out of the round robin until its next block's segments are in, or
  // until a ring is full, where its block's segments don't fit and it must take them as they come
  assign stream_data_bytes = data_last_bytes;
  assign stream_data_open = data_last_open;
  assign stream_meta_bytes = meta_last_bytes;
  assign stream_meta_open = meta_last_open;
  assign stream_full = data_full || meta_full;
  assign data_covered = dmov_list_covers(data_last_bytes, pending_need_data, data_last_open);
  assign meta_covered = !pending_piece.has_meta || dmov_list_covers(
      meta_last_bytes, pending_need_meta, meta_last_open
  );
  assign stream_covered = data_covered && meta_covered;

  // A turn of the piece taken early ended before a block whose segments are not in
  assign stream_paused = report_pause && report_tenant == pending_piece.tenant[TENANT_AW-1:0] &&
      list_head[report_tenant] == pending_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_wait <= 1'b0;
    end else if (stream_paused) begin
      stream_wait <= pending_active;
    end else begin
      stream_wait <= pending_active && !stream_covered && !stream_full;
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue && !summary_valid) begin
      pending_tag <= enqueue_tag;
      pending_piece <= piece;
      pending_need_data <= '0;
      pending_need_meta <= '0;
    end else if (stream_paused) begin
      pending_need_data <= turn_need_data;
      pending_need_meta <= turn_need_meta;
    end
    if (late_take) begin
      late_tag    <= pending_piece.tag;
      late_err    <= summary_err;
      late_status <= summary_status;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .clk(clk),
      .write_en(entry_write),
      .write_addr(entry_write_tag),
      .write_data(entry_write_data),
      .read_en(pop),
      .read_addr(pop_tag),
      .read_data(entry_read)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(link_t))
  ) u_links (
      .clk(clk),
      .write_en(enqueue && list_valid[enqueue_tenant]),
      .write_addr(list_tail[enqueue_tenant]),
      .write_data(enqueue_link),
      .read_en(advance),
      .read_addr(advance_tag),
      .read_data(next_read)
  );

  // Mark first blocks as they land, and clear the mark when the tag is granted again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_q <= 1'b0;
      tag_landed <= '0;
    end else begin
      land_q <= land_valid;
      for (int tag = 0; tag < CFG.num_tag; tag++) begin
        if (grant_valid && grant_tag == TAG_AW'(tag)) begin
          tag_landed[tag] <= 1'b0;
        end else if (land_q && land_tag_q == TAG_AW'(tag)) begin
          tag_landed[tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) begin
      land_tag_q <= land_tag;
    end
  end

  // Serve tenants whose oldest piece has landed, one turn each in round robin. A turn report takes
  // the link RAM's read port, so no pick is made in its cycle.
  // The whole tenant of a waiting stream sits out, so the mask reads only registers
  logic [NUM_TENANT-1:0] stream_mask;

  always_comb begin
    stream_mask = '0;
    stream_mask[pending_piece.tenant[TENANT_AW-1:0]] = stream_wait;
  end

  assign eligible = list_valid & list_landed & ~list_pending & ~list_busy & ~stream_mask;
  assign others_waiting = (eligible != '0) || pop_q || out_valid;
  assign pop_room = !pop_q && !turn_valid && (!out_valid || out_ready) &&
      (data_order_count < ORDER_COUNT_W'(ORDER_DEPTH)) &&
      (meta_order_count < ORDER_COUNT_W'(ORDER_DEPTH));

  fxn_lib_rr_arb #(
      .N(NUM_TENANT)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .advance(pop_room),
      .grant(pick_grant),
      .grant_index(pick_tenant),
      .grant_valid(pick_valid)
  );

  assign pop = pick_valid && pop_room;

  // Select the picked list's head, progress and hold with the one-hot grant
  always_comb begin
    pop_tag = '0;
    pop_hold = 1'b0;
    pop_stopped = 1'b0;
    pop_start = '0;
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      pop_tag = pop_tag | (pick_grant[tenant] ? list_head[tenant] : '0);
      pop_hold = pop_hold | (pick_grant[tenant] && head_hold[tenant]);
      pop_stopped = pop_stopped | (pick_grant[tenant] && head_stopped[tenant]);
      pop_start = pop_start | (pick_grant[tenant] ? head_progress[tenant] : '0);
    end
  end

  // Take a piece off its list at the pick of its last turn, or when a held piece finishes
  assign report_tenant = turn_tenant[TENANT_AW-1:0];
  assign report_pause = turn_valid && !turn_finished;
  assign advance = (pop && !pop_hold) || (turn_valid && turn_finished);
  assign advance_tenant = pop ? pick_tenant : report_tenant;

  always_comb begin
    advance_tag = '0;
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      advance_grant[tenant] = (pop && pick_grant[tenant] && !head_hold[tenant]) ||
          (turn_valid && turn_finished && report_tenant == TENANT_AW'(tenant));
      advance_tag = advance_tag | (advance_grant[tenant] ? list_head[tenant] : '0);
    end
  end

  // A registered bit per list tells that its head is its tail, to keep a compare off the pick path
  assign advance_last = (advance_grant & list_single) != '0;
  assign next_landed  = tag_landed[next_read.tag] || (land_q && land_tag_q == next_read.tag);

  // Update each list for an enqueue, a pick, a turn report and the head read after an advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= '0;
      list_pending <= '0;
      list_landed <= '0;
      list_busy <= '0;
      pop_q <= 1'b0;
      follow_q <= 1'b0;
    end else begin
      pop_q <= pop;
      follow_q <= advance && !advance_last;
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        if (land_q && list_valid[tenant] && !list_pending[tenant] &&
            list_head[tenant] == land_tag_q) begin
          list_landed[tenant] <= 1'b1;
        end
        if (pop && pick_grant[tenant] && head_hold[tenant]) begin
          list_busy[tenant] <= 1'b1;
        end
        if (report_pause && report_tenant == TENANT_AW'(tenant)) begin
          list_busy[tenant] <= 1'b0;
        end
        if (advance_grant[tenant]) begin
          list_busy[tenant]   <= 1'b0;
          list_landed[tenant] <= 1'b0;
          if (list_single[tenant]) begin
            list_valid[tenant] <= 1'b0;
          end else begin
            list_pending[tenant] <= 1'b1;
          end
        end
        if (follow_q && follow_tenant_q == TENANT_AW'(tenant)) begin
          list_pending[tenant] <= 1'b0;
          list_landed[tenant]  <= next_landed;
        end
        if (enqueue && enqueue_tenant == TENANT_AW'(tenant) &&
            (!list_valid[tenant] || (advance_grant[tenant] && list_single[tenant]))) begin
          list_valid[tenant]  <= 1'b1;
          list_landed[tenant] <= enqueue_landed;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      if (report_pause && report_tenant == TENANT_AW'(tenant)) begin
        head_progress[tenant] <= turn_next_block;
        head_hold[tenant] <= turn_hold_next;
        head_stopped[tenant] <= turn_stopped;
      end
      if (follow_q && follow_tenant_q == TENANT_AW'(tenant)) begin
        list_head[tenant] <= next_read.tag;
        list_single[tenant] <= (next_read.tag == list_tail[tenant]);
        head_hold[tenant] <= next_read.hold;
        head_stopped[tenant] <= 1'b0;
        head_progress[tenant] <= '0;
      end
      if (enqueue && enqueue_tenant == TENANT_AW'(tenant)) begin
        list_tail[tenant]   <= enqueue_tag;
        list_single[tenant] <= 1'b0;
        if (!list_valid[tenant] || (advance_grant[tenant] && list_single[tenant])) begin
          list_head[tenant] <= enqueue_tag;
          list_single[tenant] <= 1'b1;
          head_hold[tenant] <= enqueue_link.hold;
          head_stopped[tenant] <= 1'b0;
          head_progress[tenant] <= '0;
        end
      end
    end
    if (pop) begin
      pop_tenant_q <= pick_tenant;
      pop_hold_q <= pop_hold;
      pop_stopped_q <= pop_stopped;
      pop_start_q <= pop_start;
    end
    if (advance) begin
      follow_tenant_q <= advance_tenant;
    end
  end

  // Hand the piece to host-out and its answers to the segment rings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (pop_q) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_q) begin
      out_piece       <= entry_read.piece;
      out_err         <= entry_read.err;
      out_status      <= entry_read.status;
      out_start_block <= pop_start_q;
      out_hold        <= pop_hold_q;
      out_pending     <= entry_read.pending;
      out_late        <= entry_read.late;
      out_stopped     <= pop_stopped_q;
    end
  end

  fxn_dmov_sring #(
      .DEPTH(SEG_DEPTH),
      .NUM_TAG(CFG.num_tag),
      .NUM_TENANT(NUM_TENANT),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_data_ring (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_seg_valid),
      .in_ready(data_seg_ready),
      .in_seg(data_seg),
      .order_valid(pop_q),
      .order_ready(data_order_ready),
      .order_tag(entry_read.piece.tag[TAG_AW-1:0]),
      .order_tenant(pop_tenant_q),
      .order_resume(pop_start_q != '0),
      .order_count(data_order_count),
      .out_valid(out_data_seg_valid),
      .out_ready(out_data_seg_ready),
      .out_seg(out_data_seg),
      .turn_end_valid(data_turn_end_valid),
      .turn_end_pause(data_turn_end_pause),
      .rest_valid(data_rest_valid),
      .rest_seg(data_rest_seg),
      .last_tag(data_last_tag),
      .last_open(data_last_open),
      .last_alone(data_last_alone),
      .ring_full(data_full),
      .last_bytes(data_last_bytes)
  );

  fxn_dmov_sring #(
      .DEPTH(SEG_DEPTH),
      .NUM_TAG(CFG.num_tag),
      .NUM_TENANT(NUM_TENANT),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_meta_ring (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(meta_seg_valid),
      .in_ready(meta_seg_ready),
      .in_seg(meta_seg),
      .order_valid(pop_q && entry_read.piece.has_meta),
      .order_ready(meta_order_ready),
      .order_tag(entry_read.piece.tag[TAG_AW-1:0]),
      .order_tenant(pop_tenant_q),
      .order_resume(pop_start_q != '0),
      .order_count(meta_order_count),
      .out_valid(out_meta_seg_valid),
      .out_ready(out_meta_seg_ready),
      .out_seg(out_meta_seg),
      .turn_end_valid(meta_turn_end_valid),
      .turn_end_pause(meta_turn_end_pause),
      .rest_valid(meta_rest_valid),
      .rest_seg(meta_rest_seg),
      .last_tag(meta_last_tag),
      .last_open(meta_last_open),
      .last_alone(meta_last_alone),
      .ring_full(meta_full),
      .last_bytes(meta_last_bytes)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_q |-> data_order_ready && meta_order_ready)
  else $error("fxn_dmov_hsched: answer order queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> !out_valid || out_ready)
  else $error("fxn_dmov_hsched: piece handed over a full output");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_piece
  ))
  else $error("fxn_dmov_hsched: piece changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !$isunknown(pop_tag))
  else $error("fxn_dmov_hsched: unknown head tag");
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue && list_valid[enqueue_tenant] |-> list_tail[enqueue_tenant] != enqueue_tag)
  else $error("fxn_dmov_hsched: tag queued twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_q |-> entry_read.piece.tenant[TENANT_AW-1:0] == pop_tenant_q)
  else $error("fxn_dmov_hsched: piece served from another tenant's list");
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> !pop)
  else $error("fxn_dmov_hsched: two pops in a row");
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_valid |-> list_valid[report_tenant] && list_busy[report_tenant])
  else $error("fxn_dmov_hsched: turn reported for a tenant with no turn out");
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> advance_last == (advance_tag == list_tail[advance_tenant]))
  else $error("fxn_dmov_hsched: single-piece mark out of step with the list");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !list_busy[pick_tenant])
  else $error("fxn_dmov_hsched: pick while the tenant's turn is out");
  assert property (@(posedge clk) disable iff (!rst_n) enqueue |-> !late_take)
  else $error("fxn_dmov_hsched: piece taken while a summary comes late");
  assert property (@(posedge clk) disable iff (!rst_n) !pending_active &&
      ((data_full && data_last_open && data_last_alone) ||
       (meta_full && meta_last_open && meta_last_alone)) |-> piece_valid)
  else $error("fxn_dmov_hsched: ring held by an answer whose piece is not waiting");
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid && early |-> piece.op == POP_READ)
  else $error("fxn_dmov_hsched: piece other than a read taken early");
`endif

endmodule
