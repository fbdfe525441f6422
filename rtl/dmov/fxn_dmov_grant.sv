// Data mover grant and piece queues

module fxn_dmov_grant
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag),
    // Sources that free chunks from outside this stage: host-in, media-out, host-out, Compare, list
    localparam int unsigned FREE_PORTS = 5,
    localparam int unsigned PIECE_DEPTH = 512,
    localparam int unsigned PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input ns_cfg_t ns_cfg[CFG.num_ns],
    input tenant_cfg_t tenant_cfg[CFG.num_tenant],
    // Context broadcast
    input logic ctx_valid,
    input CTX_T ctx,
    output logic ctx_strip,
    // Pieces from the tracker
    input logic piece_valid,
    output logic piece_ready,
    input PIECE_T piece,
    // Credit grants reported to the tracker
    output logic credit_valid,
    output piece_credit_t credit,
    input logic credit_room,
    output logic [CFG.num_tenant-1:0] tenant_hold,
    // Protection settings of each piece
    input logic verify_slot_request,
    output logic pi_ctl_valid,
    output logic pi_set_valid,
    output tag_t pi_set_tag,
    output pi_ctl_t pi_set_ctl,
    // Copy destination pieces and their staging regions
    output logic copy_piece_valid,
    output copy_piece_t copy_piece,
    input logic copy_piece_room,
    input logic copy_stage_valid,
    output logic copy_stage_ready,
    input copy_stage_t copy_stage,
    // Granted pieces toward the landing stages
    output logic grant_valid,
    output logic grant_media_in,
    output logic [TAG_AW-1:0] grant_tag,
    output logic min_write_en,
    output logic [TAG_AW-1:0] min_write_tag,
    output logic [VCHUNK_W-1:0] min_write_vbase,
    output logic min_write_lba_4k,
    output logic write_piece_valid,
    input logic write_piece_take,
    output dmov_piece_t write_piece,
    output logic read_piece_valid,
    input logic read_piece_take,
    output dmov_piece_t read_piece,
    output logic job_valid,
    input logic job_take,
    output dmov_job_t job,
    // Landing events of host-data pieces, for their tenants' landing counts
    input logic land_done_valid,
    input tag_t land_done_tag,
    // Media beats taken and written, and host-in records, for staged Copy records
    input logic mbeat_valid,
    input logic mbeat_ready,
    input logic land_commit,
    input logic landed_write_en,
    output logic stage_write_en,
    output logic [TAG_AW-1:0] stage_write_tag,
    output dmov_landed_t stage_write_data,
    // Zero pieces, their records toward media-out, and the events of both
    output logic zero_record_valid,
    input logic zero_record_ready,
    output logic [TAG_AW-1:0] zero_record_tag,
    output dmov_landed_t zero_record,
    input logic mout_sent_valid,
    output logic mout_sent_ready,
    input piece_evt_t mout_sent,
    output logic mout_evt_valid,
    input logic mout_evt_ready,
    output piece_evt_t mout_evt,
    // Chunk release
    input logic [FREE_PORTS-1:0] free_valid,
    output logic [FREE_PORTS-1:0] free_ready,
    input logic [FREE_PORTS-1:0][VCHUNK_W-1:0] free_start,
    input logic [FREE_PORTS-1:0][DMOV_NCHUNK_W-1:0] free_count,
    input logic [FREE_PORTS-1:0][TENANT_W-1:0] free_tenant,
    input logic detach_valid,
    output logic detach_ready,
    input logic [VCHUNK_W-1:0] detach_start,
    input logic [DMOV_NCHUNK_W-1:0] detach_count,
    input tenant_t detach_tenant,
    output logic detach_chunk_valid,
    output logic [PCHUNK_W-1:0] detach_chunk,
    input logic loose_free_valid,
    output logic loose_free_ready,
    input logic [PCHUNK_W-1:0] loose_free_chunk,
    input tenant_t loose_free_tenant,
    // Chunk map
    output logic map_write_en,
    output logic [VCHUNK_W-1:0] map_write_addr,
    output logic [PCHUNK_W-1:0] map_write_data,
    output logic [VCHUNK_W-1:0] map_tail,
    output logic [VCHUNK_W:0] map_filled
);

  // Credit and chunk allocation, with the Copy engine's staging frees as the last source
  localparam int unsigned NUM_FREE_SRC = FREE_PORTS + 1;
  localparam int unsigned SINK_SLACK = 7;
  localparam int unsigned LAND_SEQ_W = 16;

  dmov_piece_t granted;
  logic grant_host_in;
  logic grant_host_out;
  logic [VCHUNK_W-1:0] grant_media_vbase;
  logic queue_valid;
  logic queue_host_in;
  logic queue_host_out;
  dmov_piece_t queue_held;
  dmov_piece_t queue_piece;
  logic alloc_job_valid;
  dmov_job_t alloc_job;
  logic sink_room;
  logic [NUM_FREE_SRC-1:0] all_free_valid;
  logic [NUM_FREE_SRC-1:0] all_free_ready;
  logic [NUM_FREE_SRC-1:0][VCHUNK_W-1:0] all_free_start;
  logic [NUM_FREE_SRC-1:0][DMOV_NCHUNK_W-1:0] all_free_count;
  logic [NUM_FREE_SRC-1:0][TENANT_W-1:0] all_free_tenant;
  logic alloc_piece_valid;
  logic alloc_piece_ready;
  logic credit_piece_valid;
  logic credit_piece_ready;
  logic zero_piece;
  logic zero_piece_ready;
  logic stage_land;
  logic stage_record;
  logic stage_free;
  logic [LAND_SEQ_W-1:0] land_take_seq;
  logic [LAND_SEQ_W-1:0] land_commit_seq;
  logic [LAND_SEQ_W-1:0] record_stamp;
  logic [LAND_SEQ_W-1:0] record_gap;
  logic record_stamped;
  logic record_landed;
  logic [PIECE_COUNT_W-1:0] write_piece_count;
  logic [PIECE_COUNT_W-1:0] read_piece_count;
  logic [PIECE_COUNT_W-1:0] job_count;
  logic write_piece_in_ready;
  logic read_piece_in_ready;
  logic job_in_ready;

  fxn_dmov_alloc #(
      .CFG(CFG),
      .NUM_FREE_SRC(NUM_FREE_SRC)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx_slot(ctx.slot),
      .ctx_data_aligned((ctx.psdt == PSDT_PRP) && (ctx.prp1[5:0] == '0)),
      .ctx_meta_offset(ctx.mptr[11:0]),
      .ctx_strip(ctx_strip),
      .ctx_meta_sgl(ctx.psdt == PSDT_SGL_META),
      .ctx_data_sgl(ctx.psdt != PSDT_PRP),
      .ctx_data_offset(ctx.prp1[11:0]),
      .land_done_valid(land_done_valid),
      .land_done_tag(land_done_tag),
      .piece_valid(credit_piece_valid),
      .piece_ready(credit_piece_ready),
      .piece(piece),
      .sink_room(sink_room),
      .copy_room(copy_piece_room),
      .credit_room(credit_room),
      .tenant_hold(tenant_hold),
      .grant_valid(grant_valid),
      .grant(granted),
      .grant_host_in(grant_host_in),
      .grant_media_in(grant_media_in),
      .grant_host_out(grant_host_out),
      .grant_media_vbase(grant_media_vbase),
      .job_valid(alloc_job_valid),
      .job(alloc_job),
      .free_valid(all_free_valid),
      .free_ready(all_free_ready),
      .free_start(all_free_start),
      .free_count(all_free_count),
      .free_tenant(all_free_tenant),
      .detach_valid(detach_valid),
      .detach_ready(detach_ready),
      .detach_start(detach_start),
      .detach_count(detach_count),
      .detach_tenant(detach_tenant),
      .detach_chunk_valid(detach_chunk_valid),
      .detach_chunk(detach_chunk),
      .loose_free_valid(loose_free_valid),
      .loose_free_ready(loose_free_ready),
      .loose_free_chunk(loose_free_chunk),
      .loose_free_tenant(loose_free_tenant),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled)
  );

  // Pass on the grant to the landing stages
  assign grant_tag = granted.tag[TAG_AW-1:0];

  // Report each grant to the tracker
  assign credit_valid = grant_valid;
  assign credit.tag = granted.tag;
  assign credit.tenant = granted.tenant;
  assign credit.op = granted.op;

  // Tell the Copy engine where each destination piece stages its blocks
  assign copy_piece_valid = grant_valid && (granted.op == POP_COPY_WRITE);
  assign copy_piece.tag = granted.tag;
  assign copy_piece.slot = granted.slot;
  assign copy_piece.tenant = granted.tenant;
  assign copy_piece.vbase = COPY_VCHUNK_W'(granted.vbase);
  assign copy_piece.chunks = CHUNK_W'(granted.chunks);
  assign copy_piece.blocks = COPY_NBLK_W'(granted.blocks);
  assign copy_piece.lba_4k = granted.lba_4k;

  // Serve the engine's staging requests in cycles the data mover leaves free
  assign stage_land = copy_stage_valid && (copy_stage.kind == STAGE_LAND);
  assign stage_record = copy_stage_valid && (copy_stage.kind == STAGE_RECORD);
  assign stage_free = copy_stage_valid && (copy_stage.kind == STAGE_FREE);
  assign copy_stage_ready = (stage_land && !(grant_valid && grant_media_in)) ||
      (stage_record && record_landed && !landed_write_en) ||
      (stage_free && all_free_ready[FREE_PORTS]);

  // Record a staged piece only once every media beat taken before its request is in the buffer,
  // so its write never streams a line that is still on its way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_take_seq   <= '0;
      land_commit_seq <= '0;
      record_stamped  <= 1'b0;
    end else begin
      if (mbeat_valid && mbeat_ready) begin
        land_take_seq <= land_take_seq + 1'b1;
      end
      if (land_commit) begin
        land_commit_seq <= land_commit_seq + 1'b1;
      end
      if (stage_record && copy_stage_ready) begin
        record_stamped <= 1'b0;
      end else if (stage_record) begin
        record_stamped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_record && !record_stamped) begin
      record_stamp <= land_take_seq;
    end
  end

  assign record_gap = record_stamp - land_commit_seq;
  assign record_landed = record_stamped && ((record_gap == '0) || record_gap[LAND_SEQ_W-1]);

  assign min_write_en = (grant_valid && grant_media_in) || stage_land;
  assign min_write_tag = (grant_valid && grant_media_in) ? granted.tag[TAG_AW-1:0] :
      copy_stage.tag[TAG_AW-1:0];
  assign min_write_vbase = (grant_valid && grant_media_in) ? grant_media_vbase :
      VCHUNK_W'(copy_stage.vbase);
  assign min_write_lba_4k = (grant_valid && grant_media_in) ? granted.lba_4k : copy_stage.lba_4k;

  always_comb begin
    stage_write_data = '0;
    stage_write_data.vbase = DMOV_VCHUNK_W'(copy_stage.vbase);
    stage_write_data.chunks = DMOV_NCHUNK_W'(copy_stage.chunks);
    stage_write_data.data_chunks = DMOV_NCHUNK_W'(copy_stage.chunks);
    stage_write_data.blocks = DMOV_NBLK_W'(copy_stage.blocks);
    stage_write_data.lba_4k = copy_stage.lba_4k;
    stage_write_data.tenant = copy_stage.tenant;
    stage_write_data.raw = 1'b1;
  end

  assign stage_write_en = stage_record && !landed_write_en;
  assign stage_write_tag = copy_stage.tag[TAG_AW-1:0];

  // Add the staging frees to the sources of the allocator
  assign all_free_valid = {stage_free, free_valid};
  assign all_free_start = {VCHUNK_W'(copy_stage.vbase), free_start};
  assign all_free_count = {DMOV_NCHUNK_W'(copy_stage.chunks), free_count};
  assign all_free_tenant = {copy_stage.tenant, free_tenant};
  assign free_ready = all_free_ready[FREE_PORTS-1:0];

  // Take pieces of zero blocks apart, because they need no credit and no host data
  assign zero_piece = (piece.op == POP_ZEROES_PI);
  assign credit_piece_valid = alloc_piece_valid && !zero_piece;
  assign alloc_piece_ready = zero_piece ? zero_piece_ready : credit_piece_ready;

  fxn_dmov_zero #(
      .CFG(CFG),
      .PIECE_T(PIECE_T)
  ) u_zero (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .piece_valid(alloc_piece_valid && zero_piece),
      .piece_ready(zero_piece_ready),
      .piece(piece),
      .record_valid(zero_record_valid),
      .record_ready(zero_record_ready),
      .record_tag(zero_record_tag),
      .record(zero_record),
      .sent_valid(mout_sent_valid),
      .sent_ready(mout_sent_ready),
      .sent(mout_sent),
      .evt_valid(mout_evt_valid),
      .evt_ready(mout_evt_ready),
      .evt(mout_evt)
  );

  // Protection settings by slot and tag
  fxn_dmov_pictl #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T)
  ) u_pictl (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(ctx_strip),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .alloc_piece_valid(alloc_piece_valid),
      .alloc_piece_ready(alloc_piece_ready),
      .slot_request(verify_slot_request),
      .ctl_valid(pi_ctl_valid),
      .read_ctl_valid(pi_set_valid),
      .ctl_tag(pi_set_tag),
      .ctl(pi_set_ctl)
  );

  // Queue granted pieces a cycle after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= 1'b0;
      queue_host_in <= 1'b0;
      queue_host_out <= 1'b0;
    end else begin
      queue_valid <= grant_valid && (grant_host_in || grant_host_out);
      queue_host_in <= grant_valid && grant_host_in;
      queue_host_out <= grant_valid && grant_host_out;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      queue_held <= granted;
    end
  end

  assign queue_piece = queue_held;

  // Keep room for every piece still in the allocator's sizing stages
  assign sink_room = (write_piece_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK)) &&
      (read_piece_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK)) &&
      (job_count <= PIECE_COUNT_W'(PIECE_DEPTH - SINK_SLACK));

  // Queue granted pieces per direction
  fxn_lib_fifo #(
      .T(dmov_piece_t),
      .DEPTH(PIECE_DEPTH)
  ) u_write_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_valid && queue_host_in),
      .in_ready(write_piece_in_ready),
      .in_data(queue_piece),
      .out_valid(write_piece_valid),
      .out_ready(write_piece_take),
      .out_data(write_piece),
      .count(write_piece_count)
  );

  fxn_lib_fifo #(
      .T(dmov_piece_t),
      .DEPTH(PIECE_DEPTH)
  ) u_read_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_valid && queue_host_out),
      .in_ready(read_piece_in_ready),
      .in_data(queue_piece),
      .out_valid(read_piece_valid),
      .out_ready(read_piece_take),
      .out_data(read_piece),
      .count(read_piece_count)
  );

  // Hold as many jobs as pieces, so credit and media reads run ahead of a slow list read
  fxn_lib_fifo #(
      .T(dmov_job_t),
      .DEPTH(PIECE_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_job_valid),
      .in_ready(job_in_ready),
      .in_data(alloc_job),
      .out_valid(job_valid),
      .out_ready(job_take),
      .out_data(job),
      .count(job_count)
  );

  logic unused_stage;
  assign unused_stage = ^copy_stage.blocks;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> write_piece_in_ready && read_piece_in_ready)
  else $error("fxn_dmov_grant: granted piece finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) copy_stage_valid && !copy_stage_ready |=>
      copy_stage_valid && $stable(
      copy_stage
  ))
  else $error("fxn_dmov_grant: staging request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_job_valid |-> job_in_ready)
  else $error("fxn_dmov_grant: granted piece finds a full queue");
`endif

endmodule
