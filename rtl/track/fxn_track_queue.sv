// Tracker namespace queues

module fxn_track_queue
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_NS   = 32,
    parameter int unsigned NUM_SLOT = 512,
    parameter int unsigned NUM_QP   = 129
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  ns_cfg_t                ns_cfg           [NUM_NS],
    // Context broadcast
    input  logic                   ctx_write_valid,
    input  slot_t                  ctx_write_slot,
    input  trk_ctx_t               ctx_write,
    // Admitted commands
    input  logic                   enq_valid,
    input  slot_t                  enq_slot,
    input  slot_t                  enq_second_slot,
    input  ns_t                    enq_ns,
    input  qid_t                   enq_sqid,
    // SQs being deleted, and the scrub that takes their waiting commands out
    input  logic      [NUM_QP-1:0] sq_deleting,
    output logic                   scrub_hold,
    output logic                   scrub_abort_valid,
    input  logic                   scrub_abort_ready,
    output slot_t                  scrub_abort_slot,
    // Splitter side
    input  logic      [NUM_NS-1:0] active,
    output logic                   load_valid,
    output ns_t                    load_ns,
    output trk_load_t              load,
    output logic      [NUM_NS-1:0] load_flush_mask
);

  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned COUNT_W = $clog2(NUM_SLOT + 1);
  localparam int unsigned QP_SPAN = 2 ** QID_W;

  typedef enum logic [2:0] {
    SCRUB_IDLE,
    SCRUB_START,
    SCRUB_POP,
    SCRUB_READ,
    SCRUB_DECIDE
  } scrub_state_e;

  logic [SLOT_IDX_W-1:0] head[NUM_NS];
  logic [SLOT_IDX_W-1:0] tail[NUM_NS];
  logic [COUNT_W-1:0] count[NUM_NS];
  logic [NUM_NS-1:0] head_pending;
  logic [NUM_NS-1:0] loading;
  logic [NUM_NS-1:0] eligible;
  logic [NUM_NS-1:0] pick_grant;
  logic [NS_IDX_W-1:0] pick_ns;
  logic pick_valid;
  logic [SLOT_IDX_W-1:0] pick_slot;
  logic [NS_IDX_W-1:0] enq_index;
  logic [SLOT_IDX_W-1:0] enq_addr;
  logic [SLOT_IDX_W-1:0] next_data;
  logic ram_read;
  logic [SLOT_IDX_W-1:0] ram_read_addr;
  logic link_write;
  logic [SLOT_IDX_W-1:0] link_addr;
  logic [SLOT_IDX_W-1:0] link_data;
  logic push_valid;
  logic [NS_IDX_W-1:0] push_index;
  logic [SLOT_IDX_W-1:0] push_addr;

  // Scrub of waiting commands of deleting SQs, one namespace list rotated at a time
  scrub_state_e scrub_state;
  logic [NS_IDX_W-1:0] scrub_ns;
  logic [COUNT_W-1:0] scrub_left;
  logic [SLOT_IDX_W-1:0] scrub_slot;
  logic scrub_drop;
  logic [QP_SPAN-1:0] deleting_span;
  logic [NUM_QP-1:0] deleting_last;
  logic delete_rise;
  logic [NUM_NS-1:0] dirty;
  logic [NUM_NS-1:0] scrub_can;
  logic [NUM_NS-1:0] scrub_first;
  logic [NS_IDX_W-1:0] scrub_pick;
  logic scrub_go;
  logic scrub_pop;
  logic scrub_unlink;
  logic scrub_append;
  logic scrub_step_done;
  trk_ctx_t ctx_data;
  slot_t second_data;

  logic first_valid;
  logic [NS_IDX_W-1:0] first_ns;
  logic [SLOT_IDX_W-1:0] first_slot;
  logic first_head_update;

  logic second_valid;
  logic [NS_IDX_W-1:0] second_ns;
  slot_t second_slot;
  slot_t second_pair_slot;
  granule_t second_granule;
  logic second_boundary;
  cmd_kind_e second_kind;
  lba_t second_slba;
  tenant_t second_tenant;
  logic second_fua;
  logic second_deac;
  logic second_lr;
  qid_t second_sqid;
  logic [4:0] second_granule_shift;
  logic second_lba_4k;
  blkcnt_t second_blocks;
  logic [31:0] second_offset;
  logic second_one_piece;
  logic [NUM_NS-1:0] second_mask;

  logic [31:0] granule_size;
  logic [31:0] edge_distance;
  blkcnt_t cap;
  logic [4:0] first_shift;
  logic [15:0] first_nabo;
  logic [15:0] first_awun;
  logic first_boundary;
  logic first_4k;
  logic [31:0] first_offset;
  logic first_caw;
  logic within_granule;
  logic [GRANULE_W:0] first_from_nabo;
  granule_t first_granule;
  logic [31:0] edge_blocks;
  logic spans;
  logic second_space;

  assign enq_index = NS_IDX_W'(enq_ns);
  assign enq_addr  = SLOT_IDX_W'(enq_slot);

  // Keep context per slot
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH($bits(trk_ctx_t))
  ) u_ctx (
      .clk(clk),
      .write_en(ctx_write_valid),
      .write_addr(SLOT_IDX_W'(ctx_write_slot)),
      .write_data(ctx_write),
      .read_en(ram_read),
      .read_addr(ram_read_addr),
      .read_data(ctx_data)
  );

  // Keep the Write slot of a fused pair
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(SLOT_W)
  ) u_pair (
      .clk(clk),
      .write_en(enq_valid),
      .write_addr(enq_addr),
      .write_data(enq_second_slot),
      .read_en(ram_read),
      .read_addr(ram_read_addr),
      .read_data(second_data)
  );

  // Link commands of one namespace
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(SLOT_IDX_W)
  ) u_next (
      .clk(clk),
      .write_en(link_write),
      .write_addr(link_addr),
      .write_data(link_data),
      .read_en(ram_read),
      .read_addr(ram_read_addr),
      .read_data(next_data)
  );

  // Share the RAM reads and the link write with the scrub, which holds new commands back while it
  // runs and takes the read port only in its pop cycle
  assign scrub_pop = (scrub_state == SCRUB_POP);
  assign ram_read = pick_valid || scrub_pop;
  assign ram_read_addr = scrub_pop ? head[scrub_ns] : pick_slot;
  assign push_valid = enq_valid || scrub_append;
  assign push_index = scrub_append ? scrub_ns : enq_index;
  assign push_addr = scrub_append ? scrub_slot : enq_addr;
  assign link_write = push_valid && (count[push_index] != '0);
  assign link_addr = tail[push_index];
  assign link_data = push_addr;

  // Pick a namespace whose splitter entry is free
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      eligible[n] = (count[n] != '0) && !active[n] && !loading[n] && !head_pending[n] && !scrub_pop
          && !((scrub_state != SCRUB_IDLE) && (scrub_ns == NS_IDX_W'(n)));
    end
  end

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .advance(1'b1),
      .grant(pick_grant),
      .grant_index(pick_ns),
      .grant_valid(pick_valid)
  );

  assign pick_slot = head[pick_ns];

  // Update list heads, tails and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        head[n]  <= '0;
        tail[n]  <= '0;
        count[n] <= '0;
      end
      head_pending <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (first_valid && first_head_update && (first_ns == NS_IDX_W'(n))) begin
          head[n] <= next_data;
          head_pending[n] <= 1'b0;
        end
        if (push_valid && (push_index == NS_IDX_W'(n))) begin
          tail[n] <= push_addr;
        end
        if (push_valid && (push_index == NS_IDX_W'(n))
            && ((count[n] == '0) || ((count[n] == COUNT_W'(1)) && pick_grant[n]))) begin
          head[n] <= push_addr;
        end
        if (pick_grant[n] && (count[n] != COUNT_W'(1))) begin
          head_pending[n] <= 1'b1;
        end
        if (push_valid && (push_index == NS_IDX_W'(n)) && !pick_grant[n]) begin
          count[n] <= count[n] + 1'b1;
        end else if (pick_grant[n] && !(push_valid && (push_index == NS_IDX_W'(n)))) begin
          count[n] <= count[n] - 1'b1;
        end
        // Pop the scrubbed head, which no push or pick of this namespace can meet
        if (scrub_unlink && (scrub_ns == NS_IDX_W'(n))) begin
          head[n]  <= next_data;
          count[n] <= count[n] - 1'b1;
        end
      end
    end
  end

  // Mark namespaces to scrub when an SQ starts deleting, and when a command of a deleting SQ
  // enters a queue after that
  assign deleting_span = QP_SPAN'(sq_deleting);
  assign delete_rise   = (sq_deleting & ~deleting_last) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deleting_last <= '0;
      dirty <= '0;
    end else begin
      deleting_last <= sq_deleting;
      for (int n = 0; n < NUM_NS; n++) begin
        if (delete_rise && (count[n] != '0)) begin
          dirty[n] <= 1'b1;
        end else if (scrub_go && (scrub_pick == NS_IDX_W'(n))) begin
          dirty[n] <= 1'b0;
        end
        if (enq_valid && (enq_index == NS_IDX_W'(n)) && deleting_span[enq_sqid]) begin
          dirty[n] <= 1'b1;
        end
      end
    end
  end

  // Start on a marked namespace with no pick in flight, lowest first
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      scrub_can[n] = dirty[n] && !loading[n] && !head_pending[n] && !pick_grant[n];
    end
  end

  assign scrub_first = scrub_can & (~scrub_can + 1'b1);

  always_comb begin
    scrub_pick = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (scrub_first[n]) begin
        scrub_pick = NS_IDX_W'(n);
      end
    end
  end

  assign scrub_go = (scrub_state == SCRUB_IDLE) && (scrub_can != '0);
  assign scrub_hold = (scrub_state != SCRUB_IDLE);

  // Pop each waiting command once, abort it if its SQ is deleting, else append it again
  assign scrub_unlink = (scrub_state == SCRUB_READ);
  assign scrub_abort_valid = (scrub_state == SCRUB_DECIDE) && scrub_drop;
  assign scrub_abort_slot = SLOT_W'(scrub_slot);
  assign scrub_append = (scrub_state == SCRUB_DECIDE) && !scrub_drop;
  assign scrub_step_done = scrub_append || (scrub_abort_valid && scrub_abort_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state <= SCRUB_IDLE;
      scrub_ns <= '0;
      scrub_left <= '0;
      scrub_slot <= '0;
      scrub_drop <= 1'b0;
    end else begin
      case (scrub_state)
        SCRUB_IDLE: begin
          if (scrub_go) begin
            scrub_ns <= scrub_pick;
            scrub_state <= SCRUB_START;
          end
        end
        SCRUB_START: begin
          scrub_left  <= count[scrub_ns];
          scrub_state <= (count[scrub_ns] == '0) ? SCRUB_IDLE : SCRUB_POP;
        end
        SCRUB_POP: begin
          scrub_slot  <= head[scrub_ns];
          scrub_state <= SCRUB_READ;
        end
        SCRUB_READ: begin
          scrub_drop  <= deleting_span[ctx_data.sqid];
          scrub_left  <= scrub_left - 1'b1;
          scrub_state <= SCRUB_DECIDE;
        end
        SCRUB_DECIDE: begin
          if (scrub_step_done) begin
            scrub_state <= (scrub_left == '0) ? SCRUB_IDLE : SCRUB_POP;
          end
        end
        default: scrub_state <= SCRUB_IDLE;
      endcase
    end
  end

  // Stage one, context and next pointer read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first_ns <= '0;
      first_slot <= '0;
      first_head_update <= 1'b0;
      loading <= '0;
    end else begin
      first_valid <= pick_valid;
      first_ns <= pick_ns;
      first_slot <= pick_slot;
      first_head_update <= pick_valid && (count[pick_ns] != COUNT_W'(1));
      for (int n = 0; n < NUM_NS; n++) begin
        if (pick_grant[n]) begin
          loading[n] <= 1'b1;
        end else if (second_valid && (second_ns == NS_IDX_W'(n))) begin
          loading[n] <= 1'b0;
        end
      end
    end
  end

  // Stage two, granule offset and the one-piece test
  assign first_shift = ns_cfg[first_ns].granule_shift;
  assign first_nabo = ns_cfg[first_ns].nabo;
  assign first_awun = ns_cfg[first_ns].awun;
  assign first_boundary = ns_cfg[first_ns].boundary_en;
  assign first_4k = ns_cfg[first_ns].lba_4k;
  assign first_offset = (ctx_data.slba[31:0] - 32'(first_nabo)) & ((32'h1 << first_shift) - 32'h1);
  assign cap = first_4k ? CAP_4K : CAP_512;
  assign first_caw = (ctx_data.kind == KIND_CAW);
  assign within_granule = (first_shift >= 5'(NLB_W)) || ((ctx_data.nlb >> first_shift) == '0);
  // Count granules from NABO with a signed shift, so blocks below NABO fall in granule -1
  assign first_from_nabo = {1'b0, ctx_data.slba[GRANULE_W-1:0]} - (GRANULE_W + 1)'(first_nabo);
  assign first_granule = GRANULE_W'($signed(first_from_nabo) >>> first_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
    end else begin
      second_valid <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) begin
      second_ns <= first_ns;
      second_slot <= SLOT_W'(first_slot);
      second_pair_slot <= second_data;
      second_granule <= first_granule;
      second_boundary <= first_boundary;
      second_kind <= ctx_data.kind;
      second_slba <= ctx_data.slba;
      second_tenant <= ctx_data.tenant;
      second_fua <= ctx_data.fua;
      second_deac <= ctx_data.deac;
      second_lr <= ctx_data.lr;
      second_sqid <= ctx_data.sqid;
      second_granule_shift <= first_shift;
      second_lba_4k <= first_4k;
      second_blocks <= BLKCNT_W'(ctx_data.nlb) + 1'b1;
      second_offset <= first_offset;
      // A Copy keeps its list length in NLB, so its destination is never taken as one piece
      second_one_piece <= first_caw || ((ctx_data.kind != KIND_COPY) && !first_boundary &&
          (ctx_data.nlb <= first_awun)
          && ((BLKCNT_W'(ctx_data.nlb) + 1'b1) <= cap) && within_granule);
      for (int n = 0; n < NUM_NS; n++) begin
        second_mask[n] <= ns_cfg[n].valid && (ns_cfg[n].tenant == ctx_data.tenant);
      end
    end
  end

  // Stage three, blocks to the first edge
  assign granule_size = 32'h1 << second_granule_shift;
  assign edge_distance = granule_size - second_offset;
  assign edge_blocks = 32'(second_blocks);
  assign spans = (edge_blocks > edge_distance);

  // Barrier commands are one piece of zero bytes that belongs to neither class
  assign second_space = kind_is_space(second_kind);

  assign load_valid = second_valid;
  assign load_ns = ns_t'(second_ns);
  assign load_flush_mask = second_mask;

  always_comb begin
    load.slot = second_slot;
    load.second_slot = second_pair_slot;
    load.kind = second_kind;
    load.slba = second_slba;
    load.blocks = second_blocks;
    if (second_one_piece || second_space || (edge_distance > 32'(EDGE_FAR))) begin
      load.to_edge = EDGE_FAR;
    end else begin
      load.to_edge = EDGE_W'(edge_distance);
    end
    load.granule_shift = second_granule_shift;
    load.lba_4k = second_lba_4k;
    load.tenant = second_tenant;
    load.fua = second_fua;
    load.deac = second_deac;
    load.lr = second_lr;
    load.sqid = second_sqid;
    load.granule = second_granule;
    load.spans = second_one_piece && spans && !second_space;
    load.atomic = second_one_piece && spans && !second_boundary
        && ((second_kind == KIND_WRITE) || (second_kind == KIND_CAW)
        || (second_kind == KIND_ZEROES_PI));
    // A Copy reads its sources one granule at a time, so it always counts as multi-piece
    load.multi = (second_kind == KIND_COPY) || (!second_one_piece && !second_space
        && (spans || (second_blocks > (second_lba_4k ? CAP_4K : CAP_512))));
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) scrub_hold |-> !enq_valid)
  else $error("fxn_track_queue: command queued during a scrub");
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_hold |-> !pick_grant[scrub_ns] && !loading[scrub_ns])
  else $error("fxn_track_queue: namespace picked while it is scrubbed");
  assert property (@(posedge clk) disable iff (!rst_n) scrub_unlink |-> count[scrub_ns] != '0)
  else $error("fxn_track_queue: scrub popped an empty namespace");
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_abort_valid && !scrub_abort_ready |=> scrub_abort_valid && $stable(
      scrub_abort_slot
  ))
  else $error("fxn_track_queue: scrub abort changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> 32'(enq_ns) < NUM_NS)
  else $error("fxn_track_queue: namespace out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> count[enq_index] != COUNT_W'(NUM_SLOT))
  else $error("fxn_track_queue: namespace queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant))
  else $error("fxn_track_queue: two namespaces picked");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> loading[second_ns])
  else $error("fxn_track_queue: load without a pick");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (load.kind == KIND_FLUSH_ALL) |-> second_ns == '0)
  else $error("fxn_track_queue: flush of all namespaces outside queue 0");
`endif

endmodule
