// PRP walker page iterator

module fxn_walk_iter
  import fxn_pkg::*;
#(
    parameter type PLAN_T = logic,
    parameter type OP_T = logic,
    parameter int unsigned RING_N = 8,
    parameter int unsigned PAGE_W = 21
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // New command in a slot
    input  logic                       ctx_valid,
    input  slot_t                      ctx_slot,
    // Prepared request
    input  logic                       plan_valid,
    output logic                       plan_ready,
    input  PLAN_T                      plan,
    // Work items
    output logic                       op_valid,
    input  logic                       op_ready,
    output OP_T                        op,
    // List read IDs
    input  logic                       ring_full,
    input  logic  [$clog2(RING_N)-1:0] ring_alloc_id,
    output logic                       ring_alloc,
    output logic                       ar_valid,
    input  logic                       ar_ready,
    output addr_t                      ar_addr,
    // Returned list beats
    input  logic  [        RING_N-1:0] beat_valid,
    input  logic  [        RING_N-1:0] beat_err,
    input  addr_t                      beat_chain       [RING_N],
    // Chained list page reached
    output logic                       cache_valid,
    output slot_t                      cache_slot,
    output logic  [       ADDR_W-13:0] cache_base,
    output logic  [        PAGE_W-1:0] cache_first_entry
);

  localparam int unsigned RING_W = $clog2(RING_N);
  localparam int unsigned PAGE_HI_W = ADDR_W - 12;
  localparam int unsigned LIST_SLOTS = HOST_PAGE_BYTES / 8;
  localparam logic [5:0] CHAIN_BEAT = 6'h3F;
  localparam logic [2:0] CHAIN_ENTRY = 3'h7;

  localparam status_t STATUS_PRP_OFFSET = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_PRP_OFFSET
  };
  localparam status_t STATUS_XFER_ERROR = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_DATA_XFER_ERROR
  };

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PAGE_HI_W-1:0] page_hi_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PAGE,
    ST_HOP_WAIT,
    ST_HOP_NEXT
  } state_e;

  state_e state;

  // Request being walked
  tag_t rq_tag;
  slot_t rq_slot;
  logic rq_meta;
  logic rq_first_op;
  logic rq_first_page;
  logic rq_at_page0;
  page_t rq_pages_left;
  logic [11:0] rq_first_offset;
  logic [SEG_LEN_W-1:0] rq_first_length;
  logic [SEG_LEN_W-1:0] rq_last_length;
  page_hi_t rq_meta_page;
  page_hi_t rq_prp1_page;
  logic rq_page_mode;
  logic rq_list_mode;
  logic rq_prp2_page_bad;
  logic rq_prp2_list_bad;
  page_hi_t rq_prp2_page;

  // Current list page
  page_hi_t list_base;
  logic [8:0] list_slot;
  page_t list_distance;
  page_t list_cap;
  page_t list_remaining;
  page_t list_first_entry;
  logic list_chained;
  logic [5:0] list_end_beat;
  logic open_valid;
  logic open_shared;
  slot_t open_slot;
  page_hi_t open_base;
  logic [5:0] open_beat;
  logic [RING_W-1:0] open_id;
  logic open_match;
  logic pre_valid;
  logic [RING_W-1:0] pre_id;
  logic [RING_W-1:0] hop_id;

  // Current page
  logic last_page;
  logic [SEG_LEN_W-1:0] cur_length;
  logic [11:0] cur_offset;
  logic [5:0] entry_beat;

  assign last_page  = (rq_pages_left == page_t'(1));
  assign cur_offset = rq_first_page ? rq_first_offset : '0;
  assign entry_beat = list_slot[8:3];

  always_comb begin
    if (rq_first_page) begin
      cur_length = rq_first_length;
    end else if (last_page) begin
      cur_length = rq_last_length;
    end else begin
      cur_length = SEG_LEN_W'(HOST_PAGE_BYTES);
    end
  end

  // Build the work item for the current page
  typedef enum logic [2:0] {
    ACT_DIRECT,
    ACT_ENTRY,
    ACT_HOP,
    ACT_ERROR
  } action_e;

  action_e action;
  logic need_alloc;
  logic flush_open;
  logic [RING_W-1:0] use_id;
  addr_t entry_addr;
  logic finish;
  logic pre_want;
  logic pre_take;

  // The open beat serves this request when it holds the same list page of the same command. It
  // stays open past its last entry, because the next pieces often read that entry again, and a
  // flush frees it once another beat is needed. The line after it is read early as the spare
  // beat, which a flush of the open beat moves into its place.
  assign open_match = open_valid && open_shared && (open_slot == rq_slot) &&
      (open_base == list_base);
  assign pre_id = open_id + 1'b1;

  always_comb begin
    op = '0;
    op.first = rq_first_op;
    op.tag = rq_tag;
    op.length = cur_length;
    op.last = last_page;
    need_alloc = 1'b0;
    use_id = open_id;
    entry_addr = '0;
    action = ACT_DIRECT;

    if (rq_meta) begin
      op.addr = {rq_meta_page, cur_offset};
    end else if (rq_at_page0) begin
      op.addr = {rq_prp1_page, cur_offset};
    end else if (rq_page_mode && !rq_prp2_page_bad) begin
      op.addr = {rq_prp2_page, cur_offset};
    end else if (rq_page_mode || (rq_list_mode && rq_prp2_list_bad)) begin
      action = ACT_ERROR;
      op.status = STATUS_PRP_OFFSET;
    end else if (rq_list_mode && list_distance < list_cap) begin
      action = ACT_ENTRY;
      need_alloc = !(open_match && open_beat == entry_beat);
      use_id = need_alloc ? ring_alloc_id : open_id;
      entry_addr = {list_base, entry_beat, 6'b0};
      op.addr = {{PAGE_HI_W{1'b0}}, cur_offset};
      op.from_list = 1'b1;
      op.use_beat = 1'b1;
      op.entry = list_slot[2:0];
    end else if (rq_list_mode && list_chained) begin
      action = ACT_HOP;
      need_alloc = !(open_match && open_beat == CHAIN_BEAT);
      use_id = need_alloc ? ring_alloc_id : open_id;
      entry_addr = {list_base, CHAIN_BEAT, 6'b0};
      op.last = 1'b0;
      op.chain_only = 1'b1;
      op.use_beat = 1'b1;
      op.entry = CHAIN_ENTRY;
      op.release_beat = 1'b1;
    end else begin
      action = ACT_ERROR;
      op.status = STATUS_XFER_ERROR;
    end

    // Close a failed request and free any open beat
    if (action == ACT_ERROR) begin
      op.use_beat = open_valid;
      op.release_beat = open_valid;
    end

    op.error   = (action == ACT_ERROR);
    op.ring_id = use_id;

    // Release a beat that another request left open before reading a new one. A failed request
    // frees the open beat ahead of the spare one, because IDs are released in order.
    flush_open = (need_alloc && open_valid) || (action == ACT_ERROR && pre_valid);
    if (flush_open) begin
      op = '0;
      op.use_beat = 1'b1;
      op.release_beat = 1'b1;
      op.release_only = 1'b1;
      op.ring_id = open_id;
    end
  end

  // Read the next line of the open page while an entry of the open line is taken, if this request
  // or the next one of its command will go on. Lines of commands whose pieces interleave would
  // otherwise be read early and dropped, taking read IDs from the lines that are used.
  logic [3:0] line_left;
  logic pre_goes_on;
  assign line_left = 4'd8 - {1'b0, list_slot[2:0]};
  assign pre_goes_on = (rq_pages_left > page_t'(line_left)) || (plan_valid && plan.slot == rq_slot);
  assign pre_want = (state == ST_PAGE) && (action == ACT_ENTRY) && !need_alloc && !pre_valid &&
      (open_beat < list_end_beat) && pre_goes_on;

  assign finish = !flush_open && ((action == ACT_ERROR) || ((action != ACT_HOP) && last_page));
  assign op_valid = (state == ST_PAGE) && (flush_open || !need_alloc || (!ring_full && ar_ready));
  assign ar_valid = (state == ST_PAGE) && !ring_full &&
      ((need_alloc && !flush_open && op_ready) || pre_want);
  assign ar_addr = pre_want ? {open_base, open_beat + 1'b1, 6'b0} : entry_addr;
  assign ring_alloc = ar_valid && ar_ready;
  assign pre_take = pre_want && ring_alloc;
  assign plan_ready = (state == ST_IDLE);

  // Load a request
  page_t load_avail;
  logic load_chained;
  logic [8:0] load_end_slot;
  logic [8:0] hop_end_slot;
  assign load_avail    = page_t'(LIST_SLOTS) - page_t'(plan.list_start);
  assign load_chained  = plan.list_remaining > load_avail;
  assign load_end_slot = plan.list_start + plan.list_remaining[8:0] - 1'b1;
  assign hop_end_slot  = list_remaining[8:0] - 1'b1;

  logic unused_end_entry;
  assign unused_end_entry = ^{load_end_slot[2:0], hop_end_slot[2:0]};

  // Follow a chain pointer
  logic  hop_ready;
  logic  hop_bad;
  addr_t hop_pointer;
  assign hop_pointer = beat_chain[hop_id];
  assign hop_ready = beat_valid[hop_id];
  assign hop_bad = beat_err[hop_id] || (hop_pointer[11:0] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      open_valid <= 1'b0;
      pre_valid <= 1'b0;
      rq_first_op <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (plan_valid) begin
            state <= ST_PAGE;
            rq_first_op <= 1'b1;
          end
        end
        ST_PAGE: begin
          if (op_valid && op_ready && flush_open) begin
            open_valid <= pre_valid;
            pre_valid  <= 1'b0;
          end else if (op_valid && op_ready) begin
            rq_first_op <= 1'b0;
            if (finish) begin
              state <= ST_IDLE;
            end else if (action == ACT_HOP) begin
              state <= ST_HOP_WAIT;
            end
            if (action == ACT_ENTRY) begin
              open_valid <= 1'b1;
            end else if (action == ACT_ERROR) begin
              open_valid <= 1'b0;
            end
          end
          if (pre_take) begin
            pre_valid <= 1'b1;
          end
        end
        ST_HOP_WAIT: begin
          if (hop_ready) begin
            state <= hop_bad ? ST_IDLE : ST_HOP_NEXT;
            open_valid <= 1'b0;
          end
        end
        default: begin
          state <= ST_PAGE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (plan_valid) begin
          rq_tag <= plan.tag;
          rq_slot <= plan.slot;
          rq_meta <= plan.is_meta;
          rq_first_page <= 1'b1;
          rq_at_page0 <= plan.starts_at_page0;
          rq_pages_left <= plan.pages;
          rq_first_offset <= plan.first_offset;
          rq_first_length <= plan.first_length;
          rq_last_length <= plan.last_length;
          rq_meta_page <= plan.meta_page;
          rq_prp1_page <= plan.prp1_page;
          rq_page_mode <= plan.page_mode;
          rq_list_mode <= plan.list_mode;
          rq_prp2_page_bad <= plan.prp2_page_bad;
          rq_prp2_list_bad <= plan.prp2_list_bad;
          rq_prp2_page <= plan.prp2_page;
          list_base <= plan.list_base;
          list_slot <= plan.list_start + plan.list_distance[8:0];
          list_distance <= plan.list_distance;
          list_remaining <= plan.list_remaining;
          list_first_entry <= plan.list_first_entry;
          list_chained <= load_chained;
          list_cap <= load_chained ? load_avail - 1'b1 : plan.list_remaining;
          list_end_beat <= load_chained ? CHAIN_BEAT : load_end_slot[8:3];
        end
      end
      ST_PAGE: begin
        if (op_valid && op_ready && flush_open) begin
          open_beat <= open_beat + 1'b1;
          open_id   <= pre_id;
        end else if (op_valid && op_ready) begin
          if (action == ACT_HOP) begin
            hop_id <= use_id;
          end else begin
            rq_first_page <= 1'b0;
            rq_at_page0   <= 1'b0;
            rq_pages_left <= rq_pages_left - 1'b1;
            rq_meta_page  <= rq_meta_page + 1'b1;
          end
          if (action == ACT_ENTRY) begin
            list_slot <= list_slot + 1'b1;
            list_distance <= list_distance + 1'b1;
            open_beat <= entry_beat;
            open_id <= use_id;
            open_slot <= rq_slot;
            open_base <= list_base;
          end
        end
      end
      ST_HOP_WAIT: begin
        if (hop_ready && !hop_bad) begin
          list_base <= hop_pointer[ADDR_W-1:12];
          list_first_entry <= list_first_entry + list_cap;
          list_distance <= list_distance - list_cap;
          list_remaining <= list_remaining - list_cap;
        end
      end
      default: begin
        list_chained <= list_remaining > page_t'(LIST_SLOTS);
        list_cap <= (list_remaining > page_t'(LIST_SLOTS)) ? page_t'(LIST_SLOTS - 1) :
            list_remaining;
        list_end_beat <= (list_remaining > page_t'(LIST_SLOTS)) ? CHAIN_BEAT : hop_end_slot[8:3];
        list_slot <= list_distance[8:0];
      end
    endcase
  end

  // Stop sharing the open beat once its slot holds a new command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_shared <= 1'b0;
    end else if (state == ST_PAGE && op_valid && op_ready && action == ACT_ENTRY && !flush_open) begin
      open_shared <= 1'b1;
    end else if (ctx_valid && ctx_slot == open_slot) begin
      open_shared <= 1'b0;
    end
  end

  // Remember the chained page for later pieces of the command
  assign cache_valid = (state == ST_HOP_NEXT);
  assign cache_slot = rq_slot;
  assign cache_base = list_base;
  assign cache_first_entry = list_first_entry;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && need_alloc && !flush_open |->
      ar_valid || !op_ready)
  else $error("fxn_walk_iter: list entry without its read");
  assert property (@(posedge clk) disable iff (!rst_n) ring_alloc && !pre_take |-> op_valid && op_ready)
  else $error("fxn_walk_iter: list read without its work item");
  assert property (@(posedge clk) disable iff (!rst_n) pre_take |-> open_valid && ring_alloc_id == pre_id)
  else $error("fxn_walk_iter: early list read out of ID order");
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid |-> open_valid && open_beat < 6'h3F)
  else $error("fxn_walk_iter: spare beat without its open beat");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_HOP_WAIT |-> !pre_valid)
  else $error("fxn_walk_iter: spare beat held across a chain hop");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_PAGE |-> rq_pages_left != '0)
  else $error("fxn_walk_iter: page count ran out");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_HOP_NEXT |-> list_distance < list_remaining)
  else $error("fxn_walk_iter: chained past the last list entry");
`endif

endmodule
