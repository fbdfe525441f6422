// Data mover credit and chunk allocation

module fxn_dmov_alloc
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned NUM_FREE_SRC = 4,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned NCHUNK_W = DMOV_NCHUNK_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  ns_cfg_t                                      ns_cfg           [    CFG.num_ns],
    input  tenant_cfg_t                                  tenant_cfg       [CFG.num_tenant],
    // Host buffer alignment by slot, from the context broadcast
    input  logic                                         ctx_valid,
    input  slot_t                                        ctx_slot,
    input  logic                                         ctx_data_aligned,
    input  logic        [            11:0]               ctx_meta_offset,
    input  logic                                         ctx_strip,
    input  logic                                         ctx_meta_sgl,
    input  logic                                         ctx_data_sgl,
    input  logic        [            11:0]               ctx_data_offset,
    // Landing events of host-data pieces
    input  logic                                         land_done_valid,
    input  tag_t                                         land_done_tag,
    // Pieces from the tracker
    input  logic                                         piece_valid,
    output logic                                         piece_ready,
    input  piece_t                                       piece,
    input  logic                                         sink_room,
    input  logic                                         copy_room,
    input  logic                                         credit_room,
    output logic        [  CFG.num_tenant-1:0]           tenant_hold,
    // Granted piece
    output logic                                         grant_valid,
    output dmov_piece_t                                  grant,
    output logic                                         grant_host_in,
    output logic                                         grant_media_in,
    output logic                                         grant_host_out,
    output logic        [    VCHUNK_W-1:0]               grant_media_vbase,
    // Walker request of the granted piece, a cycle later
    output logic                                         job_valid,
    output dmov_job_t                                    job,
    // Chunk ranges handed back
    input  logic        [NUM_FREE_SRC-1:0]               free_valid,
    output logic        [NUM_FREE_SRC-1:0]               free_ready,
    input  logic        [NUM_FREE_SRC-1:0][VCHUNK_W-1:0] free_start,
    input  logic        [NUM_FREE_SRC-1:0][NCHUNK_W-1:0] free_count,
    input  logic        [NUM_FREE_SRC-1:0][TENANT_W-1:0] free_tenant,
    // List regions taken off the ring, their chunks kept and handed out one by one
    input  logic                                         detach_valid,
    output logic                                         detach_ready,
    input  logic        [    VCHUNK_W-1:0]               detach_start,
    input  logic        [    NCHUNK_W-1:0]               detach_count,
    input  tenant_t                                      detach_tenant,
    output logic                                         detach_chunk_valid,
    output logic        [    PCHUNK_W-1:0]               detach_chunk,
    // Detached chunks given back one at a time
    input  logic                                         loose_free_valid,
    output logic                                         loose_free_ready,
    input  logic        [    PCHUNK_W-1:0]               loose_free_chunk,
    input  tenant_t                                      loose_free_tenant,
    // Chunk map updates
    output logic                                         map_write_en,
    output logic        [    VCHUNK_W-1:0]               map_write_addr,
    output logic        [    PCHUNK_W-1:0]               map_write_data,
    output logic        [    VCHUNK_W-1:0]               map_tail,
    output logic        [      VCHUNK_W:0]               map_filled
);

  localparam int unsigned NUM_CHUNK = CFG.buf_lines / CFG.chunk_lines;
  localparam int unsigned NUM_VCHUNK = 2 * NUM_CHUNK;
  localparam int unsigned NBLK_W = DMOV_NBLK_W;
  localparam int unsigned LINES_W = 18;
  localparam int unsigned PRODUCT_W = 15;
  localparam int unsigned COUNT_W = PCHUNK_W + 1;
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned NS_AW = (CFG.num_ns > 1) ? $clog2(CFG.num_ns) : 1;
  localparam int unsigned TENANT_AW = (CFG.num_tenant > 1) ? $clog2(CFG.num_tenant) : 1;
  localparam int unsigned NUM_RANGE_SRC = NUM_FREE_SRC + 1;
  localparam int unsigned SRC_W = $clog2(NUM_RANGE_SRC);
  localparam int unsigned RELEASE_DEPTH = 4;
  localparam int unsigned ALIGN_W = 7;
  localparam int unsigned SLOT_INFO_W = ALIGN_W + 2 + 1 + 12 + 6;
  localparam int unsigned TURN_W = 4;

  // Piece fields carried down the sizing stages
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    slot_t second_slot;
    tenant_t tenant;
    piece_op_e op;
    logic [NBLK_W-1:0] blocks;
    blkcnt_t blk_offset;
    logic is_list;
    blkcnt_t list_bytes;
    logic lba_4k;
    logic [3:0] md8;
    logic extended;
    logic has_meta;
    logic data_sgl;
    logic meta_sgl;
    logic [11:0] data_page;
    logic [11:0] meta_page;
  } carry_t;

  // Sized piece as it waits for credit
  typedef struct packed {
    dmov_piece_t piece;
    bytes_t data_offset;
    bytes_t data_length;
    bytes_t meta_offset;
    bytes_t meta_length;
  } record_t;

  // Count a piece's turns of 4 KiB of data, less one
  function automatic logic [TURN_W-1:0] piece_turns(logic is_list, blkcnt_t list_bytes,
                                                    logic [NBLK_W-1:0] blocks, logic lba_4k);
    blkcnt_t extra;
    if (is_list) begin
      extra = (list_bytes == '0) ? '0 : (list_bytes - 1'b1) >> 12;
    end else if (blocks == '0) begin
      extra = '0;
    end else if (lba_4k) begin
      extra = blkcnt_t'(blocks) - 1'b1;
    end else begin
      extra = (blkcnt_t'(blocks) - 1'b1) >> 3;
    end
    return (extra > blkcnt_t'((1 << TURN_W) - 1)) ? '1 : TURN_W'(extra);
  endfunction

  // Stage A: piece, namespace and tenant fields, host alignment
  logic a_valid;
  carry_t a_carry;
  carry_t a_piece;
  logic a_strip;
  logic [ALIGN_W-1:0] a_align;

  // Stage B: products and line counts
  logic b_valid;
  carry_t b_carry;
  logic [LINES_W-1:0] b_block_lines;
  logic [LINES_W-1:0] b_md_lines;
  logic [PRODUCT_W-1:0] b_md_product;
  logic [20:0] b_offset_product;
  logic b_data_spare;
  logic b_meta_side;
  logic b_host_in;

  // Stage C: region sizes
  logic c_valid;
  carry_t c_carry;
  logic [NCHUNK_W-1:0] c_data_chunks;
  dmov_layout_t c_layout;
  logic c_meta_packed;
  logic c_meta_side;
  bytes_t c_data_offset;
  bytes_t c_data_length;
  bytes_t c_meta_offset;
  bytes_t c_meta_length;

  // Stage D: total, then into the tenant's credit list
  logic d_valid;
  logic [TURN_W-1:0] d_turns;
  carry_t d_carry;
  logic [NCHUNK_W-1:0] d_data_chunks;
  dmov_layout_t d_layout;
  logic [NCHUNK_W-1:0] d_need;
  dmov_charge_t d_charge;
  logic d_meta_packed;
  logic d_meta_side;
  bytes_t d_data_offset;
  bytes_t d_data_length;
  bytes_t d_meta_offset;
  bytes_t d_meta_length;

  logic enter;
  logic emit;
  dmov_job_t emit_job;
  carry_t enter_carry;
  ns_cfg_t enter_ns;
  logic [SLOT_INFO_W-1:0] align_read;
  logic a_meta_sgl;
  dmov_job_t job_held;
  record_t d_record;
  record_t grant_record;
  logic pick_valid;
  tenant_t pick_tenant;
  logic [NCHUNK_W-1:0] pick_need;
  logic [VCHUNK_W-1:0] read_vbase;
  logic [VCHUNK_W-1:0] grant_vbase;
  logic [COUNT_W-1:0] tenant_kept_next[CFG.num_tenant];
  logic [VCHUNK_W:0] ring_free_next;
  logic [5:0] meta_address;
  logic [PRODUCT_W-1:0] a_md_product;
  logic [LINES_W-1:0] host_data_lines;

  logic [COUNT_W-1:0] free_total;
  logic [COUNT_W-1:0] free_total_next;
  logic [VCHUNK_W:0] vring_head;
  logic [VCHUNK_W:0] vring_head_next;
  logic [VCHUNK_W:0] vring_tail;
  logic [VCHUNK_W:0] vring_tail_next;
  logic [VCHUNK_W:0] fill_ptr;
  logic [NUM_VCHUNK-1:0] vchunk_released;
  logic [COUNT_W-1:0] tenant_used[CFG.num_tenant];
  logic [COUNT_W-1:0] tenant_used_next[CFG.num_tenant];
  logic [COUNT_W-1:0] tenant_kept[CFG.num_tenant];
  logic tail_advance;

  logic [COUNT_W-1:0] fresh_count;
  logic fill;
  logic fill_from_list;
  logic list_valid;
  logic [PCHUNK_W-1:0] list_chunk;
  logic list_in_ready;
  logic [$clog2(NUM_CHUNK+1)-1:0] list_count;

  // A released range either returns its credit and chunks or, detached, only its ring positions
  typedef struct packed {
    dmov_free_t range;
    logic detach;
  } release_t;

  logic [NUM_RANGE_SRC-1:0] range_request;
  logic [NUM_RANGE_SRC-1:0] free_grant;
  logic [SRC_W-1:0] free_grant_index;
  logic free_grant_valid;
  logic range_accept;
  logic free_accept;
  logic accept_detach;
  logic [VCHUNK_W-1:0] grant_start;
  logic [NCHUNK_W-1:0] grant_count;
  tenant_t grant_tenant;
  dmov_free_t accept_range;
  release_t accept_entry;
  logic release_in_ready;
  logic release_valid;
  logic release_pop;
  release_t release_entry;
  dmov_free_t release_head;
  logic walk_detach;
  logic push_detach;
  logic list_push;
  logic loose_take;
  logic taken_free;
  logic taken_detach;
  logic [NCHUNK_W-1:0] taken_count;
  tenant_t taken_tenant;
  logic taken_loose;
  tenant_t taken_loose_tenant;
  logic [$clog2(RELEASE_DEPTH+1)-1:0] release_count;
  logic walk_valid;
  logic [VCHUNK_W-1:0] walk_next;
  logic [NCHUNK_W-1:0] walk_left;
  logic walk_read;
  logic [VCHUNK_W-1:0] walk_distance;
  logic walk_filled;
  logic walk_load;
  logic release_push;
  logic [VCHUNK_W-1:0] release_vchunk;
  logic [PCHUNK_W-1:0] release_chunk;

  // Take every piece the tracker offers, one a cycle
  assign piece_ready = 1'b1;
  assign enter = piece_valid;
  assign enter_ns = ns_cfg[piece.ns[NS_AW-1:0]];

  always_comb begin
    enter_carry.tag = piece.tag;
    enter_carry.slot = piece.slot;
    enter_carry.second_slot = piece.second_slot;
    enter_carry.tenant = piece.tenant;
    enter_carry.op = piece.op;
    enter_carry.blocks = piece.nblk[NBLK_W-1:0];
    enter_carry.blk_offset = piece.blk_offset;
    enter_carry.lba_4k = enter_ns.lba_4k;
    enter_carry.md8 = enter_ns.md_bytes[6:3];
    enter_carry.extended = enter_ns.extended;
    enter_carry.has_meta = !enter_ns.extended && (enter_ns.md_bytes[6:3] != '0);
    enter_carry.is_list = (piece.op == POP_LIST);
    enter_carry.list_bytes = piece.nblk;
    enter_carry.data_sgl = 1'b0;
    enter_carry.meta_sgl = 1'b0;
    enter_carry.data_page = '0;
    enter_carry.meta_page = '0;

    // Size a host list as bytes without metadata, whatever the namespace format
    if (piece.op == POP_LIST) begin
      enter_carry.blocks = '0;
      enter_carry.blk_offset = '0;
      enter_carry.lba_4k = 1'b0;
      enter_carry.md8 = '0;
      enter_carry.extended = 1'b0;
      enter_carry.has_meta = 1'b0;
    end
  end

  // Host buffer alignment of every slot, and whether its command strips the PI on the host side
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH(SLOT_INFO_W)
  ) u_align_table (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(ctx_slot[SLOT_AW-1:0]),
      .write_data({ctx_data_sgl, ctx_data_offset, ctx_meta_offset[11:6], ctx_meta_sgl, ctx_strip,
                   ctx_data_aligned, ctx_meta_offset[5:0]}),
      .read_en(enter),
      .read_addr(piece.slot[SLOT_AW-1:0]),
      .read_data(align_read)
  );

  // Advance the sizing stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      a_valid <= enter;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
    end
  end

  // Load the first stage in every cycle, because a_valid marks its piece. An enable would put
  // the slot request input of the settings stage on the load of every bit.
  always_ff @(posedge clk) begin
    a_carry <= enter_carry;
    if (a_valid) begin
      b_carry <= a_piece;
    end
    if (b_valid) begin
      c_carry <= b_carry;
    end
    if (c_valid) begin
      d_carry <= c_carry;
    end
  end

  assign a_align = align_read[ALIGN_W-1:0];
  assign a_strip = align_read[ALIGN_W];
  assign a_meta_sgl = align_read[ALIGN_W+1];

  // A command that strips the PI moves no metadata with the host, so its host side is sized as a
  // format without metadata
  always_comb begin
    a_piece = a_carry;
    a_piece.data_sgl = align_read[SLOT_INFO_W-1];
    a_piece.meta_sgl = a_meta_sgl;
    a_piece.data_page = align_read[SLOT_INFO_W-2-:12];
    a_piece.meta_page = {align_read[ALIGN_W+7-:6], align_read[5:0]};
    if (a_strip) begin
      a_piece.md8 = '0;
      a_piece.extended = 1'b0;
      a_piece.has_meta = 1'b0;
    end
  end

  // Multiply out the block count
  assign meta_address = a_align[5:0] + {a_piece.blk_offset[2:0], 3'b000};
  assign a_md_product = PRODUCT_W'(a_piece.blocks * a_piece.md8);

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_md_product <= a_md_product;
      b_offset_product <= 21'(a_piece.blk_offset * a_piece.md8);
      b_md_lines <= (LINES_W'(a_md_product) + LINES_W'(7)) >> 3;
      if (a_piece.is_list) begin
        b_block_lines <= LINES_W'((a_piece.list_bytes + BLKCNT_W'(63)) >> 6);
      end else begin
        b_block_lines <= a_piece.lba_4k ? (LINES_W'(a_piece.blocks) << 6) :
                                          (LINES_W'(a_piece.blocks) << 3);
      end
      b_host_in <= (a_piece.op == POP_WRITE) || (a_piece.op == POP_COMPARE) ||
          (a_piece.op == POP_CAW) || a_piece.is_list;
      // Drop the spare landing line only where every segment of the piece starts on a line
      b_data_spare <= !(a_align[ALIGN_W-1] && !a_piece.extended && (a_piece.op == POP_WRITE));
      // A metadata SGL may scatter the bytes, so only a contiguous MPTR buffer uses the side table
      b_meta_side <= !a_meta_sgl && (a_piece.op == POP_WRITE) && (a_piece.blocks == NBLK_W'(1)) &&
          (a_piece.md8 == 4'd1) && !a_piece.extended && !a_piece.lba_4k && (meta_address <= 6'd56);
    end
  end

  // Size the regions
  assign host_data_lines = b_block_lines + (b_carry.extended ? b_md_lines : '0) +
      LINES_W'(b_data_spare);

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_meta_side <= b_meta_side;
      c_meta_packed <= b_host_in && b_carry.has_meta && (b_carry.blocks == NBLK_W'(1)) && !b_meta_side;
      c_layout.media_chunks <= b_carry.is_list ? '0 : NCHUNK_W'(b_block_lines >> 3);
      if (!b_host_in) begin
        c_data_chunks <= NCHUNK_W'(b_block_lines >> 3);
        c_layout.host_chunks <= '0;
      end else if (b_meta_side || !b_carry.has_meta) begin
        c_data_chunks <= NCHUNK_W'((host_data_lines + LINES_W'(7)) >> 3);
        c_layout.host_chunks <= NCHUNK_W'((host_data_lines + LINES_W'(7)) >> 3);
      end else if (b_carry.blocks == NBLK_W'(1)) begin
        // Land the metadata of a one-block piece after its data and a spare line, in the same chunks
        c_data_chunks <= NCHUNK_W'((b_block_lines + b_md_lines + LINES_W'(2) + LINES_W'(7)) >> 3);
        c_layout.host_chunks <= NCHUNK_W'((b_block_lines + b_md_lines + LINES_W'(2) + LINES_W'(7)) >> 3);
      end else begin
        c_data_chunks <= NCHUNK_W'((host_data_lines + LINES_W'(7)) >> 3);
        c_layout.host_chunks <= NCHUNK_W'(((host_data_lines + LINES_W'(7)) >> 3) +
                                          ((b_md_lines + LINES_W'(8)) >> 3));
      end
      c_data_offset <= (b_carry.lba_4k ? (bytes_t'(b_carry.blk_offset) << 12) :
                                         (bytes_t'(b_carry.blk_offset) << 9)) +
          (b_carry.extended ? (bytes_t'(b_offset_product) << 3) : '0);
      if (b_carry.is_list) begin
        c_data_length <= bytes_t'(b_carry.list_bytes);
      end else begin
        c_data_length <= (b_carry.lba_4k ? (bytes_t'(b_carry.blocks) << 12) :
                                           (bytes_t'(b_carry.blocks) << 9)) +
            (b_carry.extended ? (bytes_t'(b_md_product) << 3) : '0);
      end
      c_meta_offset <= bytes_t'(b_offset_product) << 3;
      c_meta_length <= bytes_t'(b_md_product) << 3;
    end
  end

  // Total the piece
  always_ff @(posedge clk) begin
    if (c_valid) begin
      d_data_chunks <= c_data_chunks;
      d_layout <= c_layout;
      d_need <= dmov_piece_chunks(c_carry.op, c_layout);
      d_meta_packed <= c_meta_packed;
      d_meta_side <= c_meta_side;
      d_data_offset <= c_data_offset;
      d_data_length <= c_data_length;
      d_meta_offset <= c_meta_offset;
      d_meta_length <= c_meta_length;
      d_turns <= piece_turns(c_carry.is_list, c_carry.list_bytes, c_carry.blocks, c_carry.lba_4k);
      d_charge <= dmov_land_charge(c_carry.op, c_carry.data_sgl, c_carry.meta_sgl, c_carry.data_page,
                                   c_carry.meta_page, c_carry.has_meta, c_meta_side, c_data_offset,
                                   c_data_length, c_meta_offset, c_meta_length);
    end
  end

  // Keep the sized piece until its tenant's turn
  always_comb begin
    d_record = '0;
    d_record.piece.tag = d_carry.tag;
    d_record.piece.slot = d_carry.slot;
    d_record.piece.second_slot = d_carry.second_slot;
    d_record.piece.tenant = d_carry.tenant;
    d_record.piece.op = d_carry.op;
    d_record.piece.chunks = d_need;
    d_record.piece.data_chunks = d_data_chunks;
    d_record.piece.layout = d_layout;
    d_record.piece.blocks = d_carry.blocks;
    d_record.piece.lba_4k = d_carry.lba_4k;
    d_record.piece.md8 = d_carry.md8;
    d_record.piece.extended = d_carry.extended;
    d_record.piece.has_meta = d_carry.has_meta;
    d_record.piece.meta_packed = d_meta_packed;
    d_record.piece.meta_side = d_meta_side;
    d_record.data_offset = d_data_offset;
    d_record.data_length = d_data_length;
    d_record.meta_offset = d_meta_offset;
    d_record.meta_length = d_meta_length;
  end

  // Grant among the tenants whose oldest piece fits
  assign ring_free_next = (VCHUNK_W + 1)'(NUM_VCHUNK) - (vring_head_next - vring_tail_next);

  fxn_dmov_credit #(
      .CFG(CFG),
      .RECORD_T(record_t)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .tenant_cfg(tenant_cfg),
      .append_valid(d_valid),
      .append_tag(d_carry.tag),
      .append_tenant(d_carry.tenant),
      .append_need(d_need),
      .append_turns(d_turns),
      .append_copy(d_carry.op == POP_COPY_WRITE),
      .append_charge(d_charge),
      .append_record(d_record),
      .land_done_valid(land_done_valid),
      .land_done_tag(land_done_tag),
      .free_next(free_total_next),
      .ring_free_next(ring_free_next),
      .used_next(tenant_used_next),
      .kept_next(tenant_kept_next),
      .sink_room(sink_room),
      .copy_room(copy_room),
      .credit_room(credit_room),
      .pick_valid(pick_valid),
      .pick_tenant(pick_tenant),
      .pick_need(pick_need),
      .grant_valid(emit),
      .grant_record(grant_record),
      .backlog(tenant_hold)
  );

  // Keep the ring position of each pick until its grant
  always_ff @(posedge clk) begin
    read_vbase  <= vring_head[VCHUNK_W-1:0];
    grant_vbase <= read_vbase;
  end

  // Count each tenant's chunks held in kept lists
  always_comb begin
    for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
      tenant_kept_next[tenant] = tenant_kept[tenant] +
          ((taken_detach && (taken_tenant == TENANT_W'(tenant))) ? COUNT_W'(taken_count) : '0) -
          COUNT_W'(taken_loose && (taken_loose_tenant == TENANT_W'(tenant)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
        tenant_kept[tenant] <= '0;
      end
    end else begin
      tenant_kept <= tenant_kept_next;
    end
  end

  // Hand out the granted piece
  assign grant_valid = emit;
  assign grant_host_in = (grant.op == POP_WRITE) || (grant.op == POP_COMPARE) ||
      (grant.op == POP_CAW) || (grant.op == POP_LIST);
  assign grant_media_in = (grant.op == POP_READ) || (grant.op == POP_COMPARE) ||
      (grant.op == POP_CAW) || (grant.op == POP_COPY_WRITE);
  assign grant_host_out = (grant.op == POP_READ);
  assign grant_media_vbase = grant_vbase +
      VCHUNK_W'(dmov_region_first(grant.op, grant.layout, REGION_MEDIA));

  always_comb begin
    grant = grant_record.piece;
    grant.vbase = DMOV_VCHUNK_W'(grant_vbase);
    emit_job = '0;
    emit_job.data_offset = grant_record.data_offset;
    emit_job.data_length = grant_record.data_length;
    emit_job.meta_offset = grant_record.meta_offset;
    emit_job.meta_length = grant_record.meta_length;
    emit_job.tag = grant.tag;
    emit_job.slot = grant.slot;
    emit_job.second_slot = grant.second_slot;
    emit_job.is_write = grant_host_in;
    emit_job.has_meta = grant.has_meta;
    emit_job.two_regions = (grant.op == POP_CAW);
    emit_job.lba_4k = grant.lba_4k;
    emit_job.md8 = grant.md8;
  end

  // Hand the walker request on a cycle later, off the path of the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      // A Copy destination piece stages media blocks and moves nothing with the host
      job_valid <= emit && (grant.op != POP_COPY_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      job_held <= emit_job;
    end
  end

  assign job = job_held;

  // Take one freed or detached range a cycle
  assign range_request = {detach_valid, free_valid} & {NUM_RANGE_SRC{release_in_ready}};

  fxn_lib_rr_arb #(
      .N(NUM_RANGE_SRC)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(range_request),
      .advance(1'b1),
      .grant(free_grant),
      .grant_index(free_grant_index),
      .grant_valid(free_grant_valid)
  );

  assign free_ready = free_grant[NUM_FREE_SRC-1:0];
  assign detach_ready = free_grant[NUM_FREE_SRC];
  assign accept_detach = free_grant[NUM_FREE_SRC];

  always_comb begin
    grant_start = detach_start;
    grant_count = detach_count;
    grant_tenant = detach_tenant;
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (free_grant[src]) begin
        grant_start = free_start[src];
        grant_count = free_count[src];
        grant_tenant = free_tenant[src];
      end
    end
  end

  assign range_accept = free_grant_valid && (grant_count != '0);
  assign free_accept = range_accept && !accept_detach;
  assign accept_range.start = DMOV_VCHUNK_W'(grant_start);
  assign accept_range.count = grant_count;
  assign accept_range.tenant = grant_tenant;
  assign accept_entry.range = accept_range;
  assign accept_entry.detach = accept_detach;

  fxn_lib_fifo #(
      .T(release_t),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(range_accept),
      .in_ready(release_in_ready),
      .in_data(accept_entry),
      .out_valid(release_valid),
      .out_ready(release_pop),
      .out_data(release_entry),
      .count(release_count)
  );

  assign release_head = release_entry.range;

  // Walk the released ranges one chunk a cycle, loading the next range on the last chunk. Credit
  // comes back before the chunks reach the free list, so a piece can end before the map holds all
  // its chunks. The walk waits at a chunk the map has not reached, because its entry is still the
  // one of the chunk's last holder.
  assign walk_distance = walk_next - vring_tail[VCHUNK_W-1:0];
  assign walk_filled = {1'b0, walk_distance} < (fill_ptr - vring_tail);
  assign walk_read = walk_valid && walk_filled;
  assign walk_load = release_valid && (!walk_valid || (walk_read && walk_left == NCHUNK_W'(1)));
  assign release_pop = walk_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid   <= 1'b0;
      release_push <= 1'b0;
      push_detach  <= 1'b0;
    end else begin
      release_push <= walk_read;
      push_detach  <= walk_read && walk_detach;
      if (walk_load) begin
        walk_valid <= 1'b1;
      end else if (walk_read && walk_left == NCHUNK_W'(1)) begin
        walk_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load) begin
      walk_next <= VCHUNK_W'(release_head.start);
      walk_left <= release_head.count;
      walk_detach <= release_entry.detach;
    end else if (walk_read) begin
      walk_next <= walk_next + 1'b1;
      walk_left <= walk_left - 1'b1;
    end
    if (walk_read) begin
      release_vchunk <= walk_next;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_VCHUNK),
      .WIDTH(PCHUNK_W)
  ) u_release_map (
      .clk(clk),
      .write_en(map_write_en),
      .write_addr(map_write_addr),
      .write_data(map_write_data),
      .read_en(walk_read),
      .read_addr(walk_next),
      .read_data(release_chunk)
  );

  // Hand a detached chunk to the list reader instead of the free list
  assign detach_chunk_valid = release_push && push_detach;
  assign detach_chunk = release_chunk;

  // Take a detached chunk back in a cycle when the walk pushes none
  assign list_push = release_push && !push_detach;
  assign loose_free_ready = !list_push;
  assign loose_take = loose_free_valid && loose_free_ready;

  // Count a taken range and a taken loose chunk in the cycle after the take. The counters feed
  // the credit checks of every tenant, and a take in the same cycle put the free ports on their
  // long paths, where the hold buffers of the ports' short paths pushed them past the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_free   <= 1'b0;
      taken_detach <= 1'b0;
      taken_loose  <= 1'b0;
    end else begin
      taken_free   <= free_accept;
      taken_detach <= range_accept && accept_detach;
      taken_loose  <= loose_take;
    end
  end

  always_ff @(posedge clk) begin
    taken_count <= grant_count;
    taken_tenant <= grant_tenant;
    taken_loose_tenant <= loose_free_tenant;
  end

  // Free list, fresh chunks first
  fxn_lib_fifo #(
      .T(logic [PCHUNK_W-1:0]),
      .DEPTH(NUM_CHUNK)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(list_push || loose_take),
      .in_ready(list_in_ready),
      .in_data(list_push ? release_chunk : loose_free_chunk),
      .out_valid(list_valid),
      .out_ready(fill_from_list),
      .out_data(list_chunk),
      .count(list_count)
  );

  // Fill the map behind the ring head
  assign fill = (fill_ptr != vring_head) && ((fresh_count != COUNT_W'(NUM_CHUNK)) || list_valid);
  assign fill_from_list = fill && (fresh_count == COUNT_W'(NUM_CHUNK));
  assign map_write_en = fill;
  assign map_write_addr = fill_ptr[VCHUNK_W-1:0];
  assign map_write_data = fill_from_list ? list_chunk : fresh_count[PCHUNK_W-1:0];
  assign map_tail = vring_tail[VCHUNK_W-1:0];
  assign map_filled = fill_ptr - vring_tail;

  // Next counter values
  assign tail_advance = (vring_tail != fill_ptr) && vchunk_released[vring_tail[VCHUNK_W-1:0]];
  assign free_total_next = free_total - (pick_valid ? COUNT_W'(pick_need) : '0) +
      (taken_free ? COUNT_W'(taken_count) : '0) + COUNT_W'(taken_loose);
  assign vring_head_next = vring_head + (pick_valid ? (VCHUNK_W + 1)'(pick_need) : '0);
  assign vring_tail_next = vring_tail + (VCHUNK_W + 1)'(tail_advance);

  always_comb begin
    for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
      tenant_used_next[tenant] = tenant_used[tenant] +
          ((pick_valid && pick_tenant == TENANT_W'(tenant)) ? COUNT_W'(pick_need) : '0) -
          ((taken_free && taken_tenant == TENANT_W'(tenant)) ? COUNT_W'(taken_count) : '0) -
          COUNT_W'(taken_loose && (taken_loose_tenant == TENANT_W'(tenant)));
    end
  end

  // Counters and ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total <= COUNT_W'(NUM_CHUNK);
      vring_head <= '0;
      vring_tail <= '0;
      fill_ptr <= '0;
      fresh_count <= '0;
      vchunk_released <= '0;
      for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
        tenant_used[tenant] <= '0;
      end
    end else begin
      free_total <= free_total_next;
      vring_head <= vring_head_next;
      vring_tail <= vring_tail_next;
      if (fill) begin
        fill_ptr <= fill_ptr + 1'b1;
        if (!fill_from_list) begin
          fresh_count <= fresh_count + 1'b1;
        end
      end
      for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
        tenant_used[tenant] <= tenant_used_next[tenant];
      end
      for (int vchunk = 0; vchunk < NUM_VCHUNK; vchunk++) begin
        if (release_push && release_vchunk == VCHUNK_W'(vchunk)) begin
          vchunk_released[vchunk] <= 1'b1;
        end else if (tail_advance && vring_tail[VCHUNK_W-1:0] == VCHUNK_W'(vchunk)) begin
          vchunk_released[vchunk] <= 1'b0;
        end
      end
    end
  end

  logic unused_status;
  assign unused_status = ^{release_count, list_count, release_head.tenant, free_grant_index, d_carry.blk_offset,
                          d_carry.is_list, d_carry.list_bytes, enter_ns, d_carry.data_sgl, d_carry.meta_sgl,
                          d_carry.data_page, d_carry.meta_page};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) list_push || loose_take |-> list_in_ready)
  else $error("fxn_dmov_alloc: free list overflow");
  assert property (@(posedge clk) disable iff (!rst_n) taken_loose |->
      tenant_kept[taken_loose_tenant[TENANT_AW-1:0]] != '0)
  else $error("fxn_dmov_alloc: detached chunk given back by a tenant that holds none");
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid && !piece_ready |=> $stable(
      piece
  ))
  else $error("fxn_dmov_alloc: piece changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) emit |->
      grant.op inside {POP_READ, POP_WRITE, POP_COMPARE, POP_CAW, POP_LIST, POP_COPY_WRITE})
  else $error("fxn_dmov_alloc: piece op moves no data");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> COUNT_W'(pick_need) <= free_total)
  else $error("fxn_dmov_alloc: grant past the free chunks");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |->
      (VCHUNK_W + 1)'(pick_need) <= (VCHUNK_W + 1)'(NUM_VCHUNK) - (vring_head - vring_tail))
  else $error("fxn_dmov_alloc: grant past the free ring positions");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |->
      (tenant_used[pick_tenant[TENANT_AW-1:0]] == tenant_kept[pick_tenant[TENANT_AW-1:0]]) ||
      ((CHUNK_W + 2)'(tenant_used[pick_tenant[TENANT_AW-1:0]]) + (CHUNK_W + 2)'(pick_need) <=
       (CHUNK_W + 2)'(tenant_cfg[pick_tenant[TENANT_AW-1:0]].credit_cap)))
  else $error("fxn_dmov_alloc: grant over the tenant's cap");
  assert property (@(posedge clk) disable iff (!rst_n) free_total <= COUNT_W'(NUM_CHUNK))
  else $error("fxn_dmov_alloc: more free chunks than exist");
  assert property (@(posedge clk) disable iff (!rst_n) (vring_head - vring_tail) <= (VCHUNK_W + 1)'(NUM_VCHUNK))
  else $error("fxn_dmov_alloc: chunk ring overrun");
  logic [VCHUNK_W-1:0] accept_distance;
  assign accept_distance = VCHUNK_W'(accept_range.start) - vring_tail[VCHUNK_W-1:0];

  assert property (@(posedge clk) disable iff (!rst_n) range_accept |->
      (VCHUNK_W + 1)'(accept_distance) + (VCHUNK_W + 1)'(accept_range.count) <= vring_head - vring_tail)
  else $error("fxn_dmov_alloc: freed range outside the granted chunks");
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_free |-> COUNT_W'(taken_count) <= tenant_used[taken_tenant[TENANT_AW-1:0]])
  else $error("fxn_dmov_alloc: tenant frees more chunks than it holds");
`endif

endmodule
