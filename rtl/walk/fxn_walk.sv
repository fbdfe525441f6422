// PRP and SGL walker

// verilog_format: off
module fxn_walk
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type SEG_REQ_T = seg_req_t,
    parameter type SEG_T = seg_t,
    parameter type AR_T = axi_ar_t,
    parameter type R_T = axi_r_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  ns_cfg_t  ns_cfg        [CFG.num_ns],
    // Context broadcast
    input  logic     ctx_valid,
    input  CTX_T     ctx,
    // Segment requests from the data mover
    input  logic     seg_req_valid,
    output logic     seg_req_ready,
    input  SEG_REQ_T seg_req,
    output logic     seg_valid,
    input  logic     seg_ready,
    output SEG_T     seg,
    // List reads, IDs 16 to 23
    output logic     ar_valid,
    input  logic     ar_ready,
    output AR_T      ar,
    input  logic     r_valid,
    output logic     r_ready,
    input  R_T       r
);
// verilog_format: on

  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned RING_N = AXI_ID_PRP_NUM;
  localparam int unsigned SGL_N = AXI_ID_SGL_NUM;
  localparam int unsigned SGL_W = $clog2(SGL_N);
  localparam int unsigned ORDER_DEPTH = 32;
  localparam logic [7:0] OPCODE_READ = 8'h02;
  localparam int unsigned RING_W = $clog2(RING_N);
  localparam int unsigned PAGE_W = BYTES_W - 11;
  localparam int unsigned PAGE_HI_W = ADDR_W - 12;
  localparam int unsigned POS_W = BYTES_W + 1;
  localparam int unsigned OP_DEPTH = 16;

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PAGE_HI_W-1:0] page_hi_t;
  typedef logic [POS_W-1:0] pos_t;

  // Per-slot context word
  typedef struct packed {
    addr_t      prp1;
    addr_t      prp2;
    addr_t      mptr;
    bytes_t     data_bytes;
    logic [1:0] psdt;
    logic       bucket_ok;
  } slot_ctx_t;

  // Request toward the SGL contexts
  typedef struct packed {
    tag_t        tag;
    slot_t       slot;
    logic        is_meta;
    bytes_t      offset;
    bytes_t      length;
    addr_t       sgl1_addr;
    logic [31:0] sgl1_len;
    logic [7:0]  sgl1_id;
    addr_t       mptr;
    logic        bucket_ok;
  } sgl_req_t;

  // Which engine answers each request, in request order
  typedef struct packed {
    logic             sgl;
    logic [SGL_W-1:0] index;
  } order_t;

  // Last chained list page reached by a command
  typedef struct packed {
    logic     valid;
    page_hi_t base;
    page_t    first_entry;
  } list_cache_t;

  // Request ready for the page iterator
  typedef struct packed {
    tag_t                 tag;
    slot_t                slot;
    logic                 is_meta;
    page_t                pages;
    logic [11:0]          first_offset;
    logic [SEG_LEN_W-1:0] first_length;
    logic [SEG_LEN_W-1:0] last_length;
    page_hi_t             meta_page;
    page_hi_t             prp1_page;
    logic                 starts_at_page0;
    logic                 page_mode;
    logic                 list_mode;
    logic                 prp2_page_bad;
    logic                 prp2_list_bad;
    page_hi_t             prp2_page;
    page_hi_t             list_base;
    logic [8:0]           list_start;
    page_t                list_first_entry;
    page_t                list_distance;
    page_t                list_remaining;
  } plan_t;

  // Work item toward the segment emitter
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 from_list;
    logic                 chain_only;
    logic                 error;
    tag_t                 tag;
    addr_t                addr;
    logic [SEG_LEN_W-1:0] length;
    logic [RING_W-1:0]    ring_id;
    logic [2:0]           entry;
    logic                 use_beat;
    logic                 release_beat;
    logic                 release_only;
    status_t              status;
  } op_t;

  // Unused inputs
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{ctx.sqid, ctx.cqid, ctx.cid, ctx.tenant, ctx.fuse,
                      ctx.nsid, ctx.ns, ctx.slba, ctx.nlb, ctx.fua, ctx.lr, ctx.prinfo, ctx.cdw2,
                      ctx.cdw3, ctx.cdw10, ctx.cdw11, ctx.cdw12, ctx.cdw13, ctx.cdw14, ctx.cdw15,
                      ctx.meta_bytes, r.last};
    for (int i = 0; i < CFG.num_ns; i++) begin
      unused_inputs ^= ^ns_cfg[i];
    end
  end

  // Per-slot tables
  slot_ctx_t ctx_word;
  slot_ctx_t ctx_rd;
  list_cache_t cache_rd;
  logic cache_wr_en;
  logic [SLOT_AW-1:0] cache_wr_slot;
  list_cache_t cache_wr_data;
  logic iter_cache_valid;
  slot_t iter_cache_slot;
  list_cache_t iter_cache_data;
  logic seg_req_take;

  assign ctx_word.prp1 = ctx.prp1;
  assign ctx_word.prp2 = ctx.prp2;
  assign ctx_word.mptr = ctx.mptr;
  assign ctx_word.data_bytes = ctx.data_bytes;
  assign ctx_word.psdt = ctx.psdt;
  assign ctx_word.bucket_ok = (ctx.opcode == OPCODE_READ);

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(slot_ctx_t))
  ) u_ctx_ram (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(SLOT_AW'(ctx.slot)),
      .write_data(ctx_word),
      .read_en(seg_req_take),
      .read_addr(SLOT_AW'(seg_req.slot)),
      .read_data(ctx_rd)
  );

  // Invalidate the cached list page on a new command, which wins over a cache update
  always_comb begin
    cache_wr_en   = ctx_valid || iter_cache_valid;
    cache_wr_slot = ctx_valid ? SLOT_AW'(ctx.slot) : SLOT_AW'(iter_cache_slot);
    cache_wr_data = ctx_valid ? '0 : iter_cache_data;
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(list_cache_t))
  ) u_cache_ram (
      .clk(clk),
      .write_en(cache_wr_en),
      .write_addr(cache_wr_slot),
      .write_data(cache_wr_data),
      .read_en(seg_req_take),
      .read_addr(SLOT_AW'(seg_req.slot)),
      .read_data(cache_rd)
  );

  // Setup pipeline, stages a to d
  logic a_valid;
  logic a_advance;
  tag_t a_tag;
  slot_t a_slot;
  logic a_meta;
  bytes_t a_offset;
  bytes_t a_length;

  logic b_valid;
  logic b_advance;
  tag_t b_tag;
  slot_t b_slot;
  logic b_meta;
  bytes_t b_length;
  pos_t b_start;
  page_t b_entries;
  page_hi_t b_meta_page;
  page_hi_t b_prp1_page;
  addr_t b_prp2;
  list_cache_t b_cache;

  logic c_valid;
  logic c_advance;
  tag_t c_tag;
  slot_t c_slot;
  logic c_meta;
  logic [SEG_LEN_W-1:0] c_length;
  pos_t c_start;
  pos_t c_end_last;
  page_t c_entries;
  page_hi_t c_meta_page;
  page_hi_t c_prp1_page;
  addr_t c_prp2;
  list_cache_t c_cache;

  logic d_valid;
  logic d_advance;
  tag_t d_tag;
  slot_t d_slot;
  logic d_meta;
  page_t d_pages;
  logic [11:0] d_first_offset;
  logic [SEG_LEN_W-1:0] d_first_length;
  logic [SEG_LEN_W-1:0] d_last_length;
  page_t d_first_entry;
  page_t d_entries;
  logic d_starts_at_page0;
  logic d_cache_hit;
  page_hi_t d_meta_page;
  page_hi_t d_prp1_page;
  addr_t d_prp2;
  page_hi_t d_cache_base;
  page_t d_cache_first_entry;

  logic plan_valid;
  logic plan_ready;
  plan_t plan;

  logic a_sgl;
  logic sgl_in_valid;
  logic sgl_in_ready;
  sgl_req_t sgl_in;
  logic [SGL_W-1:0] sgl_in_index;
  logic order_in_ready;

  assign d_advance = !plan_valid || plan_ready;
  assign c_advance = !d_valid || d_advance;
  assign b_advance = !c_valid || c_advance;
  assign a_advance = order_in_ready && (a_sgl ? sgl_in_ready : (!b_valid || b_advance));
  assign seg_req_ready = !a_valid || a_advance;
  assign seg_req_take = seg_req_valid && seg_req_ready;

  // Stage a: accept the request, tables are read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (seg_req_ready) begin
      a_valid <= seg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_req_take) begin
      a_tag <= seg_req.tag;
      a_slot <= seg_req.slot;
      a_meta <= seg_req.is_meta;
      a_offset <= seg_req.offset;
      a_length <= seg_req.length;
    end
  end

  // Stage b: buffer positions of the request and of the whole command
  addr_t a_meta_addr;
  pos_t  a_total_last;
  assign a_meta_addr  = ctx_rd.mptr + addr_t'(a_offset);
  assign a_total_last = pos_t'(ctx_rd.prp1[11:0]) + pos_t'(ctx_rd.data_bytes) - 1'b1;

  logic unused_total_offset;
  assign unused_total_offset = ^a_total_last[11:0];

  // Send SGL lists to the contexts, and metadata with PSDT 01b down the PRP path
  assign a_sgl = (ctx_rd.psdt != PSDT_PRP) && (!a_meta || ctx_rd.psdt == PSDT_SGL_META);
  assign sgl_in_valid = a_valid && a_sgl && order_in_ready;

  always_comb begin
    sgl_in.tag = a_tag;
    sgl_in.slot = a_slot;
    sgl_in.is_meta = a_meta;
    sgl_in.offset = a_offset;
    sgl_in.length = a_length;
    sgl_in.sgl1_addr = ctx_rd.prp1;
    sgl_in.sgl1_len = ctx_rd.prp2[31:0];
    sgl_in.sgl1_id = ctx_rd.prp2[63:56];
    sgl_in.mptr = ctx_rd.mptr;
    sgl_in.bucket_ok = ctx_rd.bucket_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (!b_valid || b_advance) begin
      b_valid <= a_valid && a_advance && !a_sgl;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_advance && !a_sgl) begin
      b_tag <= a_tag;
      b_slot <= a_slot;
      b_meta <= a_meta;
      b_length <= a_length;
      b_start <= a_meta ? pos_t'(a_meta_addr[11:0]) : pos_t'(ctx_rd.prp1[11:0]) + pos_t'(a_offset);
      b_entries <= a_total_last[POS_W-1:12];
      b_meta_page <= a_meta_addr[ADDR_W-1:12];
      b_prp1_page <= ctx_rd.prp1[ADDR_W-1:12];
      b_prp2 <= ctx_rd.prp2;
      b_cache <= cache_rd;
    end
  end

  // Stage c: last byte of the request, list entries of the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (b_advance) begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid && b_advance) begin
      c_tag <= b_tag;
      c_slot <= b_slot;
      c_meta <= b_meta;
      c_length <= b_length[SEG_LEN_W-1:0];
      c_start <= b_start;
      c_end_last <= b_start + pos_t'(b_length) - 1'b1;
      c_entries <= b_entries;
      c_meta_page <= b_meta_page;
      c_prp1_page <= b_prp1_page;
      c_prp2 <= b_prp2;
      c_cache <= b_cache;
    end
  end

  // Stage d: page range and segment lengths
  page_t c_first_page;
  page_t c_last_page;
  assign c_first_page = c_start[POS_W-1:12];
  assign c_last_page  = c_end_last[POS_W-1:12];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (c_advance) begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid && c_advance) begin
      d_tag <= c_tag;
      d_slot <= c_slot;
      d_meta <= c_meta;
      d_pages <= c_last_page - c_first_page + 1'b1;
      d_first_offset <= c_start[11:0];
      d_first_length <= (c_first_page == c_last_page) ? c_length :
          SEG_LEN_W'(HOST_PAGE_BYTES) - SEG_LEN_W'(c_start[11:0]);
      d_last_length <= SEG_LEN_W'(c_end_last[11:0]) + 1'b1;
      d_first_entry <= (c_first_page == '0) ? '0 : c_first_page - 1'b1;
      d_entries <= c_entries;
      d_starts_at_page0 <= (c_first_page == '0);
      d_cache_hit <= c_cache.valid && (c_first_page > c_cache.first_entry);
      d_meta_page <= c_meta_page;
      d_prp1_page <= c_prp1_page;
      d_prp2 <= c_prp2;
      d_cache_base <= c_cache.base;
      d_cache_first_entry <= c_cache.first_entry;
    end
  end

  // Plan register: choose where the list walk starts
  logic d_list_mode;
  assign d_list_mode = (d_entries > page_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
    end else if (d_advance) begin
      plan_valid <= d_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid && d_advance) begin
      plan.tag <= d_tag;
      plan.slot <= d_slot;
      plan.is_meta <= d_meta;
      plan.pages <= d_pages;
      plan.first_offset <= d_first_offset;
      plan.first_length <= d_first_length;
      plan.last_length <= d_last_length;
      plan.meta_page <= d_meta_page;
      plan.prp1_page <= d_prp1_page;
      plan.starts_at_page0 <= d_starts_at_page0;
      plan.page_mode <= (d_entries == page_t'(1));
      plan.list_mode <= d_list_mode;
      plan.prp2_page_bad <= (d_prp2[11:0] != '0);
      plan.prp2_list_bad <= (d_prp2[2:0] != '0);
      plan.prp2_page <= d_prp2[ADDR_W-1:12];
      if (d_cache_hit && d_list_mode) begin
        plan.list_base <= d_cache_base;
        plan.list_start <= '0;
        plan.list_first_entry <= d_cache_first_entry;
        plan.list_distance <= d_first_entry - d_cache_first_entry;
        plan.list_remaining <= d_entries - d_cache_first_entry;
      end else begin
        plan.list_base <= d_prp2[ADDR_W-1:12];
        plan.list_start <= d_prp2[11:3];
        plan.list_first_entry <= '0;
        plan.list_distance <= d_first_entry;
        plan.list_remaining <= d_entries;
      end
    end
  end

  // Page iterator
  logic op_push_valid;
  logic op_push_ready;
  op_t op_push;
  logic ring_alloc;
  logic ring_full;
  logic [RING_W-1:0] ring_alloc_id;
  logic ar_push_valid;
  logic ar_push_ready;
  addr_t ar_push_addr;
  logic [RING_N-1:0] beat_valid;
  logic [RING_N-1:0] beat_err;
  logic [HDATA_W-1:0] beat_data[RING_N];
  addr_t beat_chain[RING_N];

  fxn_walk_iter #(
      .PLAN_T(plan_t),
      .OP_T  (op_t),
      .RING_N(RING_N),
      .PAGE_W(PAGE_W)
  ) u_iter (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .plan_valid(plan_valid),
      .plan_ready(plan_ready),
      .plan(plan),
      .op_valid(op_push_valid),
      .op_ready(op_push_ready),
      .op(op_push),
      .ring_full(ring_full),
      .ring_alloc_id(ring_alloc_id),
      .ring_alloc(ring_alloc),
      .ar_valid(ar_push_valid),
      .ar_ready(ar_push_ready),
      .ar_addr(ar_push_addr),
      .beat_valid(beat_valid),
      .beat_err(beat_err),
      .beat_chain(beat_chain),
      .cache_valid(iter_cache_valid),
      .cache_slot(iter_cache_slot),
      .cache_base(iter_cache_data.base),
      .cache_first_entry(iter_cache_data.first_entry)
  );

  assign iter_cache_data.valid = 1'b1;

  logic unused_cache_slot;
  assign unused_cache_slot = ^iter_cache_slot;

  // Work queue toward the emitter
  logic op_valid;
  logic op_ready;
  op_t op_head;
  logic [$clog2(OP_DEPTH+1)-1:0] unused_op_count;

  fxn_lib_fifo #(
      .T(op_t),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(op_push_valid),
      .in_ready(op_push_ready),
      .in_data(op_push),
      .out_valid(op_valid),
      .out_ready(op_ready),
      .out_data(op_head),
      .count(unused_op_count)
  );

  // Segment emitter
  logic beat_release;
  logic [RING_W-1:0] beat_release_id;
  logic emit_valid;
  logic emit_ready;
  SEG_T emit_seg;
  logic prp_seg_valid;
  logic prp_seg_ready;
  SEG_T prp_seg;

  fxn_walk_emit #(
      .OP_T  (op_t),
      .SEG_T (SEG_T),
      .RING_N(RING_N)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op(op_head),
      .beat_valid(beat_valid),
      .beat_err(beat_err),
      .beat_data(beat_data),
      .beat_release(beat_release),
      .beat_release_id(beat_release_id),
      .seg_valid(emit_valid),
      .seg_ready(emit_ready),
      .seg(emit_seg)
  );

  fxn_lib_skid #(
      .T(SEG_T)
  ) u_seg_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit_valid),
      .in_ready(emit_ready),
      .in_data(emit_seg),
      .out_valid(prp_seg_valid),
      .out_ready(prp_seg_ready),
      .out_data(prp_seg)
  );

  // SGL contexts
  logic [SGL_N-1:0] sgl_out_valid;
  logic [SGL_N-1:0] sgl_out_ready;
  SEG_T sgl_out_seg[SGL_N];
  logic sgl_ar_valid;
  logic sgl_ar_ready;
  AR_T sgl_ar;

  fxn_walk_sgl #(
      .CFG(CFG),
      .REQ_T(sgl_req_t),
      .SEG_T(SEG_T),
      .AR_T(AR_T),
      .NUM_CTX(SGL_N)
  ) u_sgl (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .in_valid(sgl_in_valid),
      .in_ready(sgl_in_ready),
      .in_req(sgl_in),
      .in_index(sgl_in_index),
      .out_valid(sgl_out_valid),
      .out_ready(sgl_out_ready),
      .out_seg(sgl_out_seg),
      .ar_valid(sgl_ar_valid),
      .ar_ready(sgl_ar_ready),
      .ar(sgl_ar),
      .r_valid(r_valid),
      .r_id(r.id),
      .r_data(r.data),
      .r_resp(r.resp)
  );

  // Answer requests in the order they came
  order_t order_in;
  order_t order_head;
  logic order_valid;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] unused_order_count;
  logic out_valid;
  logic out_ready;
  SEG_T out_seg;

  assign order_in.sgl = a_sgl;
  assign order_in.index = sgl_in_index;

  fxn_lib_fifo #(
      .T(order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_valid && a_advance),
      .in_ready(order_in_ready),
      .in_data(order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(unused_order_count)
  );

  always_comb begin
    out_valid = 1'b0;
    out_seg = prp_seg;
    prp_seg_ready = 1'b0;
    sgl_out_ready = '0;
    if (order_valid && order_head.sgl) begin
      out_valid = sgl_out_valid[order_head.index];
      out_seg = sgl_out_seg[order_head.index];
      sgl_out_ready[order_head.index] = out_ready;
    end else if (order_valid) begin
      out_valid = prp_seg_valid;
      prp_seg_ready = out_ready;
    end
  end

  assign order_pop = out_valid && out_ready && out_seg.last;

  fxn_lib_skid #(
      .T(SEG_T)
  ) u_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_valid),
      .in_ready(out_ready),
      .in_data(out_seg),
      .out_valid(seg_valid),
      .out_ready(seg_ready),
      .out_data(seg)
  );

  // List read IDs, allocated and released in order. A released ID is freed once its beat has
  // arrived.
  logic [RING_W-1:0] ring_release_ptr;
  logic [  RING_W:0] ring_count;
  logic [RING_N-1:0] ring_busy;
  logic [RING_N-1:0] ring_drop;
  logic              ring_free;
  logic [RING_W-1:0] r_index;

  logic prp_r_valid;

  assign ring_full = (ring_count == (RING_W + 1)'(RING_N));
  assign ring_free = beat_valid[ring_release_ptr] && (ring_drop[ring_release_ptr] ||
      (beat_release && beat_release_id == ring_release_ptr));
  assign r_index = r.id[RING_W-1:0];
  assign r_ready = 1'b1;
  assign prp_r_valid = r_valid && (r.id < AXI_ID_W'(AXI_ID_SGL_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_alloc_id <= '0;
      ring_release_ptr <= '0;
      ring_count <= '0;
      ring_busy <= '0;
      ring_drop <= '0;
      beat_valid <= '0;
      beat_err <= '0;
    end else begin
      if (ring_alloc) begin
        ring_alloc_id <= ring_alloc_id + 1'b1;
        ring_busy[ring_alloc_id] <= 1'b1;
      end
      if (beat_release) begin
        ring_drop[beat_release_id] <= 1'b1;
      end
      if (ring_free) begin
        ring_release_ptr <= ring_release_ptr + 1'b1;
        ring_busy[ring_release_ptr] <= 1'b0;
        ring_drop[ring_release_ptr] <= 1'b0;
        beat_valid[ring_release_ptr] <= 1'b0;
      end
      if (ring_alloc && !ring_free) begin
        ring_count <= ring_count + 1'b1;
      end else if (ring_free && !ring_alloc) begin
        ring_count <= ring_count - 1'b1;
      end
      if (prp_r_valid) begin
        beat_valid[r_index] <= 1'b1;
        beat_err[r_index]   <= (r.resp != AXI_RESP_OKAY);
      end
    end
  end

  // Capture returned list beats
  always_ff @(posedge clk) begin
    if (prp_r_valid) begin
      beat_data[r_index] <= r.data;
    end
  end

  always_comb begin
    for (int i = 0; i < RING_N; i++) begin
      beat_chain[i] = beat_data[i][HDATA_W-1-:ADDR_W];
    end
  end

  // List read requests
  AR_T ar_push;
  assign ar_push.id   = AXI_ID_W'(AXI_ID_WALK_BASE) + AXI_ID_W'(ring_alloc_id);
  assign ar_push.addr = ar_push_addr;
  assign ar_push.len  = '0;

  logic prp_ar_valid;
  logic prp_ar_ready;
  AR_T prp_ar;

  fxn_lib_skid #(
      .T(AR_T)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_push_valid),
      .in_ready(ar_push_ready),
      .in_data(ar_push),
      .out_valid(prp_ar_valid),
      .out_ready(prp_ar_ready),
      .out_data(prp_ar)
  );

  // Share the read port, holding a choice until it is taken
  logic ar_pick_sgl;
  logic ar_held;
  logic ar_last_sgl;

  always_comb begin
    if (ar_held) begin
      ar_pick_sgl = ar_last_sgl;
    end else if (prp_ar_valid && sgl_ar_valid) begin
      ar_pick_sgl = !ar_last_sgl;
    end else begin
      ar_pick_sgl = sgl_ar_valid;
    end
  end

  assign ar_valid = ar_pick_sgl ? sgl_ar_valid : prp_ar_valid;
  assign ar = ar_pick_sgl ? sgl_ar : prp_ar;
  assign prp_ar_ready = ar_ready && !ar_pick_sgl;
  assign sgl_ar_ready = ar_ready && ar_pick_sgl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      ar_last_sgl <= 1'b0;
    end else if (ar_valid) begin
      ar_held <= !ar_ready;
      ar_last_sgl <= ar_pick_sgl;
    end
  end

`ifndef SYNTHESIS
  // Segment and list read handshakes
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready |=> seg_valid && $stable(
      seg
  ))
  else $error("fxn_walk: seg changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("fxn_walk: ar changed under backpressure");

  // List read IDs and returned beats
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid |-> r.id >= AXI_ID_W'(AXI_ID_WALK_BASE) &&
                   r.id < AXI_ID_W'(AXI_ID_WALK_BASE + AXI_ID_WALK_NUM))
  else $error("fxn_walk: list beat with a foreign ID");
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_r_valid |-> ring_busy[r_index] && !beat_valid[r_index] && r.last)
  else $error("fxn_walk: list beat without an outstanding read");
  assert property (@(posedge clk) disable iff (!rst_n) ring_alloc |-> !ring_full)
  else $error("fxn_walk: list read ID allocated while all are busy");
  // Next ID to be released
  logic [RING_W-1:0] ring_drop_ptr;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_drop_ptr <= '0;
    end else if (beat_release) begin
      ring_drop_ptr <= ring_drop_ptr + 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_release |-> beat_release_id == ring_drop_ptr && ring_busy[beat_release_id] &&
                   !ring_drop[beat_release_id])
  else $error("fxn_walk: list beat released out of order");
  assert property (@(posedge clk) disable iff (!rst_n) ring_free |-> ring_busy[ring_release_ptr])
  else $error("fxn_walk: list read ID freed while idle");
  assert property (@(posedge clk) disable iff (!rst_n) ar_push_valid |-> !ring_full)
  else $error("fxn_walk: list read without a free ID");

  // Requests stay inside the command buffer
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && !c_meta |-> c_end_last[POS_W-1:12] <= c_entries)
  else $error("fxn_walk: data request past the command buffer");
  assert property (@(posedge clk) disable iff (!rst_n) seg_req_valid |-> seg_req.length != '0)
  else $error("fxn_walk: empty segment request");
`endif

endmodule
