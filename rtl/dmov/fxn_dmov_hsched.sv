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
    input  logic                     clk,
    input  logic                     rst_n,
    // Read pieces and their segment summaries, in grant order
    input  logic                     piece_valid,
    output logic                     piece_ready,
    input  dmov_piece_t              piece,
    input  logic                     summary_valid,
    output logic                     summary_ready,
    input  logic                     summary_err,
    input  status_t                  summary_status,
    // Host segments of read pieces, in grant order
    input  logic                     data_seg_valid,
    output logic                     data_seg_ready,
    input  seg_t                     data_seg,
    input  logic                     meta_seg_valid,
    output logic                     meta_seg_ready,
    input  seg_t                     meta_seg,
    // Media reads granted, and the first block of each as it lands
    input  logic                     grant_valid,
    input  logic        [TAG_AW-1:0] grant_tag,
    input  logic                     land_valid,
    input  logic        [TAG_AW-1:0] land_tag,
    // Pieces in service order
    output logic                     out_valid,
    input  logic                     out_ready,
    output dmov_piece_t              out_piece,
    output logic                     out_err,
    output status_t                  out_status,
    output logic        [NBLK_W-1:0] out_start_block,
    output logic                     out_hold,
    output logic                     others_waiting,
    // Ends of held turns from host-out
    input  logic                     turn_valid,
    input  tenant_t                  turn_tenant,
    input  logic                     turn_finished,
    input  logic        [NBLK_W-1:0] turn_next_block,
    input  logic                     turn_hold_next,
    // Segments in service order
    output logic                     out_data_seg_valid,
    input  logic                     out_data_seg_ready,
    output seg_t                     out_data_seg,
    output logic                     out_meta_seg_valid,
    input  logic                     out_meta_seg_ready,
    output seg_t                     out_meta_seg,
    // Turn ends of the data and metadata builders
    input  logic                     data_turn_end_valid,
    input  logic                     data_turn_end_pause,
    input  logic                     data_rest_valid,
    input  seg_t                     data_rest_seg,
    input  logic                     meta_turn_end_valid,
    input  logic                     meta_turn_end_pause,
    input  logic                     meta_rest_valid,
    input  seg_t                     meta_rest_seg
);

  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam int unsigned TENANT_AW = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1;
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    dmov_piece_t piece;
    logic err;
    status_t status;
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
  logic [NBLK_W-1:0] pop_start;
  logic pop_q;
  logic pop_hold_q;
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

  // Take each piece once its segments are all in
  assign piece_ready = piece_valid && summary_valid;
  assign summary_ready = piece_ready;
  assign enqueue = piece_ready;
  assign enqueue_tag = piece.tag[TAG_AW-1:0];
  assign enqueue_tenant = piece.tenant[TENANT_AW-1:0];
  assign enqueue_entry.piece = piece;
  assign enqueue_entry.err = summary_err;
  assign enqueue_entry.status = summary_status;
  assign enqueue_landed = tag_landed[enqueue_tag] || (land_q && land_tag_q == enqueue_tag);
  assign enqueue_link.tag = enqueue_tag;
  assign enqueue_link.hold = more_than_turn(piece.blocks, piece.lba_4k);

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .clk(clk),
      .write_en(enqueue),
      .write_addr(enqueue_tag),
      .write_data(enqueue_entry),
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
  assign eligible = list_valid & list_landed & ~list_pending & ~list_busy;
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
    pop_tag   = '0;
    pop_hold  = 1'b0;
    pop_start = '0;
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      pop_tag   = pop_tag | (pick_grant[tenant] ? list_head[tenant] : '0);
      pop_hold  = pop_hold | (pick_grant[tenant] && head_hold[tenant]);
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
  assign next_landed = tag_landed[next_read.tag] || (land_q && land_tag_q == next_read.tag);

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
      end
      if (follow_q && follow_tenant_q == TENANT_AW'(tenant)) begin
        list_head[tenant] <= next_read.tag;
        list_single[tenant] <= (next_read.tag == list_tail[tenant]);
        head_hold[tenant] <= next_read.hold;
        head_progress[tenant] <= '0;
      end
      if (enqueue && enqueue_tenant == TENANT_AW'(tenant)) begin
        list_tail[tenant] <= enqueue_tag;
        list_single[tenant] <= 1'b0;
        if (!list_valid[tenant] || (advance_grant[tenant] && list_single[tenant])) begin
          list_head[tenant] <= enqueue_tag;
          list_single[tenant] <= 1'b1;
          head_hold[tenant] <= enqueue_link.hold;
          head_progress[tenant] <= '0;
        end
      end
    end
    if (pop) begin
      pop_tenant_q <= pick_tenant;
      pop_hold_q   <= pop_hold;
      pop_start_q  <= pop_start;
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
      .rest_seg(data_rest_seg)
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
      .rest_seg(meta_rest_seg)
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
`endif

endmodule
