// Ordering tracker

module fxn_track
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type ADM_CMD_T = adm_cmd_t,
    parameter type PIECE_T = piece_t,
    parameter type PEVT_T = piece_evt_t,
    parameter type MED_CMD_T = med_cmd_t,
    parameter type CPL_T = cpl_req_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ns_cfg_t                     ns_cfg             [CFG.num_ns],
    input  logic       [CFG.num_qp-1:0] sq_deleting,
    // Context broadcast
    input  logic                        ctx_valid,
    input  CTX_T                        ctx,
    // Admitted commands
    input  logic                        adm_cmd_valid,
    output logic                        adm_cmd_ready,
    input  ADM_CMD_T                    adm_cmd,
    // Piece admission
    output logic                        piece_req_valid,
    output piece_req_t                  piece_req,
    input  logic                        piece_gnt_valid,
    output logic                        piece_gnt_ready,
    input  ns_t                         piece_gnt_ns,
    input  logic                        piece_gnt_free,
    output logic       [CFG.num_ns-1:0] free_ns,
    output logic                        win_release_valid,
    output bytes_t                      win_release_bytes,
    // Pieces toward the data mover
    output logic     piece_valid,
    input  logic     piece_ready,
    output PIECE_T   piece,
    input  logic     credit_valid,
    input  piece_credit_t credit,
    output logic     credit_room,
    input  logic     dmov_evt_valid,
    output logic     dmov_evt_ready,
    input  PEVT_T    dmov_evt,
    // Verify and barrier pieces toward the space engine
    output logic       space_valid,
    input  logic       space_ready,
    output PIECE_T     space_piece,
    output lock_acq_t  space_acq,
    input  logic       verify_acq_valid,
    output logic       verify_acq_ready,
    input  lock_acq_t  verify_acq,
    input  logic       space_cmd_valid,
    output logic       space_cmd_ready,
    input  MED_CMD_T   space_cmd,
    input  logic       space_release_valid,
    input  ns_t        space_release_ns,
    input  logic       space_go_valid,
    input  ns_t        space_go_ns,
    input  slot_t      space_go_slot,
    input  logic       space_go_ok,
    // Spare media tags of the space engine, taken and returned one at a time
    input  logic       spare_want,
    output logic       spare_valid,
    output tag_t       spare_tag,
    input  logic       spare_return_valid,
    output logic       spare_return_ready,
    input  tag_t       spare_return_tag,
    // Media commands
    output logic                        med_cmd_valid,
    input  logic                        med_cmd_ready,
    output MED_CMD_T                    med_cmd,
    input  logic                        media_evt_valid,
    output logic                        media_evt_ready,
    input  PEVT_T                       media_evt,
    // Completions
    output logic                        cpl_valid,
    input  logic                        cpl_ready,
    output CPL_T                        cpl,
    // Namespace barrier, raised here as barrier pieces are issued
    output logic     barrier_clear_valid,
    output ns_t      barrier_clear_ns,
    input  logic     barrier_lower_valid,
    input  ns_t      barrier_lower_ns,
    // Copy engine
    input  logic       copy_go_valid,
    input  copy_go_t   copy_go,
    input  logic       copy_step_valid,
    output logic       copy_step_ready,
    input  copy_step_t copy_step,
    output logic       copy_note_valid,
    input  logic       copy_note_ready,
    output copy_note_t copy_note,
    input  logic       copy_acq_valid,
    output logic       copy_acq_ready,
    input  lock_acq_t  copy_acq,
    input  logic       copy_rel_valid,
    output logic       copy_rel_ready,
    input  lock_rel_t  copy_rel,
    input  logic       copy_cmd_valid,
    output logic       copy_cmd_ready,
    input  med_cmd_t   copy_cmd
);

  import fxn_track_pkg::*;

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned PIECE_BYTES_W = 17;
  localparam int unsigned DSM_AD_BIT = 2;
  localparam int unsigned DSM_ENTRY_SHIFT = 4;
  localparam int unsigned DEAC_BIT = 25;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;

  trk_ctx_t ctx_fields;
  logic [9:0] copy_ranges;
  logic [NLB_W-1:0] copy_list_bytes;
  logic [NLB_W-1:0] dsm_list_bytes;
  adm_cmd_t adm_in;
  logic adm_valid;
  logic adm_ready;
  logic scrub_hold;
  logic scrub_valid;
  logic scrub_ready;
  slot_t scrub_slot;
  adm_cmd_t adm;
  logic enq_valid;
  slot_t enq_slot;
  slot_t enq_second_slot;
  ns_t enq_ns;

  logic [NUM_NS-1:0] active;
  logic drop_valid;
  logic drop_ready;
  bytes_t drop_bytes;
  logic release_free;
  logic drop_held;
  logic [PIECE_BYTES_W-1:0] drop_held_bytes;
  logic load_valid;
  ns_t load_ns;
  trk_load_t load;
  logic [NUM_NS-1:0] load_flush_mask;

  logic tag_valid;
  logic tag_take;
  logic split_tag_take;
  logic spare_take;
  logic pool_free_valid;
  tag_t pool_free_tag;
  tag_t tag;
  logic free_valid;
  tag_t free_tag;
  logic issue_valid;
  tag_t issue_tag;
  bytes_t issue_bytes;
  logic [PIECE_BYTES_W-1:0] release_bytes;
  logic unused_issue_bytes;
  logic cancel_valid;
  ns_t cancel_ns;
  slot_t cancel_slot;

  logic split_valid;
  logic split_ready;
  trk_piece_t split_piece;
  logic split_end_valid;
  logic split_end_ready;
  trk_split_end_t split_end;

  logic tag_write_valid;
  tag_t tag_write_tag;
  trk_tag_info_t tag_write_info;
  logic write_go_valid;
  logic write_go_ready;
  med_cmd_t write_go;
  logic done_valid;
  logic done_ready;
  trk_done_t done;
  logic retire_valid;
  trk_class_t retire_class;
  logic zero_sent_valid;
  ns_t zero_sent_ns;

  logic read_acq_valid;
  logic read_acq_ready;
  lock_acq_t read_acq;
  logic land_acq_valid;
  logic land_acq_ready;
  lock_acq_t land_acq;
  logic [3:0] acq_request;
  logic [3:0] acq_grant;
  logic [1:0] unused_acq_index;
  logic unused_acq_valid;
  logic merged_acq_ready;
  lock_acq_t merged_acq;
  logic lock_acq_valid;
  logic lock_acq_ready;
  lock_acq_t lock_acq;
  logic lock_rel_valid;
  logic lock_rel_ready;
  lock_rel_t lock_rel;
  logic event_rel_valid;
  logic event_rel_ready;
  lock_rel_t event_rel;
  logic [1:0] rel_request;
  logic [1:0] rel_grant;
  logic unused_rel_index;
  logic unused_rel_valid;
  logic gnt_valid;
  tag_t gnt_tag;
  logic grant_valid;
  logic grant_ready;
  ns_t grant_ns;
  logic grant_free;
  logic grant_held;
  ns_t grant_held_ns;
  logic grant_held_free;
  logic barrier_raise_valid;
  logic barrier_raise_ready;
  ns_t barrier_raise_ns;

  piece_t piece_out;
  piece_t space_piece_out;
  med_cmd_t space_cmd_in;
  med_cmd_t med_cmd_out;
  piece_evt_t dmov_evt_in;
  piece_evt_t media_evt_in;
  cpl_req_t cpl_out;
  logic unused_ctx_fields;
  logic ctx_pi_zeroes;

  assign piece = piece_out;
  assign space_piece = space_piece_out;
  assign space_cmd_in = space_cmd;
  assign med_cmd = med_cmd_out;
  assign dmov_evt_in = dmov_evt;
  assign media_evt_in = media_evt;
  assign cpl = cpl_out;

  // Keep the command fields the splitter needs
  assign unused_ctx_fields = ^ctx;

  // A Copy keeps its list length in bytes, minus one, where other commands keep NLB
  assign copy_ranges = 10'(ctx.cdw12[7:0]) + 10'd1;
  assign dsm_list_bytes = (NLB_W'(ctx.cdw10[7:0]) + 1'b1) << DSM_ENTRY_SHIFT;
  assign copy_list_bytes = (NLB_W'(copy_ranges) << 5) +
      ((ctx.cdw12[11:8] == 4'h1) ? (NLB_W'(copy_ranges) << 3) : '0);

  // A Write Zeroes that generates PI runs as a Write of zero blocks instead of under the barrier
  assign ctx_pi_zeroes = ctx.prinfo[3] && (ns_cfg[NS_IDX_W'(ctx.ns)].pi_type != '0);

  always_comb begin
    ctx_fields.slba = ctx.slba;
    ctx_fields.nlb = (ctx.opcode == OPC_COPY) ? copy_list_bytes - 1'b1 : ctx.nlb;
    ctx_fields.fua = ctx.fua;
    ctx_fields.lr = ctx.lr;
    ctx_fields.tenant = ctx.tenant;
    ctx_fields.sqid = ctx.sqid;
    ctx_fields.deac = ctx.cdw12[DEAC_BIT];
    case (ctx.opcode)
      OPC_READ: ctx_fields.kind = KIND_READ;
      OPC_WRITE: ctx_fields.kind = KIND_WRITE;
      OPC_COMPARE: ctx_fields.kind = (ctx.fuse == FUSE_FIRST) ? KIND_CAW : KIND_COMPARE;
      OPC_FLUSH: ctx_fields.kind = (ctx.nsid == 32'hFFFF_FFFF) ? KIND_FLUSH_ALL : KIND_FLUSH;
      OPC_VERIFY: ctx_fields.kind = KIND_VERIFY;
      OPC_WRITE_ZEROES: ctx_fields.kind = ctx_pi_zeroes ? KIND_ZEROES_PI : KIND_ZEROES;
      OPC_WRITE_UNCORR: ctx_fields.kind = KIND_UNCORR;
      OPC_DSM: ctx_fields.kind = KIND_DSM;
      OPC_COPY: ctx_fields.kind = KIND_COPY;
      default: ctx_fields.kind = KIND_NONE;
    endcase

    // Dataset Management keeps its list length in bytes, minus one, when it deallocates, and
    // splits as one block when it has no list to read
    if (ctx.opcode == OPC_DSM) begin
      ctx_fields.nlb = ctx.cdw11[DSM_AD_BIT] ? dsm_list_bytes - 1'b1 : '0;
    end
  end

  // Register admitted commands
  assign adm_in = adm_cmd;

  fxn_lib_skid #(
      .T(adm_cmd_t)
  ) u_adm_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(adm_cmd_valid),
      .in_ready(adm_cmd_ready),
      .in_data(adm_in),
      .out_valid(adm_valid),
      .out_ready(adm_ready),
      .out_data(adm)
  );

  // Hold a piece grant that the splitter refuses, so that the grant ready comes from a register.
  // The splitter's own ready missed setup at the slow corner by about 200 ps as an output, and a
  // skid buffer's extra cycle on every grant took 512-byte sequential Reads below their target.
  assign piece_gnt_ready = !grant_held;
  assign grant_valid = grant_held || piece_gnt_valid;
  assign grant_ns = grant_held ? grant_held_ns : piece_gnt_ns;
  assign grant_free = grant_held ? grant_held_free : piece_gnt_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_held <= 1'b0;
      grant_held_ns <= '0;
      grant_held_free <= 1'b0;
    end else if (grant_held) begin
      grant_held <= !grant_ready;
    end else if (piece_gnt_valid && !grant_ready) begin
      grant_held <= 1'b1;
      grant_held_ns <= piece_gnt_ns;
      grant_held_free <= piece_gnt_free;
    end
  end

  fxn_track_table #(
      .NUM_SLOT(CFG.num_slot)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid && !scrub_hold),
      .adm_ready(adm_ready),
      .adm(adm),
      .enq_valid(enq_valid),
      .enq_slot(enq_slot),
      .enq_second_slot(enq_second_slot),
      .enq_ns(enq_ns),
      .split_end_valid(split_end_valid),
      .split_end_ready(split_end_ready),
      .split_end(split_end),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl_out)
  );

  fxn_track_queue #(
      .NUM_NS  (NUM_NS),
      .NUM_SLOT(CFG.num_slot),
      .NUM_QP  (CFG.num_qp)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_write_valid(ctx_valid),
      .ctx_write_slot(ctx.slot),
      .ctx_write(ctx_fields),
      .enq_valid(enq_valid),
      .enq_slot(enq_slot),
      .enq_second_slot(enq_second_slot),
      .enq_ns(enq_ns),
      .enq_sqid(adm.sqid),
      .sq_deleting(sq_deleting),
      .scrub_hold(scrub_hold),
      .scrub_abort_valid(scrub_valid),
      .scrub_abort_ready(scrub_ready),
      .scrub_abort_slot(scrub_slot),
      .active(active),
      .load_valid(load_valid),
      .load_ns(load_ns),
      .load(load),
      .load_flush_mask(load_flush_mask)
  );

  // Lend the space engine a tag in a cycle when the splitter takes none, and take its returns in
  // cycles when no piece frees one
  assign spare_take = spare_want && tag_valid && !split_tag_take;
  assign tag_take = split_tag_take || spare_take;
  assign spare_return_ready = !free_valid;
  assign pool_free_valid = free_valid || spare_return_valid;
  assign pool_free_tag = free_valid ? free_tag : spare_return_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
    end else begin
      spare_valid <= spare_take;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_take) begin
      spare_tag <= tag;
    end
  end

  fxn_track_tagpool #(
      .NUM_TAG(CFG.num_tag)
  ) u_tagpool (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(tag_valid),
      .take(tag_take),
      .take_tag(tag),
      .free_valid(pool_free_valid),
      .free_tag(pool_free_tag)
  );

  fxn_track_split #(
      .NUM_NS(NUM_NS),
      .NUM_TAG(CFG.num_tag),
      .NUM_QP(CFG.num_qp),
      .NUM_TENANT(CFG.num_tenant)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ns(load_ns),
      .load(load),
      .load_flush_mask(load_flush_mask),
      .active(active),
      .retire_valid(retire_valid),
      .retire_class(retire_class),
      .zero_sent_valid(zero_sent_valid),
      .zero_sent_ns(zero_sent_ns),
      .cancel_valid(cancel_valid),
      .cancel_ns(cancel_ns),
      .cancel_slot(cancel_slot),
      .sq_deleting(sq_deleting),
      .scrub_end_valid(scrub_valid),
      .scrub_end_ready(scrub_ready),
      .scrub_end_slot(scrub_slot),
      .space_release_valid(space_release_valid),
      .space_release_ns(space_release_ns),
      .space_go_valid(space_go_valid),
      .space_go_ns(space_go_ns),
      .space_go_slot(space_go_slot),
      .space_go_ok(space_go_ok),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(grant_valid),
      .piece_gnt_ready(grant_ready),
      .piece_gnt_ns(grant_ns),
      .piece_gnt_free(grant_free),
      .free_ns(free_ns),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_bytes(drop_bytes),
      .copy_go_valid(copy_go_valid),
      .copy_go(copy_go),
      .issue_valid(issue_valid),
      .issue_tag(issue_tag),
      .issue_bytes(issue_bytes),
      .tag_valid(tag_valid),
      .tag_take(split_tag_take),
      .tag(tag),
      .piece_valid(split_valid),
      .piece_ready(split_ready),
      .piece(split_piece),
      .split_end_valid(split_end_valid),
      .split_end_ready(split_end_ready),
      .split_end(split_end)
  );

  // Keep each piece's charged bytes by tag and return them when the tag is freed
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(PIECE_BYTES_W)
  ) u_piece_bytes (
      .clk(clk),
      .write_en(issue_valid),
      .write_addr($clog2(CFG.num_tag)'(issue_tag)),
      .write_data(PIECE_BYTES_W'(issue_bytes)),
      .read_en(free_valid),
      .read_addr($clog2(CFG.num_tag)'(free_tag)),
      .read_data(release_bytes)
  );

  assign unused_issue_bytes = ^{issue_bytes[BYTES_W-1:PIECE_BYTES_W],
                                drop_bytes[BYTES_W-1:PIECE_BYTES_W]};

  // Return window bytes of freed tags, and of dropped pieces in cycles without a free
  assign drop_ready = !drop_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_free <= 1'b0;
      drop_held <= 1'b0;
    end else begin
      release_free <= free_valid;
      if (drop_valid && drop_ready) begin
        drop_held <= 1'b1;
      end else if (!release_free) begin
        drop_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid && drop_ready) begin
      drop_held_bytes <= PIECE_BYTES_W'(drop_bytes);
    end
  end

  assign win_release_valid = release_free || drop_held;
  assign win_release_bytes = release_free ? bytes_t'(release_bytes) : bytes_t'(drop_held_bytes);

  fxn_track_issue #(
      .NUM_NS (NUM_NS),
      .NUM_TAG(CFG.num_tag)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .split_valid(split_valid),
      .split_ready(split_ready),
      .split_piece(split_piece),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece_out),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .space_valid(space_valid),
      .space_ready(space_ready),
      .space_piece(space_piece_out),
      .space_acq(space_acq),
      .barrier_raise_valid(barrier_raise_valid),
      .barrier_raise_ready(barrier_raise_ready),
      .barrier_raise_ns(barrier_raise_ns),
      .space_cmd_valid(space_cmd_valid),
      .space_cmd_ready(space_cmd_ready),
      .space_cmd(space_cmd_in),
      .read_acq_valid(read_acq_valid),
      .read_acq_ready(read_acq_ready),
      .read_acq(read_acq),
      .write_go_valid(write_go_valid),
      .write_go_ready(write_go_ready),
      .write_go(write_go),
      .copy_cmd_valid(copy_cmd_valid),
      .copy_cmd_ready(copy_cmd_ready),
      .copy_cmd(copy_cmd),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd_out),
      .tag_write_valid(tag_write_valid),
      .tag_write_tag(tag_write_tag),
      .tag_write_info(tag_write_info)
  );

  fxn_track_event #(
      .NUM_TAG(CFG.num_tag)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .dmov_evt_valid(dmov_evt_valid),
      .dmov_evt_ready(dmov_evt_ready),
      .dmov_evt(dmov_evt_in),
      .media_evt_valid(media_evt_valid),
      .media_evt_ready(media_evt_ready),
      .media_evt(media_evt_in),
      .copy_step_valid(copy_step_valid),
      .copy_step_ready(copy_step_ready),
      .copy_step(copy_step),
      .copy_note_valid(copy_note_valid),
      .copy_note_ready(copy_note_ready),
      .copy_note(copy_note),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag),
      .tag_write_valid(tag_write_valid),
      .tag_write_tag(tag_write_tag),
      .tag_write_info(tag_write_info),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .cancel_valid(cancel_valid),
      .cancel_ns(cancel_ns),
      .cancel_slot(cancel_slot),
      .retire_valid(retire_valid),
      .retire_class(retire_class),
      .zero_sent_valid(zero_sent_valid),
      .zero_sent_ns(zero_sent_ns),
      .acq_valid(land_acq_valid),
      .acq_ready(land_acq_ready),
      .acq(land_acq),
      .rel_valid(event_rel_valid),
      .rel_ready(event_rel_ready),
      .rel(event_rel),
      .write_go_valid(write_go_valid),
      .write_go_ready(write_go_ready),
      .write_go(write_go)
  );

  // Merge lock requests of reads, of landed pieces, of Verify pieces and of Copy source reads
  assign acq_request = {copy_acq_valid, verify_acq_valid, land_acq_valid, read_acq_valid};

  fxn_lib_rr_arb #(
      .N(4)
  ) u_acq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(acq_request),
      .advance(merged_acq_ready),
      .grant(acq_grant),
      .grant_index(unused_acq_index),
      .grant_valid(unused_acq_valid)
  );

  always_comb begin
    merged_acq = read_acq;
    if (acq_grant[1]) begin
      merged_acq = land_acq;
    end else if (acq_grant[2]) begin
      merged_acq = verify_acq;
    end else if (acq_grant[3]) begin
      merged_acq = copy_acq;
    end
  end

  assign read_acq_ready = merged_acq_ready && acq_grant[0];
  assign land_acq_ready = merged_acq_ready && acq_grant[1];
  assign verify_acq_ready = merged_acq_ready && acq_grant[2];
  assign copy_acq_ready = merged_acq_ready && acq_grant[3];

  // Merge releases of finished pieces and of Copy source reads
  assign rel_request = {copy_rel_valid, event_rel_valid};

  fxn_lib_rr_arb #(
      .N(2)
  ) u_rel_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rel_request),
      .advance(lock_rel_ready),
      .grant(rel_grant),
      .grant_index(unused_rel_index),
      .grant_valid(unused_rel_valid)
  );

  assign lock_rel_valid = rel_request != '0;
  assign lock_rel = rel_grant[1] ? copy_rel : event_rel;
  assign event_rel_ready = lock_rel_ready && rel_grant[0];
  assign copy_rel_ready = lock_rel_ready && rel_grant[1];

  fxn_lib_skid #(
      .T(lock_acq_t)
  ) u_acq_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acq_request != '0),
      .in_ready(merged_acq_ready),
      .in_data(merged_acq),
      .out_valid(lock_acq_valid),
      .out_ready(lock_acq_ready),
      .out_data(lock_acq)
  );

  fxn_track_lock #(
      .NUM_TAG(CFG.num_tag),
      .NUM_BUCKET(CFG.num_bucket),
      .NUM_NS(NUM_NS)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .acq_valid(lock_acq_valid),
      .acq_ready(lock_acq_ready),
      .acq(lock_acq),
      .rel_valid(lock_rel_valid),
      .rel_ready(lock_rel_ready),
      .rel(lock_rel),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag),
      .barrier_raise_valid(barrier_raise_valid),
      .barrier_raise_ready(barrier_raise_ready),
      .barrier_raise_ns(barrier_raise_ns),
      .barrier_clear_valid(barrier_clear_valid),
      .barrier_clear_ns(barrier_clear_ns),
      .barrier_lower_valid(barrier_lower_valid),
      .barrier_lower_ns(barrier_lower_ns)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_cmd_valid && !adm_cmd_ready |=> adm_cmd_valid && $stable(
      adm_cmd
  ))
  else $error("fxn_track: admitted command dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      dmov_evt_valid && !dmov_evt_ready |=> dmov_evt_valid && $stable(
      dmov_evt
  ))
  else $error("fxn_track: data mover event dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      media_evt_valid && !media_evt_ready |=> media_evt_valid && $stable(
      media_evt
  ))
  else $error("fxn_track: media event dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |=> win_release_valid)
  else $error("fxn_track: piece finished without window release");
`endif

endmodule
