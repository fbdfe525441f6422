// Copy source walk

module fxn_cvs_walk
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL
) (
    input  logic              clk,
    input  logic              rst_n,
    input  ns_cfg_t           ns_cfg       [CFG.num_ns],
    // Copies whose list passed its checks
    input  logic              init_valid,
    output logic              init_ready,
    input  fxn_cvs_pkg::walk_init_t init,
    // Destination pieces granted their staging credit
    input  logic              piece_valid,
    input  copy_piece_t       piece,
    output logic              piece_room,
    // Descriptors
    output logic              desc_req_valid,
    input  logic              desc_req_ready,
    output fxn_cvs_pkg::desc_req_t desc_req,
    input  logic              desc_valid,
    output logic              desc_ready,
    input  fxn_cvs_pkg::desc_t desc,
    // Source reads
    output logic              stage_valid,
    input  logic              stage_ready,
    output copy_stage_t       stage,
    output logic              pi_set_valid,
    input  logic              pi_set_ready,
    output pi_set_t           pi_set,
    output logic              acq_valid,
    input  logic              acq_ready,
    output lock_acq_t         acq,
    output logic              rel_valid,
    input  logic              rel_ready,
    output lock_rel_t         rel,
    output logic              cmd_valid,
    input  logic              cmd_ready,
    output med_cmd_t          cmd,
    input  logic              note_valid,
    output logic              note_ready,
    input  copy_note_t        note,
    // Staged pieces and the next piece of each Copy
    output logic              step_valid,
    input  logic              step_ready,
    output copy_step_t        step,
    output logic              resume_valid,
    input  logic              resume_ready,
    output copy_go_t          resume
);

  import fxn_cvs_pkg::*;

  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned NS_AW = (CFG.num_ns > 1) ? $clog2(CFG.num_ns) : 1;
  localparam int unsigned START_DEPTH = 32;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  // Events in the pipeline, each of which may add one entry to every output queue
  localparam int unsigned IN_FLIGHT = 6;
  // Stages ahead of the record write that an event of the same Copy must not meet
  localparam int unsigned BUSY_STAGES = 4;
  localparam int unsigned GRANULE_W = NSZE_W;
  localparam int unsigned FOLD_PARTS = (GRANULE_W + BUCKET_W - 1) / BUCKET_W;
  localparam int unsigned REF_LOW_W = PI_REF_W / 2;
  localparam status_t STATUS_LBA_RANGE = make_status(SCT_GENERIC, SC_LBA_RANGE, 1'b1);

  typedef enum logic [2:0] {
    EVENT_INIT = 3'd0,
    EVENT_START = 3'd1,
    EVENT_DESC = 3'd2,
    EVENT_GRANT = 3'd3,
    EVENT_DONE = 3'd4
  } event_e;

  typedef enum logic [2:0] {
    ACT_NONE = 3'd0,
    ACT_DESC = 3'd1,
    ACT_PLAN = 3'd2,
    ACT_READ = 3'd3,
    ACT_FINISH = 3'd4
  } action_e;

  typedef struct packed {
    event_e kind;
    slot_t slot;
    tag_t tag;
    walk_init_t init;
    copy_piece_t piece;
    desc_t desc;
    status_t status;
  } event_t;

  // Event intake
  logic start_out_valid;
  logic start_pop;
  copy_piece_t start_head;
  logic [$clog2(START_DEPTH + 1)-1:0] start_count;
  logic unused_start_ready;
  logic room;
  logic s0_slot_known;
  slot_t busy_slot[BUSY_STAGES];
  logic [BUSY_STAGES-1:0] busy_valid;
  logic init_clash;
  logic start_clash;
  logic desc_clash;
  logic [3:0] source_request;
  logic [3:0] source_grant;
  logic [1:0] unused_source_index;
  logic unused_source_valid;
  event_t next_event;

  // Pipeline
  logic s0_valid;
  event_t s0_event;
  logic s1_valid;
  event_t s1_event;
  slot_t s1_slot;
  walk_ctx_t s2_read;
  walk_ctx_t s2_ctx;
  action_e s2_action;
  logic s2_fail;
  logic s3_valid;
  slot_t s3_slot;
  walk_ctx_t s3_ctx;
  action_e s3_action;
  logic s3_fail;
  logic s3_done;
  tag_t s3_tag;
  lba_t s3_source;
  logic [31:0] s3_granule_offset;
  logic [31:0] s3_granule_size;
  logic [GRANULE_W-1:0] s3_granule;
  blkcnt_t s3_range_left;
  logic [COPY_NBLK_W-1:0] s3_piece_left;
  logic s3_last;
  logic [REF_LOW_W:0] s3_ref_low;
  logic s3d_valid;
  slot_t s3d_slot;
  walk_ctx_t s3d_ctx;
  action_e s3d_action;
  logic s3d_fail;
  logic s3d_done;
  tag_t s3d_tag;
  lba_t s3d_source;
  blkcnt_t s3d_range_left;
  logic [COPY_NBLK_W-1:0] s3d_piece_left;
  logic s3d_last;
  logic [REF_LOW_W:0] s3d_ref_low;
  logic [GRANULE_W-1:0] s3d_granule;
  logic [NS_AW-1:0] s3d_ns;
  ns_cfg_t s3d_ns_cfg;
  logic [31:0] s3d_edge;
  logic s4_valid;
  slot_t s4_slot;
  walk_ctx_t s4_ctx;
  logic [NS_AW-1:0] s4_ns;
  ns_cfg_t s3_ns_cfg;
  logic [NS_AW-1:0] s3_ns;
  logic [GRANULE_W:0] s3_from_nabo;
  tag_t map_slot_tag;
  slot_t map_read;

  // Decisions of the last stage
  logic [31:0] edge_blocks;
  logic [COPY_NBLK_W-1:0] read_blocks;
  bucket_t read_bucket;
  pi_ctl_t read_ctl;
  pi_ctl_t check_ctl;
  blkcnt_t check_index;
  walk_ctx_t s3_write;
  logic push_desc;
  logic push_setup;
  logic push_cmd;
  logic push_rel;
  logic push_finish;
  logic push_resume;
  desc_req_t desc_entry;
  setup_t setup_entry;
  med_cmd_t cmd_entry;
  lock_rel_t rel_entry;
  finish_t finish_entry;
  copy_go_t resume_entry;
  logic [OUT_COUNT_W-1:0] desc_count;
  logic [OUT_COUNT_W-1:0] setup_count;
  logic [OUT_COUNT_W-1:0] cmd_count;
  logic [OUT_COUNT_W-1:0] rel_count;
  logic [OUT_COUNT_W-1:0] finish_count;
  logic [OUT_COUNT_W-1:0] resume_count;
  logic [5:0] unused_ready;

  // Hash a granule index into the namespace's own bucket range, as the tracker does
  function automatic bucket_t bucket_of(input logic [GRANULE_W-1:0] granule, input bucket_t base,
                                        input logic [3:0] shift);
    logic [FOLD_PARTS*BUCKET_W-1:0] padded;
    bucket_t fold;
    bucket_t mask;
    padded = (FOLD_PARTS * BUCKET_W)'(granule);
    fold   = '0;
    for (int i = 0; i < FOLD_PARTS; i++) begin
      fold = fold ^ padded[i*BUCKET_W+:BUCKET_W];
    end
    mask = (shift >= 4'(BUCKET_W)) ? '1 : bucket_t'((BUCKET_W + 1)'(1) << shift) - 1'b1;
    return base + (fold & mask);
  endfunction

  // Queue granted pieces, which can't wait
  fxn_lib_fifo #(
      .T(copy_piece_t),
      .DEPTH(START_DEPTH)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_valid),
      .in_ready(unused_start_ready),
      .in_data(piece),
      .out_valid(start_out_valid),
      .out_ready(start_pop),
      .out_data(start_head),
      .count(start_count)
  );

  // Keep room for a piece granted in this cycle and one in the next, before the count shows them
  assign piece_room = (start_count <= ($clog2(START_DEPTH + 1))'(START_DEPTH - 2));

  // Take one event a cycle while every output queue has room for all events in flight
  assign room = (desc_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT)) &&
      (setup_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT)) &&
      (cmd_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT)) &&
      (rel_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT)) &&
      (finish_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT)) &&
      (resume_count <= OUT_COUNT_W'(OUT_DEPTH - IN_FLIGHT));

  // Collect the slots of the events still ahead of their record write. A note finds its slot only
  // in s0, so s0 is compared for other events alone. A note answers a command that its Copy pushed
  // from the last stage, so it can't meet an earlier event of that Copy.
  assign s0_slot_known = s0_valid && (s0_event.kind != EVENT_GRANT) &&
      (s0_event.kind != EVENT_DONE);
  assign busy_slot[0] = s0_event.slot;
  assign busy_slot[1] = s1_event.slot;
  assign busy_slot[2] = s3_slot;
  assign busy_slot[3] = s3d_slot;
  assign busy_valid = {s3d_valid, s3_valid, s1_valid, s0_slot_known};

  // Hold an event whose Copy already has one in those stages
  always_comb begin
    init_clash  = 1'b0;
    start_clash = 1'b0;
    desc_clash  = 1'b0;
    for (int stage_index = 0; stage_index < BUSY_STAGES; stage_index++) begin
      init_clash |= busy_valid[stage_index] && (busy_slot[stage_index] == init.slot);
      start_clash |= busy_valid[stage_index] && (busy_slot[stage_index] == start_head.slot);
      desc_clash |= busy_valid[stage_index] && (busy_slot[stage_index] == desc.slot);
    end
  end

  // Take a waiting walk start ahead of every piece, which may be its own first piece
  assign source_request = {
    note_valid,
    desc_valid && !desc_clash,
    start_out_valid && !start_clash && !init_valid,
    init_valid && !init_clash
  } & {4{room}};

  fxn_lib_rr_arb #(
      .N(4)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .request(source_request),
      .advance(1'b1),
      .grant(source_grant),
      .grant_index(unused_source_index),
      .grant_valid(unused_source_valid)
  );

  assign init_ready = source_grant[0];
  assign start_pop = source_grant[1];
  assign desc_ready = source_grant[2];
  assign note_ready = source_grant[3];

  always_comb begin
    next_event = '0;
    next_event.init = init;
    next_event.piece = start_head;
    next_event.desc = desc;
    next_event.status = note.status;
    next_event.tag = note.tag;
    if (source_grant[0]) begin
      next_event.kind = EVENT_INIT;
      next_event.slot = init.slot;
    end else if (source_grant[1]) begin
      next_event.kind = EVENT_START;
      next_event.slot = start_head.slot;
      next_event.tag = start_head.tag;
    end else if (source_grant[2]) begin
      next_event.kind = EVENT_DESC;
      next_event.slot = desc.slot;
    end else begin
      next_event.kind = note.grant ? EVENT_GRANT : EVENT_DONE;
    end
  end

  // Find the slot of a note's tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s3_valid <= 1'b0;
      s3d_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s0_valid <= source_grant != '0;
      s1_valid <= s0_valid;
      s3_valid <= s1_valid;
      s3d_valid <= s3_valid;
      s4_valid <= s3d_valid;
    end
  end

  always_ff @(posedge clk) begin
    s0_event <= next_event;
  end

  assign map_slot_tag = s4_ctx.tag;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(SLOT_W)
  ) u_tag_slot (
      .clk(clk),
      .write_en(s0_valid && (s0_event.kind == EVENT_START)),
      .write_addr(TAG_AW'(s0_event.tag)),
      .write_data(s0_event.slot),
      .read_en(source_grant[3]),
      .read_addr(TAG_AW'(note.tag)),
      .read_data(map_read)
  );

  // Read the Copy's walk record
  assign s1_slot = ((s0_event.kind == EVENT_GRANT) || (s0_event.kind == EVENT_DONE)) ? map_read :
      s0_event.slot;

  always_ff @(posedge clk) begin
    s1_event <= s0_event;
    s1_event.slot <= s1_slot;
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(walk_ctx_t))
  ) u_ctx (
      .clk(clk),
      .write_en(s4_valid),
      .write_addr(SLOT_AW'(s4_slot)),
      .write_data(s4_ctx),
      .read_en(s0_valid),
      .read_addr(SLOT_AW'(s1_slot)),
      .read_data(s2_read)
  );

  // Apply the event to the record, a cycle after the read
  always_comb begin
    s2_ctx = s2_read;
    s2_action = ACT_NONE;
    s2_fail = 1'b0;
    case (s1_event.kind)
      EVENT_INIT: begin
        s2_ctx = '0;
        s2_ctx.info = s1_event.init.info;
      end
      EVENT_START: begin
        s2_ctx.tag = s1_event.piece.tag;
        s2_ctx.tenant = s1_event.piece.tenant;
        s2_ctx.vbase = s1_event.piece.vbase;
        s2_ctx.chunks = s1_event.piece.chunks;
        s2_ctx.blocks = s1_event.piece.blocks;
        s2_ctx.lba_4k = s1_event.piece.lba_4k;
        s2_ctx.pos = '0;
        s2_ctx.range_start = '0;
        s2_ctx.low_range = RANGE_IDX_W'(s2_read.range);
        s2_action = s2_read.have_range ? ACT_PLAN : ACT_DESC;
      end
      EVENT_DESC: begin
        s2_ctx.have_range = 1'b1;
        s2_ctx.used = '0;
        s2_ctx.source = s1_event.desc.source;
        s2_action = ACT_PLAN;
      end
      EVENT_GRANT: begin
        s2_action = ACT_READ;
      end
      default: begin
        if (s1_event.status != STATUS_SUCCESS) begin
          s2_fail = 1'b1;
          s2_ctx.fail_status = s1_event.status;
          s2_action = ACT_FINISH;
        end else begin
          s2_ctx.pos = s2_read.pos + s2_read.read_blocks;
          s2_ctx.used = s2_read.used + blkcnt_t'(s2_read.read_blocks);
          if (s2_read.used + blkcnt_t'(s2_read.read_blocks) == s2_read.source.blocks) begin
            s2_ctx.have_range = 1'b0;
            s2_ctx.range = s2_read.range + 1'b1;
            s2_ctx.range_start = s2_read.pos + s2_read.read_blocks;
          end
          if (s2_read.pos + s2_read.read_blocks == s2_read.blocks) begin
            s2_action = ACT_FINISH;
          end else if (s2_read.used + blkcnt_t'(s2_read.read_blocks) == s2_read.source.blocks) begin
            s2_action = ACT_DESC;
          end else begin
            s2_action = ACT_PLAN;
          end
        end
      end
    endcase
  end

  // Place the next source read and the piece within the Copy
  assign s3_ns = NS_AW'(s3_ctx.info.ns);
  assign s3_ns_cfg = ns_cfg[s3_ns];

  always_ff @(posedge clk) begin
    s3_slot <= s1_event.slot;
    s3_ctx <= s2_ctx;
    s3_action <= s2_action;
    s3_fail <= s2_fail;
    s3_done <= (s1_event.kind == EVENT_DONE);
    s3_tag <= s2_ctx.tag;
    s3_source <= s2_ctx.source.slba + lba_t'(s2_ctx.used);
    s3_range_left <= s2_ctx.source.blocks - s2_ctx.used;
    s3_piece_left <= s2_ctx.blocks - s2_ctx.pos;
    s3_last <= (s2_ctx.planned + blkcnt_t'(s2_ctx.blocks)) == s2_ctx.info.dest_blocks;
    s3_ref_low <= {1'b0, s2_ctx.source.ref_tag[REF_LOW_W-1:0]} + (REF_LOW_W + 1)'(s2_ctx.used);
  end

  assign s3_granule_size = 32'h1 << s3_ns_cfg.granule_shift;
  assign s3_granule_offset = (s3_source[31:0] - 32'(s3_ns_cfg.nabo)) & (s3_granule_size - 32'h1);
  assign s3_from_nabo = {1'b0, s3_source[GRANULE_W-1:0]} - (GRANULE_W + 1)'(s3_ns_cfg.nabo);
  assign s3_granule = GRANULE_W'($signed(s3_from_nabo) >>> s3_ns_cfg.granule_shift);

  // Count blocks to the source granule edge
  assign edge_blocks = s3_granule_size - s3_granule_offset;

  // Register the granule figures ahead of the decision
  assign s3d_ns_cfg = ns_cfg[s3d_ns];

  always_ff @(posedge clk) begin
    s3d_slot <= s3_slot;
    s3d_ctx <= s3_ctx;
    s3d_action <= s3_action;
    s3d_fail <= s3_fail;
    s3d_done <= s3_done;
    s3d_tag <= s3_tag;
    s3d_source <= s3_source;
    s3d_range_left <= s3_range_left;
    s3d_piece_left <= s3_piece_left;
    s3d_last <= s3_last;
    s3d_ref_low <= s3_ref_low;
    s3d_granule <= s3_granule;
    s3d_ns <= s3_ns;
    s3d_edge <= edge_blocks;
  end

  // Read up to the nearest of the range end, the piece end and the source granule edge

  always_comb begin
    read_blocks = s3d_piece_left;
    if (32'(s3d_range_left) < 32'(read_blocks)) begin
      read_blocks = COPY_NBLK_W'(s3d_range_left);
    end
    if (s3d_edge < 32'(read_blocks)) begin
      read_blocks = COPY_NBLK_W'(s3d_edge);
    end
  end

  assign read_bucket = bucket_of(s3d_granule, s3d_ns_cfg.bucket_base, s3d_ns_cfg.bucket_shift);

  // Check the source read as PRINFOR and the range's tags ask
  always_comb begin
    read_ctl = '0;
    read_ctl.pi_type = s3d_ns_cfg.pi_type;
    read_ctl.guard32 = s3d_ns_cfg.guard32;
    read_ctl.lba_4k = s3d_ns_cfg.lba_4k;
    read_ctl.md_bytes = s3d_ns_cfg.md_bytes;
    read_ctl.app_tag = s3d_ctx.source.app_tag;
    read_ctl.app_mask = s3d_ctx.source.app_mask;
    read_ctl.chk_guard = s3d_ctx.info.prinfor[2];
    read_ctl.chk_app = s3d_ctx.info.prinfor[1];
    read_ctl.chk_ref = s3d_ctx.info.prinfor[0] && (s3d_ns_cfg.pi_type != 2'd3);
    case (s3d_ns_cfg.pi_type)
      2'd1: read_ctl.ref_tag = PI_REF_W'(s3d_source);
      2'd2: read_ctl.ref_tag = {s3d_ctx.source.ref_tag[PI_REF_W-1:REF_LOW_W] +
                                (PI_REF_W - REF_LOW_W)'(s3d_ref_low[REF_LOW_W]),
                                s3d_ref_low[REF_LOW_W-1:0]};
      default: read_ctl.ref_tag = s3d_ctx.source.ref_tag;
    endcase
    if ((s3d_ns_cfg.pi_type != '0) && (s3d_ctx.info.prinfor[2:0] != '0)) begin
      read_ctl.mode = PI_CHECK;
    end else begin
      read_ctl.mode = PI_PASS;
    end
  end

  // Add the checks of the destination write, made as the sources land so the cut comes first
  always_comb begin
    check_ctl = '0;
    check_ctl.pi_type = s3d_ns_cfg.pi_type;
    check_ctl.guard32 = s3d_ns_cfg.guard32;
    check_ctl.lba_4k = s3d_ns_cfg.lba_4k;
    check_ctl.md_bytes = s3d_ns_cfg.md_bytes;
    check_ctl.app_tag = s3d_ctx.info.app_tag;
    check_ctl.app_mask = s3d_ctx.info.app_mask;
    check_ctl.chk_guard = s3d_ctx.info.prinfow[2];
    check_ctl.chk_app = s3d_ctx.info.prinfow[1];
    check_ctl.chk_ref = s3d_ctx.info.prinfow[0] && (s3d_ns_cfg.pi_type != 2'd3);
    check_ctl.ref_tag = (s3d_ns_cfg.pi_type == 2'd1) ? PI_REF_W'(s3d_ctx.info.sdlba) : s3d_ctx.info.ilbrt;
    check_index = (s3d_ns_cfg.pi_type == 2'd3) ? '0 : s3d_ctx.planned + blkcnt_t'(s3d_ctx.pos);
    if ((s3d_ns_cfg.pi_type != '0) && !s3d_ctx.info.prinfow[3] && (s3d_ctx.info.prinfow[2:0] != '0)) begin
      check_ctl.mode = PI_CHECK;
    end else begin
      check_ctl.mode = PI_PASS;
    end
  end

  // Keep what the next event of the Copy needs
  always_comb begin
    s3_write = s3d_ctx;
    if (s3d_action == ACT_PLAN) begin
      s3_write.read_blocks = read_blocks;
      s3_write.read_slba = s3d_source;
      s3_write.read_bucket = read_bucket;
    end
    if (s3d_action == ACT_FINISH) begin
      s3_write.planned = s3d_ctx.planned + blkcnt_t'(s3d_ctx.blocks);
    end
  end

  // Write the record back
  always_ff @(posedge clk) begin
    s4_slot <= s3d_slot;
    s4_ctx <= s3_write;
    s4_ns <= s3d_ns;
  end

  // Ask for the descriptor of the range the walk has reached
  assign push_desc = s3d_valid && (s3d_action == ACT_DESC);
  assign desc_entry.slot = s3d_slot;
  assign desc_entry.index = s3d_ctx.range;
  assign desc_entry.wide = s3d_ctx.info.wide;
  assign desc_entry.offset = s3d_ctx.info.offset;

  fxn_lib_fifo #(
      .T(desc_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_desc_req (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_desc),
      .in_ready(unused_ready[0]),
      .in_data(desc_entry),
      .out_valid(desc_req_valid),
      .out_ready(desc_req_ready),
      .out_data(desc_req),
      .count(desc_count)
  );

  // Set up the next source read
  assign push_setup = s3d_valid && (s3d_action == ACT_PLAN);

  always_comb begin
    setup_entry = '0;
    setup_entry.land.kind = STAGE_LAND;
    setup_entry.land.tag = s3d_tag;
    setup_entry.land.tenant = s3d_ctx.tenant;
    setup_entry.land.vbase = s3d_ctx.vbase +
        (s3d_ctx.lba_4k ? (COPY_VCHUNK_W'(s3d_ctx.pos) << 3) : COPY_VCHUNK_W'(s3d_ctx.pos));
    setup_entry.land.lba_4k = s3d_ctx.lba_4k;
    setup_entry.pi.tag = s3d_tag;
    setup_entry.pi.ctl = read_ctl;
    setup_entry.pi.check_ctl = check_ctl;
    setup_entry.check_index = check_index;
    setup_entry.acq.tag = s3d_tag;
    setup_entry.acq.ns = s3d_ctx.info.ns;
    setup_entry.acq.mode = LOCK_SHARED;
    setup_entry.acq.two = 1'b0;
    setup_entry.acq.bucket0 = read_bucket;
    setup_entry.acq.bucket1 = read_bucket;
  end

  // Send the media read once the shared lock is granted
  assign push_cmd = s3d_valid && (s3d_action == ACT_READ);

  always_comb begin
    cmd_entry.tag = s3d_tag;
    cmd_entry.tenant = s3d_ctx.tenant;
    cmd_entry.op = POP_COPY_READ;
    cmd_entry.ns = s3d_ctx.info.ns;
    cmd_entry.slba = s3d_ctx.read_slba;
    cmd_entry.nlb = NLB_W'(s3d_ctx.read_blocks - 1'b1);
    cmd_entry.fua = 1'b0;
    cmd_entry.lr = s3d_ctx.info.lr;
    cmd_entry.deac = 1'b0;
  end

  fxn_lib_fifo #(
      .T(med_cmd_t),
      .DEPTH(OUT_DEPTH)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_cmd),
      .in_ready(unused_ready[2]),
      .in_data(cmd_entry),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data(cmd),
      .count(cmd_count)
  );

  // Release the source lock at the read's response
  assign push_rel = s3d_valid && s3d_done;
  assign rel_entry.tag = s3d_tag;
  assign rel_entry.ns = s3d_ctx.info.ns;
  assign rel_entry.two = 1'b0;
  assign rel_entry.bucket0 = s3d_ctx.read_bucket;
  assign rel_entry.bucket1 = s3d_ctx.read_bucket;

  fxn_lib_fifo #(
      .T(lock_rel_t),
      .DEPTH(OUT_DEPTH)
  ) u_rel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_rel),
      .in_ready(unused_ready[3]),
      .in_data(rel_entry),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data(rel),
      .count(rel_count)
  );

  // Finish the piece, cut before the failing range, or pass a range past NSZE on the last piece
  assign push_finish = s3d_valid && (s3d_action == ACT_FINISH);

  always_comb begin
    finish_entry = '0;
    finish_entry.stage.tag = s3d_tag;
    finish_entry.stage.tenant = s3d_ctx.tenant;
    finish_entry.stage.vbase = s3d_ctx.vbase;
    finish_entry.stage.chunks = s3d_ctx.chunks;
    finish_entry.stage.lba_4k = s3d_ctx.lba_4k;
    finish_entry.stage.blocks = s3d_ctx.blocks;
    finish_entry.stage.kind = STAGE_RECORD;
    finish_entry.step.tag = s3d_tag;
    finish_entry.step.low_range = s3d_ctx.low_range;
    finish_entry.step.cut = NLB_W'(s3d_ctx.blocks);
    if (s3d_fail) begin
      finish_entry.step.status = s3d_ctx.fail_status;
      finish_entry.step.cut = NLB_W'(s3d_ctx.range_start);
      finish_entry.step.fail_range = RANGE_IDX_W'(s3d_ctx.range);
      finish_entry.stage.blocks = s3d_ctx.range_start;
      if (s3d_ctx.range_start == '0) begin
        finish_entry.stage.kind = STAGE_FREE;
      end
    end else if (s3d_last && s3d_ctx.info.range_fail) begin
      finish_entry.step.status = STATUS_LBA_RANGE;
      finish_entry.step.fail_range = s3d_ctx.info.fail_range;
    end
  end

  // Let the splitter request the Copy's next piece once this walk is over
  assign push_resume = push_finish && !s3d_fail && !s3d_last;
  assign resume_entry.ns = s3d_ctx.info.ns;
  assign resume_entry.slot = s3d_slot;
  assign resume_entry.resume = 1'b1;
  assign resume_entry.blocks = '0;

  fxn_lib_fifo #(
      .T(copy_go_t),
      .DEPTH(OUT_DEPTH)
  ) u_resume (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_resume),
      .in_ready(unused_ready[5]),
      .in_data(resume_entry),
      .out_valid(resume_valid),
      .out_ready(resume_ready),
      .out_data(resume),
      .count(resume_count)
  );

  // Land, set the checks and lock each read, and record each staged piece before handing it on
  fxn_cvs_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .setup_push(push_setup),
      .setup_in_ready(unused_ready[1]),
      .setup_in(setup_entry),
      .setup_count(setup_count),
      .finish_push(push_finish),
      .finish_in_ready(unused_ready[4]),
      .finish_in(finish_entry),
      .finish_count(finish_count),
      .stage_valid(stage_valid),
      .stage_ready(stage_ready),
      .stage(stage),
      .pi_set_valid(pi_set_valid),
      .pi_set_ready(pi_set_ready),
      .pi_set(pi_set),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq(acq),
      .step_valid(step_valid),
      .step_ready(step_ready),
      .step(step)
  );

  logic unused_fields;
  assign unused_fields = ^{unused_source_index, unused_source_valid, s4_ns,
                          map_slot_tag, s3d_ns_cfg, s3_ns_cfg, note.blk, s1_event.tag};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |-> unused_start_ready)
  else $error("fxn_cvs_walk: granted piece finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) unused_ready == '1 || !s3d_valid)
  else $error("fxn_cvs_walk: output queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid |->
      !(s1_valid && (s1_event.slot == s1_slot)) && !(s3_valid && (s3_slot == s1_slot)) &&
      !(s3d_valid && (s3d_slot == s1_slot)) && !(s4_valid && (s4_slot == s1_slot)))
  else $error("fxn_cvs_walk: two events of one Copy in the pipeline");
  assert property (@(posedge clk) disable iff (!rst_n)
      s3d_valid && (s3d_action == ACT_PLAN) |-> read_blocks != '0)
  else $error("fxn_cvs_walk: source read without blocks");
  assert property (@(posedge clk) disable iff (!rst_n)
      s3d_valid && (s3d_action == ACT_FINISH) && !s3d_fail |-> s3d_ctx.pos == s3d_ctx.blocks)
  else $error("fxn_cvs_walk: piece finished before its blocks were staged");
`endif

endmodule
