// Credit and chunk allocation miter for m86

module fxn_dmov_alloc_m86_check
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED,
    parameter int unsigned NUM_FREE_SRC = 6,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned NCHUNK_W = DMOV_NCHUNK_W
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input ns_cfg_t                                      ns_cfg           [    CFG.num_ns],
    input tenant_cfg_t                                  tenant_cfg       [CFG.num_tenant],
    input logic                                         ctx_valid,
    input slot_t                                        ctx_slot,
    input logic                                         ctx_data_aligned,
    input logic        [            11:0]               ctx_meta_offset,
    input logic                                         ctx_strip,
    input logic                                         ctx_meta_sgl,
    input logic                                         ctx_data_sgl,
    input logic        [            11:0]               ctx_data_offset,
    input logic                                         land_done_valid,
    input tag_t                                         land_done_tag,
    input logic                                         piece_valid,
    input piece_t                                       piece,
    input logic                                         sink_room,
    input logic                                         copy_room,
    input logic                                         credit_room,
    input logic        [NUM_FREE_SRC-1:0]               free_valid,
    input logic        [NUM_FREE_SRC-1:0][VCHUNK_W-1:0] free_start,
    input logic        [NUM_FREE_SRC-1:0][NCHUNK_W-1:0] free_count,
    input logic        [NUM_FREE_SRC-1:0][TENANT_W-1:0] free_tenant,
    input logic                                         detach_valid,
    input logic        [    VCHUNK_W-1:0]               detach_start,
    input logic        [    NCHUNK_W-1:0]               detach_count,
    input tenant_t                                      detach_tenant,
    input logic                                         loose_free_valid,
    input logic        [    PCHUNK_W-1:0]               loose_free_chunk,
    input tenant_t                                      loose_free_tenant
);

  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam int unsigned NUM_CHUNK = CFG.buf_lines / CFG.chunk_lines;
  localparam int unsigned NUM_VCHUNK = 2 * NUM_CHUNK;
  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned NUM_SLOT = CFG.num_slot;
  localparam int unsigned RELEASE_DEPTH = 4;

  // Outputs of one design
  typedef struct packed {
    logic                    piece_ready;
    logic [NUM_TENANT-1:0]   tenant_hold;
    logic                    grant_valid;
    dmov_piece_t             grant;
    logic                    grant_host_in;
    logic                    grant_media_in;
    logic                    grant_host_out;
    logic [VCHUNK_W-1:0]     grant_media_vbase;
    logic                    job_valid;
    dmov_job_t               job;
    logic [NUM_FREE_SRC-1:0] free_ready;
    logic                    detach_ready;
    logic                    detach_chunk_valid;
    logic [PCHUNK_W-1:0]     detach_chunk;
    logic                    loose_free_ready;
    logic                    map_write_en;
    logic [VCHUNK_W-1:0]     map_write_addr;
    logic [PCHUNK_W-1:0]     map_write_data;
    logic [VCHUNK_W-1:0]     map_tail;
    logic [VCHUNK_W:0]       map_filled;
  } outs_t;

  outs_t orig_out;
  outs_t mut_out;
  logic powered;
  logic reset_seen;
  logic settled;
  logic [NUM_SLOT-1:0] align_equal;
  logic [NUM_VCHUNK-1:0] map_equal;
  logic [RELEASE_DEPTH-1:0] release_equal;
  logic [NUM_CHUNK-1:0] list_equal;
  logic [NUM_TAG-1:0] record_equal;
  logic [NUM_TAG-1:0] next_equal;
  logic [NUM_TAG-1:0] charge_equal;
  logic [NUM_TENANT-1:0] tenant_unreset_equal;
  logic [NUM_TENANT-1:0] tenant_equal;
  logic unreset_equal;
  logic state_equal;

  fxn_dmov_alloc #(
      .CFG(CFG),
      .NUM_FREE_SRC(NUM_FREE_SRC)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx_slot),
      .ctx_data_aligned(ctx_data_aligned),
      .ctx_meta_offset(ctx_meta_offset),
      .ctx_strip(ctx_strip),
      .ctx_meta_sgl(ctx_meta_sgl),
      .ctx_data_sgl(ctx_data_sgl),
      .ctx_data_offset(ctx_data_offset),
      .land_done_valid(land_done_valid),
      .land_done_tag(land_done_tag),
      .piece_valid(piece_valid),
      .piece_ready(orig_out.piece_ready),
      .piece(piece),
      .sink_room(sink_room),
      .copy_room(copy_room),
      .credit_room(credit_room),
      .tenant_hold(orig_out.tenant_hold),
      .grant_valid(orig_out.grant_valid),
      .grant(orig_out.grant),
      .grant_host_in(orig_out.grant_host_in),
      .grant_media_in(orig_out.grant_media_in),
      .grant_host_out(orig_out.grant_host_out),
      .grant_media_vbase(orig_out.grant_media_vbase),
      .job_valid(orig_out.job_valid),
      .job(orig_out.job),
      .free_valid(free_valid),
      .free_ready(orig_out.free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant),
      .detach_valid(detach_valid),
      .detach_ready(orig_out.detach_ready),
      .detach_start(detach_start),
      .detach_count(detach_count),
      .detach_tenant(detach_tenant),
      .detach_chunk_valid(orig_out.detach_chunk_valid),
      .detach_chunk(orig_out.detach_chunk),
      .loose_free_valid(loose_free_valid),
      .loose_free_ready(orig_out.loose_free_ready),
      .loose_free_chunk(loose_free_chunk),
      .loose_free_tenant(loose_free_tenant),
      .map_write_en(orig_out.map_write_en),
      .map_write_addr(orig_out.map_write_addr),
      .map_write_data(orig_out.map_write_data),
      .map_tail(orig_out.map_tail),
      .map_filled(orig_out.map_filled)
  );

  fxn_dmov_alloc_mutant #(
      .CFG(CFG),
      .NUM_FREE_SRC(NUM_FREE_SRC)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx_slot),
      .ctx_data_aligned(ctx_data_aligned),
      .ctx_meta_offset(ctx_meta_offset),
      .ctx_strip(ctx_strip),
      .ctx_meta_sgl(ctx_meta_sgl),
      .ctx_data_sgl(ctx_data_sgl),
      .ctx_data_offset(ctx_data_offset),
      .land_done_valid(land_done_valid),
      .land_done_tag(land_done_tag),
      .piece_valid(piece_valid),
      .piece_ready(mut_out.piece_ready),
      .piece(piece),
      .sink_room(sink_room),
      .copy_room(copy_room),
      .credit_room(credit_room),
      .tenant_hold(mut_out.tenant_hold),
      .grant_valid(mut_out.grant_valid),
      .grant(mut_out.grant),
      .grant_host_in(mut_out.grant_host_in),
      .grant_media_in(mut_out.grant_media_in),
      .grant_host_out(mut_out.grant_host_out),
      .grant_media_vbase(mut_out.grant_media_vbase),
      .job_valid(mut_out.job_valid),
      .job(mut_out.job),
      .free_valid(free_valid),
      .free_ready(mut_out.free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant),
      .detach_valid(detach_valid),
      .detach_ready(mut_out.detach_ready),
      .detach_start(detach_start),
      .detach_count(detach_count),
      .detach_tenant(detach_tenant),
      .detach_chunk_valid(mut_out.detach_chunk_valid),
      .detach_chunk(mut_out.detach_chunk),
      .loose_free_valid(loose_free_valid),
      .loose_free_ready(mut_out.loose_free_ready),
      .loose_free_chunk(loose_free_chunk),
      .loose_free_tenant(loose_free_tenant),
      .map_write_en(mut_out.map_write_en),
      .map_write_addr(mut_out.map_write_addr),
      .map_write_data(mut_out.map_write_data),
      .map_tail(mut_out.map_tail),
      .map_filled(mut_out.map_filled)
  );

  // Mark power-up, and the settled cycles from the second after reset on
  initial powered = 1'b0;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
    reset_seen <= !rst_n;
  end

  assign settled = rst_n && !reset_seen;

  // Reset is asserted at power-up and may be asserted again at any time
  assume property (@(posedge clk) powered || !rst_n);

  // Tables and queue entries
  for (genvar e = 0; e < NUM_SLOT; e++) begin : g_align
    assign align_equal[e] = (u_orig.u_align_table.g_flops.storage[e] ==
        u_mut.u_align_table.g_flops.storage[e]);
  end

  for (genvar e = 0; e < NUM_VCHUNK; e++) begin : g_map
    assign map_equal[e] = (u_orig.u_release_map.g_flops.storage[e] ==
        u_mut.u_release_map.g_flops.storage[e]);
  end

  for (genvar e = 0; e < RELEASE_DEPTH; e++) begin : g_release
    assign release_equal[e] = (u_orig.u_release.g_flops.storage[e] ==
        u_mut.u_release.g_flops.storage[e]);
  end

  for (genvar e = 0; e < NUM_CHUNK; e++) begin : g_list
    assign list_equal[e] = (u_orig.u_free_list.g_flops.storage[e] ==
        u_mut.u_free_list.g_flops.storage[e]);
  end

  for (genvar e = 0; e < NUM_TAG; e++) begin : g_tag
    assign record_equal[e] = (u_orig.u_credit.u_records.g_flops.storage[e] ==
        u_mut.u_credit.u_records.g_flops.storage[e]);
    assign next_equal[e] = (u_orig.u_credit.u_next.g_flops.storage[e] ==
        u_mut.u_credit.u_next.g_flops.storage[e]);
    assign charge_equal[e] = (u_orig.u_credit.u_charges.g_flops.storage[e] ==
        u_mut.u_credit.u_charges.g_flops.storage[e]);
  end

  // Registers held per tenant
  for (genvar t = 0; t < NUM_TENANT; t++) begin : g_tenant
    assign tenant_unreset_equal[t] = (u_orig.u_credit.head_need[t] == u_mut.u_credit.head_need[t])
        && (u_orig.u_credit.head_charge[t] == u_mut.u_credit.head_charge[t])
        && (u_orig.u_credit.tail_tag[t] == u_mut.u_credit.tail_tag[t])
        && (u_orig.u_credit.head_tag[t] == u_mut.u_credit.head_tag[t])
        && (u_orig.u_credit.head_turns[t] == u_mut.u_credit.head_turns[t])
        && (u_orig.u_credit.last_charge[t] == u_mut.u_credit.last_charge[t]);
    assign tenant_equal[t] = (u_orig.tenant_kept[t] == u_mut.tenant_kept[t])
        && (u_orig.tenant_used[t] == u_mut.tenant_used[t])
        && (u_orig.u_credit.list_count[t] == u_mut.u_credit.list_count[t])
        && (u_orig.u_credit.land_count[t] == u_mut.u_credit.land_count[t])
        && (u_orig.u_credit.debt[t] == u_mut.u_credit.debt[t]);
  end

  // Registers without a reset
  assign unreset_equal = (&align_equal) && (&map_equal) && (&release_equal) && (&list_equal)
      && (&record_equal) && (&next_equal) && (&charge_equal) && (&tenant_unreset_equal)
      && (u_orig.align_read == u_mut.align_read)
      && (u_orig.release_chunk == u_mut.release_chunk)
      && (u_orig.grant_record == u_mut.grant_record)
      && (u_orig.u_credit.next_read == u_mut.u_credit.next_read)
      && (u_orig.u_credit.charge_read == u_mut.u_credit.charge_read)
      && (u_orig.a_carry == u_mut.a_carry)
      && (u_orig.b_carry == u_mut.b_carry)
      && (u_orig.c_carry == u_mut.c_carry)
      && (u_orig.d_carry == u_mut.d_carry)
      && (u_orig.b_md_product == u_mut.b_md_product)
      && (u_orig.b_offset_product == u_mut.b_offset_product)
      && (u_orig.b_md_lines == u_mut.b_md_lines)
      && (u_orig.b_block_lines == u_mut.b_block_lines)
      && (u_orig.b_host_in == u_mut.b_host_in)
      && (u_orig.b_data_spare == u_mut.b_data_spare)
      && (u_orig.b_meta_side == u_mut.b_meta_side)
      && (u_orig.c_meta_side == u_mut.c_meta_side)
      && (u_orig.c_meta_packed == u_mut.c_meta_packed)
      && (u_orig.c_layout == u_mut.c_layout)
      && (u_orig.c_data_chunks == u_mut.c_data_chunks)
      && (u_orig.c_data_offset == u_mut.c_data_offset)
      && (u_orig.c_data_length == u_mut.c_data_length)
      && (u_orig.c_meta_offset == u_mut.c_meta_offset)
      && (u_orig.c_meta_length == u_mut.c_meta_length)
      && (u_orig.d_data_chunks == u_mut.d_data_chunks)
      && (u_orig.d_layout == u_mut.d_layout)
      && (u_orig.d_need == u_mut.d_need)
      && (u_orig.d_meta_packed == u_mut.d_meta_packed)
      && (u_orig.d_meta_side == u_mut.d_meta_side)
      && (u_orig.d_data_offset == u_mut.d_data_offset)
      && (u_orig.d_data_length == u_mut.d_data_length)
      && (u_orig.d_meta_offset == u_mut.d_meta_offset)
      && (u_orig.d_meta_length == u_mut.d_meta_length)
      && (u_orig.d_turns == u_mut.d_turns)
      && (u_orig.d_charge == u_mut.d_charge)
      && (u_orig.job_held == u_mut.job_held)
      && (u_orig.read_vbase == u_mut.read_vbase)
      && (u_orig.grant_vbase == u_mut.grant_vbase)
      && (u_orig.walk_next == u_mut.walk_next)
      && (u_orig.walk_left == u_mut.walk_left)
      && (u_orig.walk_detach == u_mut.walk_detach)
      && (u_orig.release_vchunk == u_mut.release_vchunk)
      && (u_orig.taken_count == u_mut.taken_count)
      && (u_orig.taken_tenant == u_mut.taken_tenant)
      && (u_orig.taken_loose_tenant == u_mut.taken_loose_tenant)
      && (u_orig.u_credit.read_tag == u_mut.u_credit.read_tag)
      && (u_orig.u_credit.read_tenant == u_mut.u_credit.read_tenant)
      && (u_orig.u_credit.load_tenant == u_mut.u_credit.load_tenant)
      && (u_orig.u_credit.head_copy == u_mut.u_credit.head_copy);

  // Every register but push_detach
  assign state_equal = unreset_equal && (&tenant_equal)
      && (u_orig.a_valid == u_mut.a_valid)
      && (u_orig.b_valid == u_mut.b_valid)
      && (u_orig.c_valid == u_mut.c_valid)
      && (u_orig.d_valid == u_mut.d_valid)
      && (u_orig.job_valid == u_mut.job_valid)
      && (u_orig.u_free_arb.mask == u_mut.u_free_arb.mask)
      && (u_orig.u_release.accepting == u_mut.u_release.accepting)
      && (u_orig.u_release.count == u_mut.u_release.count)
      && (u_orig.u_release.g_flops.write_ptr == u_mut.u_release.g_flops.write_ptr)
      && (u_orig.u_release.g_flops.read_ptr == u_mut.u_release.g_flops.read_ptr)
      && (u_orig.walk_valid == u_mut.walk_valid)
      && (u_orig.release_push == u_mut.release_push)
      && (u_orig.taken_free == u_mut.taken_free)
      && (u_orig.taken_detach == u_mut.taken_detach)
      && (u_orig.taken_loose == u_mut.taken_loose)
      && (u_orig.u_free_list.accepting == u_mut.u_free_list.accepting)
      && (u_orig.u_free_list.count == u_mut.u_free_list.count)
      && (u_orig.u_free_list.g_flops.write_ptr == u_mut.u_free_list.g_flops.write_ptr)
      && (u_orig.u_free_list.g_flops.read_ptr == u_mut.u_free_list.g_flops.read_ptr)
      && (u_orig.free_total == u_mut.free_total)
      && (u_orig.vring_head == u_mut.vring_head)
      && (u_orig.vring_tail == u_mut.vring_tail)
      && (u_orig.fill_ptr == u_mut.fill_ptr)
      && (u_orig.fresh_count == u_mut.fresh_count)
      && (u_orig.vchunk_released == u_mut.vchunk_released)
      && (u_orig.u_credit.read_valid == u_mut.u_credit.read_valid)
      && (u_orig.u_credit.read_load == u_mut.u_credit.read_load)
      && (u_orig.u_credit.grant_valid == u_mut.u_credit.grant_valid)
      && (u_orig.u_credit.load_valid == u_mut.u_credit.load_valid)
      && (u_orig.u_credit.copy_recent == u_mut.u_credit.copy_recent)
      && (u_orig.u_credit.head_ok == u_mut.u_credit.head_ok)
      && (u_orig.u_credit.backlog == u_mut.u_credit.backlog)
      && (u_orig.u_credit.release_valid == u_mut.u_credit.release_valid)
      && (u_orig.u_credit.fit == u_mut.u_credit.fit)
      && (u_orig.u_credit.starved == u_mut.u_credit.starved)
      && (u_orig.u_credit.holds == u_mut.u_credit.holds)
      && (u_orig.u_credit.u_pick.mask == u_mut.u_credit.u_pick.mask)
      && (u_orig.u_credit.u_reserve.mask == u_mut.u_credit.u_reserve.mask)
      && (u_orig.u_credit.reserve_valid == u_mut.u_credit.reserve_valid)
      && (u_orig.u_credit.reserve_tenant == u_mut.u_credit.reserve_tenant)
      && (u_orig.u_credit.reserve_need == u_mut.u_credit.reserve_need)
      && (u_orig.u_credit.served == u_mut.u_credit.served);

  // Both designs power up in the same state
  assume property (@(posedge clk) powered || unreset_equal);

  // The two designs hold the same registers, and push_detach as well once settled
  assert property (@(posedge clk) state_equal);
  assert property (@(posedge clk) !settled || (u_orig.push_detach == u_mut.push_detach));

  // The outputs match in every cycle
  assert property (@(posedge clk) orig_out == mut_out);

endmodule
