// Verify and space management engine

module fxn_cvs_space
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t,
    parameter type PEVT_T = piece_evt_t,
    parameter type MED_CMD_T = med_cmd_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  ns_cfg_t   ns_cfg             [CFG.num_ns],
    input  logic      [CFG.num_qp-1:0] sq_deleting,
    // Context broadcast
    input  logic      ctx_valid,
    input  CTX_T      ctx,
    // Verify and barrier pieces from the tracker
    input  logic      piece_valid,
    output logic      piece_ready,
    input  PIECE_T    piece,
    input  lock_acq_t piece_acq,
    // Shared locks of Verify pieces
    output logic      verify_acq_valid,
    input  logic      verify_acq_ready,
    output lock_acq_t verify_acq,
    // Protection settings toward the media port
    input  logic      dmov_pi_valid,
    input  tag_t      dmov_pi_tag,
    input  pi_ctl_t   dmov_pi_ctl,
    output logic      pi_set_valid,
    output tag_t      pi_set_tag,
    output pi_ctl_t   pi_set_ctl,
    input  logic      copy_pi_valid,
    output logic      copy_pi_ready,
    output logic      verify_slot_request,
    // Namespace barrier, raised by the tracker as it hands over a barrier piece
    input  logic      barrier_clear_valid,
    input  ns_t       barrier_clear_ns,
    output logic      barrier_lower_valid,
    output ns_t       barrier_lower_ns,
    // Media requests of barrier pieces
    output logic      cmd_valid,
    input  logic      cmd_ready,
    output MED_CMD_T  cmd,
    // Media events, with those of barrier pieces taken out
    input  logic      media_evt_valid,
    output logic      media_evt_ready,
    input  PEVT_T     media_evt,
    output logic      evt_valid,
    input  logic      evt_ready,
    output PEVT_T     evt,
    // Barrier commands finished, and Dataset Management lists checked
    output logic      release_valid,
    output ns_t       release_ns,
    output logic      go_valid,
    output ns_t       go_ns,
    output slot_t     go_slot,
    output logic      go_ok,
    // Spare media tags lent by the tracker
    output logic      spare_want,
    input  logic      spare_valid,
    input  tag_t      spare_tag,
    output logic      spare_return_valid,
    input  logic      spare_return_ready,
    output tag_t      spare_return_tag,
    // Host lists of the data mover, shared with the Copy engine
    input  logic                list_landed_valid,
    output logic                list_landed_ready,
    input  list_landed_t        list_landed,
    output logic                list_req_valid,
    input  logic                list_req_ready,
    output list_req_t           list_req,
    input  logic                list_data_valid,
    output logic                list_data_ready,
    input  logic  [HDATA_W-1:0] list_data,
    output logic                copy_landed_valid,
    input  logic                copy_landed_ready,
    output list_landed_t        copy_landed,
    input  logic                copy_req_valid,
    output logic                copy_req_ready,
    input  list_req_t           copy_req,
    output logic                copy_data_valid,
    input  logic                copy_data_ready,
    output logic  [HDATA_W-1:0] copy_data
);

  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned POS_W = 13;
  localparam int unsigned OWNER_DEPTH = 8;
  // Deallocate requests of one command on spare tags, beside the one on its own tag. The reduced
  // build has only 8 tags, so it lends a quarter of them at most.
  localparam int unsigned SPARE_LIMIT = (CFG.num_tag >= 64) ? 15 : CFG.num_tag / 4;

  typedef enum logic {
    OWNER_COPY  = 1'b0,
    OWNER_SPACE = 1'b1
  } owner_e;

  logic piece_verify;
  logic verify_valid;
  logic verify_ready;
  logic barrier_valid;
  logic barrier_ready;

  logic [CFG.num_tag-1:0] owned;
  logic evt_owned;
  logic rsp_valid;
  logic done_valid;
  logic done_ready;
  PEVT_T done;
  logic pass_valid;

  logic fetch_valid;
  logic fetch_ready;
  ns_t fetch_ns;
  slot_t fetch_slot;
  logic [POS_W-1:0] fetch_pos;
  logic end_valid;
  logic end_ready;
  list_req_t end_req;
  logic spare_need;
  logic spare_free_valid;
  logic spare_take;
  tag_t spare_free_tag;
  logic back_valid;
  tag_t back_tag;
  logic range_valid;
  ns_t range_ns;
  lba_t range_slba;
  logic [31:0] range_length;
  logic space_landed_valid;
  logic space_landed_ready;
  logic space_req_valid;
  logic space_req_ready;
  list_req_t space_req;
  logic space_data_valid;
  logic space_data_ready;

  logic [CFG.num_slot-1:0] dsm_slots;
  logic landed_space;
  logic [1:0] req_request;
  logic [1:0] req_grant;
  logic [1:0] arb_grant;
  logic req_hold;
  logic [1:0] held_grant;
  logic unused_req_index;
  logic unused_req_valid;
  logic owner_in_ready;
  logic owner_valid;
  owner_e owner_in;
  owner_e owner_head;
  logic [$clog2(OWNER_DEPTH + 1)-1:0] unused_owner_count;
  logic req_fire;
  logic merge_valid;
  logic merge_ready;
  PEVT_T merge_evt;

  // Send each piece to its part
  assign piece_verify = (piece.op == POP_VERIFY);
  assign verify_valid = piece_valid && piece_verify;
  assign barrier_valid = piece_valid && !piece_verify;
  assign piece_ready = piece_verify ? verify_ready : barrier_ready;

  fxn_cvs_space_verify #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T)
  ) u_verify (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .piece_valid(verify_valid),
      .piece_ready(verify_ready),
      .piece(piece),
      .piece_acq(piece_acq),
      .dmov_pi_valid(dmov_pi_valid),
      .dmov_pi_tag(dmov_pi_tag),
      .dmov_pi_ctl(dmov_pi_ctl),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .copy_valid(copy_pi_valid),
      .copy_ready(copy_pi_ready),
      .slot_request(verify_slot_request),
      .acq_valid(verify_acq_valid),
      .acq_ready(verify_acq_ready),
      .acq(verify_acq)
  );

  fxn_cvs_space_barrier #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T),
      .PEVT_T(PEVT_T),
      .MED_CMD_T(MED_CMD_T),
      .POS_W(POS_W)
  ) u_barrier (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .sq_deleting(sq_deleting),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .piece_valid(barrier_valid),
      .piece_ready(barrier_ready),
      .piece(piece),
      .landed_valid(space_landed_valid),
      .landed_ready(space_landed_ready),
      .landed(list_landed),
      .go_valid(go_valid),
      .go_ns(go_ns),
      .go_slot(go_slot),
      .go_ok(go_ok),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ns(fetch_ns),
      .fetch_slot(fetch_slot),
      .fetch_pos(fetch_pos),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_req(end_req),
      .range_valid(range_valid),
      .range_ns(range_ns),
      .range_slba(range_slba),
      .range_length(range_length),
      .barrier_clear_valid(barrier_clear_valid),
      .barrier_clear_ns(barrier_clear_ns),
      .barrier_lower_valid(barrier_lower_valid),
      .barrier_lower_ns(barrier_lower_ns),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .spare_need(spare_need),
      .spare_valid(spare_free_valid),
      .spare_take(spare_take),
      .spare_tag(spare_free_tag),
      .back_valid(back_valid),
      .back_tag(back_tag),
      .rsp_valid(rsp_valid),
      .rsp_tag(media_evt.tag),
      .rsp_status(media_evt.status),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .release_valid(release_valid),
      .release_ns(release_ns)
  );

  fxn_cvs_space_spare #(
      .LIMIT(SPARE_LIMIT)
  ) u_spare (
      .clk(clk),
      .rst_n(rst_n),
      .want(spare_need),
      .spare_want(spare_want),
      .spare_valid(spare_valid),
      .spare_tag(spare_tag),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_tag(spare_return_tag),
      .take_valid(spare_free_valid),
      .take(spare_take),
      .take_tag(spare_free_tag),
      .back_valid(back_valid),
      .back_tag(back_tag)
  );

  fxn_cvs_space_range #(
      .POS_W(POS_W)
  ) u_range (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_ns(fetch_ns),
      .fetch_slot(fetch_slot),
      .fetch_pos(fetch_pos),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_req(end_req),
      .range_valid(range_valid),
      .range_ns(range_ns),
      .range_slba(range_slba),
      .range_length(range_length),
      .list_req_valid(space_req_valid),
      .list_req_ready(space_req_ready),
      .list_req(space_req),
      .list_data_valid(space_data_valid),
      .list_data_ready(space_data_ready),
      .list_data(list_data)
  );

  // Mark the slots of Dataset Management commands, whose lists land here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsm_slots <= '0;
    end else if (ctx_valid) begin
      dsm_slots[ctx.slot[SLOT_AW-1:0]] <= (ctx.opcode == OPC_DSM);
    end
  end

  assign landed_space = dsm_slots[list_landed.slot[SLOT_AW-1:0]];
  assign space_landed_valid = list_landed_valid && landed_space;
  assign copy_landed_valid = list_landed_valid && !landed_space;
  assign copy_landed = list_landed;
  assign list_landed_ready = landed_space ? space_landed_ready : copy_landed_ready;

  // Share the list read port, noting who asked for each line so its data goes back there
  assign req_request = {space_req_valid, copy_req_valid} & {2{owner_in_ready}};

  fxn_lib_rr_arb #(
      .N(2)
  ) u_req_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(req_request),
      .advance(list_req_ready),
      .grant(arb_grant),
      .grant_index(unused_req_index),
      .grant_valid(unused_req_valid)
  );

  // Keep the chosen requester while its request waits
  assign req_grant = req_hold ? held_grant : arb_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_hold <= 1'b0;
      held_grant <= '0;
    end else begin
      req_hold <= list_req_valid && !list_req_ready;
      held_grant <= req_grant;
    end
  end

  assign list_req_valid = req_request != '0;
  assign list_req = req_grant[1] ? space_req : copy_req;
  assign copy_req_ready = list_req_ready && req_grant[0];
  assign space_req_ready = list_req_ready && req_grant[1];
  assign req_fire = list_req_valid && list_req_ready && !list_req.is_end;
  assign owner_in = req_grant[1] ? OWNER_SPACE : OWNER_COPY;

  fxn_lib_fifo #(
      .T(owner_e),
      .DEPTH(OWNER_DEPTH)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_fire),
      .in_ready(owner_in_ready),
      .in_data(owner_in),
      .out_valid(owner_valid),
      .out_ready(list_data_valid && list_data_ready),
      .out_data(owner_head),
      .count(unused_owner_count)
  );

  assign space_data_valid = list_data_valid && owner_valid && (owner_head == OWNER_SPACE);
  assign copy_data_valid = list_data_valid && owner_valid && (owner_head == OWNER_COPY);
  assign copy_data = list_data;
  assign list_data_ready = owner_valid &&
      ((owner_head == OWNER_SPACE) ? space_data_ready : copy_data_ready);

  // Mark the tags of barrier pieces until they report, and spare tags while they are lent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (barrier_valid && barrier_ready) begin
        owned[piece.tag[TAG_AW-1:0]] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        owned[done.tag[TAG_AW-1:0]] <= 1'b0;
      end
      if (spare_valid) begin
        owned[spare_tag[TAG_AW-1:0]] <= 1'b1;
      end
      if (spare_return_valid && spare_return_ready) begin
        owned[spare_return_tag[TAG_AW-1:0]] <= 1'b0;
      end
    end
  end

  // Take responses of barrier pieces, pass the rest on
  assign evt_owned = owned[media_evt.tag[TAG_AW-1:0]];
  assign rsp_valid = media_evt_valid && evt_owned;
  assign pass_valid = media_evt_valid && !evt_owned;
  assign media_evt_ready = evt_owned || (merge_ready && !done_valid);

  // Report finished barrier pieces ahead of passing events
  assign merge_valid = done_valid || pass_valid;
  assign merge_evt = done_valid ? done : media_evt;
  assign done_ready = merge_ready;

  fxn_lib_skid #(
      .T(PEVT_T)
  ) u_evt_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merge_valid),
      .in_ready(merge_ready),
      .in_data(merge_evt),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) list_data_valid |-> owner_valid)
  else $error("fxn_cvs_space: list line that nobody asked for");
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req_valid && !list_req_ready |=> list_req_valid && $stable(
      list_req
  ))
  else $error("fxn_cvs_space: list request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid |-> !owned[spare_tag[TAG_AW-1:0]])
  else $error("fxn_cvs_space: spare tag lent that is already held");
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_valid |-> barrier_ready && !owned[piece.tag[TAG_AW-1:0]])
  else $error("fxn_cvs_space: barrier piece on a tag already held");
  assert property (@(posedge clk) disable iff (!rst_n)
      media_evt_valid && evt_owned |-> media_evt.kind == PEV_MEDIA_DONE)
  else $error("fxn_cvs_space: data event for a barrier piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      media_evt_valid && !media_evt_ready |=> media_evt_valid && $stable(
      media_evt
  ))
  else $error("fxn_cvs_space: media event changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && !piece_ready |=> piece_valid && $stable(
      piece
  ))
  else $error("fxn_cvs_space: piece changed while waiting");
`endif

endmodule
