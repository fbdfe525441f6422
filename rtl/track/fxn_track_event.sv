// Tracker piece events

module fxn_track_event
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_TAG = 512
) (
    input  logic          clk,
    input  logic          rst_n,
    // Events from the data mover and the media port
    input  logic          dmov_evt_valid,
    output logic          dmov_evt_ready,
    input  piece_evt_t    dmov_evt,
    input  logic          media_evt_valid,
    output logic          media_evt_ready,
    input  piece_evt_t    media_evt,
    // Staged Copy pieces, and the grants and responses of their source reads
    input  logic          copy_step_valid,
    output logic          copy_step_ready,
    input  copy_step_t    copy_step,
    output logic          copy_note_valid,
    input  logic          copy_note_ready,
    output copy_note_t    copy_note,
    // Lock grants
    input  logic          gnt_valid,
    input  tag_t          gnt_tag,
    // Tag records
    input  logic          tag_write_valid,
    input  tag_t          tag_write_tag,
    input  trk_tag_info_t tag_write_info,
    // Finished pieces
    output logic          done_valid,
    input  logic          done_ready,
    output trk_done_t     done,
    output logic          free_valid,
    output tag_t          free_tag,
    output logic          cancel_valid,
    output ns_t           cancel_ns,
    output slot_t         cancel_slot,
    output logic          retire_valid,
    output trk_class_t    retire_class,
    output logic          zero_sent_valid,
    output ns_t           zero_sent_ns,
    // Locks
    output logic          acq_valid,
    input  logic          acq_ready,
    output lock_acq_t     acq,
    output logic          rel_valid,
    input  logic          rel_ready,
    output lock_rel_t     rel,
    // Media commands of granted pieces
    output logic          write_go_valid,
    input  logic          write_go_ready,
    output med_cmd_t      write_go
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam status_t STATUS_FAILED_FUSED = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_ABORT_FAILED_FUSED
  };

  // Failing status kept for a piece between its events
  typedef struct packed {
    logic got_media;
    logic land_fail;
    logic fail;
    status_t status;
    logic [NLB_W-1:0] blk;
    logic media;
    logic sent;
    logic staged;
    logic [RANGE_IDX_W-1:0] range;
    logic [RANGE_IDX_W-1:0] low_range;
  } record_t;

  logic room;

  logic fetch_valid;
  trk_work_evt_t fetch_evt;
  logic work_valid;
  trk_work_evt_t work_evt;
  piece_evt_t evt;
  trk_tag_info_t info;
  record_t stored;
  record_t first;
  record_t base;
  record_t arriving;
  record_t merged;
  logic [NUM_TAG-1:0] seen;
  logic [NUM_TAG-1:0] caw_write;
  logic [NUM_TAG-1:0] copy_write;
  logic work_copy_write;
  logic copy_op;
  logic note_push;
  copy_note_t note_entry;
  logic note_room;
  logic [NLB_W-1:0] write_nlb;
  logic work_seen;
  logic work_caw_write;
  logic compare_op;
  logic space_op;
  logic forward_valid;
  tag_t forward_tag;
  record_t forward_record;

  logic finish;
  logic record_it;
  logic piece_done;
  logic go_push;
  piece_op_e go_op;
  logic acq_push;
  logic rel_push;
  logic start_write;
  status_t final_status;
  status_t second_status;
  logic [NLB_W-1:0] final_blk;
  med_cmd_t go_cmd;
  lock_acq_t acq_entry;
  trk_done_t done_entry;
  lock_rel_t retire_lock;

  // Keep the lower failing block, letting a sent-write error win over the media status it caused
  function automatic record_t merge(input record_t old, input record_t incoming);
    merge = old;
    if (!incoming.fail) begin
      merge = old;
    end else if (!old.fail) begin
      merge = incoming;
    end else if (old.sent) begin
      merge = old;
    end else if (incoming.sent) begin
      merge = incoming;
    end else if (incoming.blk < old.blk) begin
      merge = incoming;
    end else if ((incoming.blk == old.blk) && incoming.media) begin
      merge = incoming;
    end
  endfunction

  // Take grants, staged Copy pieces and events, one a cycle
  fxn_track_event_take #(
      .NUM_TAG(NUM_TAG)
  ) u_take (
      .clk(clk),
      .rst_n(rst_n),
      .dmov_evt_valid(dmov_evt_valid),
      .dmov_evt_ready(dmov_evt_ready),
      .dmov_evt(dmov_evt),
      .media_evt_valid(media_evt_valid),
      .media_evt_ready(media_evt_ready),
      .media_evt(media_evt),
      .copy_step_valid(copy_step_valid),
      .copy_step_ready(copy_step_ready),
      .copy_step(copy_step),
      .gnt_valid(gnt_valid),
      .gnt_tag(gnt_tag),
      .room(room),
      .note_room(note_room),
      .fetch_valid(fetch_valid),
      .fetch_evt(fetch_evt),
      .work_valid(work_valid),
      .work_evt(work_evt)
  );

  assign evt = work_evt.evt;

  logic unused_fetch_evt;
  assign unused_fetch_evt = ^{fetch_evt.grant, fetch_evt.staged, fetch_evt.fail_range,
                              fetch_evt.low_range, fetch_evt.evt.kind, fetch_evt.evt.status,
                              fetch_evt.evt.blk};

  // Read the tag record and the status kept between events
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(trk_tag_info_t))
  ) u_info (
      .clk(clk),
      .write_en(tag_write_valid),
      .write_addr(TAG_IDX_W'(tag_write_tag)),
      .write_data(tag_write_info),
      .read_en(fetch_valid),
      .read_addr(TAG_IDX_W'(fetch_evt.evt.tag)),
      .read_data(info)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(record_t))
  ) u_first (
      .clk(clk),
      .write_en(work_valid && record_it),
      .write_addr(TAG_IDX_W'(evt.tag)),
      .write_data(merged),
      .read_en(fetch_valid),
      .read_addr(TAG_IDX_W'(fetch_evt.evt.tag)),
      .read_data(stored)
  );

  // Forward a record written in the cycle its read was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= work_valid && record_it;
    end
  end

  always_ff @(posedge clk) begin
    forward_tag <= evt.tag;
    forward_record <= merged;
  end

  assign first = (forward_valid && (forward_tag == evt.tag)) ? forward_record : stored;
  assign work_seen = seen[TAG_IDX_W'(evt.tag)];
  assign work_caw_write = caw_write[TAG_IDX_W'(evt.tag)];
  assign work_copy_write = copy_write[TAG_IDX_W'(evt.tag)];
  assign copy_op = (info.op == POP_COPY_WRITE);

  // Merge the arriving status
  assign arriving.got_media = 1'b0;
  assign arriving.land_fail = 1'b0;
  assign arriving.fail = !work_evt.grant && status_is_error(evt.status);
  assign arriving.status = evt.status;
  assign arriving.blk = evt.blk;
  assign arriving.media = (evt.kind == PEV_MEDIA_DONE);
  assign arriving.sent = (evt.kind == PEV_WR_SENT);
  assign arriving.staged = 1'b0;
  assign arriving.range = work_evt.staged ? work_evt.fail_range : base.low_range;
  assign arriving.low_range = '0;
  assign base = work_seen ? first : '0;

  // A write failure of a Copy piece reports the lowest source range of the piece
  always_comb begin
    merged = merge(base, arriving);
    merged.got_media = (evt.kind == PEV_MEDIA_DONE);
    merged.land_fail = (evt.kind == PEV_WR_LANDED) && (info.op != POP_LIST) && !copy_op;
    merged.staged = work_evt.staged;
    merged.low_range = work_evt.staged ? work_evt.low_range : base.low_range;
  end

  assign compare_op = (info.op == POP_COMPARE) || (info.op == POP_CAW);
  assign space_op = (info.op == POP_WRITE_ZEROES) || (info.op == POP_WRITE_UNCORR)
      || (info.op == POP_DEALLOCATE);

  // Decide what the event starts or finishes
  always_comb begin
    finish = 1'b0;
    note_push = 1'b0;
    record_it = 1'b0;
    piece_done = 1'b0;
    go_push = 1'b0;
    go_op = POP_READ;
    acq_push = 1'b0;
    rel_push = 1'b0;
    start_write = 1'b0;
    final_status = merged.status;
    final_blk = merged.blk;
    second_status = STATUS_SUCCESS;

    if (work_evt.grant && copy_op && !work_copy_write) begin
      note_push = 1'b1;
    end else if (work_evt.grant) begin
      go_push = 1'b1;
      go_op   = (info.op == POP_WRITE || info.op == POP_VERIFY || compare_op) ? info.op : POP_READ;
      if (copy_op || (info.op == POP_ZEROES_PI)) begin
        go_op = POP_WRITE;
      end
    end else if (copy_op && !work_copy_write && (evt.kind == PEV_MEDIA_DONE)) begin
      // The engine releases the source lock and decides what follows
      note_push = 1'b1;
    end else if (work_evt.staged) begin
      // Write the staged part under the destination lock, or end the piece when nothing is left
      if (status_is_error(evt.status) && (evt.blk == '0)) begin
        piece_done = 1'b1;
        final_status = evt.status;
        final_blk = '0;
      end else begin
        acq_push = 1'b1;
        record_it = 1'b1;
        start_write = 1'b1;
      end
    end else if ((info.op == POP_FLUSH) || space_op) begin
      // A barrier piece reports once, from the space engine after its barrier is lowered
      piece_done = 1'b1;
    end else if (info.op == POP_VERIFY) begin
      piece_done = 1'b1;
      rel_push   = 1'b1;
    end else begin
      case (evt.kind)
        PEV_WR_LANDED: begin
          // A list waits for its engine to end it, whether or not it landed. A compare piece that
          // failed to land sends no media read, and ends at the Compare engine's event once the
          // engine has freed its regions.
          if (info.op == POP_LIST) begin
            record_it = 1'b1;
          end else if (status_is_error(evt.status) && compare_op) begin
            record_it = 1'b1;
          end else if (status_is_error(evt.status)) begin
            piece_done = 1'b1;
            final_status = evt.status;
            final_blk = evt.blk;
            second_status = STATUS_FAILED_FUSED;
          end else begin
            acq_push = 1'b1;
          end
        end
        PEV_MEDIA_DONE: begin
          finish   = work_seen && !first.staged;
          rel_push = !((info.op == POP_CAW) && !work_caw_write);
        end
        PEV_WR_SENT: begin
          finish = work_seen && !first.staged;
        end
        default: begin
          finish = work_seen && !first.staged;
        end
      endcase

      if (!finish && (evt.kind != PEV_WR_LANDED)) begin
        record_it = 1'b1;
      end else if (finish && (info.op == POP_CAW) && !work_caw_write) begin
        // End the compare phase of a fused pair
        if (merged.fail) begin
          rel_push = !first.land_fail;
          piece_done = 1'b1;
          second_status = STATUS_FAILED_FUSED;
        end else begin
          start_write = 1'b1;
          go_push = 1'b1;
          go_op = POP_WRITE;
        end
      end else if (finish) begin
        piece_done = 1'b1;
        if (info.op == POP_CAW) begin
          final_status  = STATUS_SUCCESS;
          second_status = merged.fail ? merged.status : STATUS_SUCCESS;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
      caw_write <= '0;
      copy_write <= '0;
    end else if (work_valid) begin
      if (record_it) begin
        seen[TAG_IDX_W'(evt.tag)] <= 1'b1;
      end else if (piece_done || start_write) begin
        seen[TAG_IDX_W'(evt.tag)] <= 1'b0;
      end
      if (start_write && !copy_op) begin
        caw_write[TAG_IDX_W'(evt.tag)] <= 1'b1;
      end else if (piece_done) begin
        caw_write[TAG_IDX_W'(evt.tag)] <= 1'b0;
      end
      if (start_write && copy_op) begin
        copy_write[TAG_IDX_W'(evt.tag)] <= 1'b1;
      end else if (piece_done) begin
        copy_write[TAG_IDX_W'(evt.tag)] <= 1'b0;
      end
    end
  end

  // Send the granted piece, or the write of a fused pair, to the media. A Copy piece writes only the
  // blocks ahead of its cut.
  assign write_nlb = (copy_op && first.fail && !first.sent && !first.media) ? first.blk - 1'b1 : info.nlb;

  always_comb begin
    go_cmd.tag    = evt.tag;
    go_cmd.tenant = info.tenant;
    go_cmd.op     = go_op;
    go_cmd.ns     = info.ns;
    go_cmd.slba   = info.slba;
    go_cmd.nlb    = write_nlb;
    go_cmd.fua    = info.fua;
    go_cmd.lr     = info.lr;
    go_cmd.deac   = (info.op == POP_ZEROES_PI) && info.deac;
  end

  // Pass source read grants and responses to the Copy engine
  assign note_entry.tag = evt.tag;
  assign note_entry.grant = work_evt.grant;
  assign note_entry.status = evt.status;
  assign note_entry.blk = evt.blk;

  // Ask for the lock of a piece whose data has landed
  always_comb begin
    acq_entry.tag = evt.tag;
    acq_entry.ns = info.ns;
    acq_entry.mode = lock_mode(info.op);
    acq_entry.two = info.lock.two;
    acq_entry.bucket0 = info.lock.bucket0;
    acq_entry.bucket1 = info.lock.bucket1;
  end

  // Release the lock of a finished piece
  always_comb begin
    retire_lock.tag = evt.tag;
    retire_lock.ns = info.ns;
    retire_lock.two = info.lock.two;
    retire_lock.bucket0 = info.lock.bucket0;
    retire_lock.bucket1 = info.lock.bucket1;
  end

  // Report the finished piece
  assign done_entry.slot = info.slot;
  assign done_entry.blk_offset = info.blk_offset + BLKCNT_W'(final_blk);
  assign done_entry.status = final_status;
  assign done_entry.second_status = second_status;
  assign done_entry.range = work_evt.staged ? work_evt.fail_range : merged.range;

  // Queue what the event starts or finishes
  fxn_track_event_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .work_valid(work_valid),
      .go_push(go_push),
      .go_cmd(go_cmd),
      .note_push(note_push),
      .note_entry(note_entry),
      .acq_push(acq_push),
      .acq_entry(acq_entry),
      .rel_push(rel_push),
      .piece_done(piece_done),
      .retire_lock(retire_lock),
      .done_entry(done_entry),
      .room(room),
      .note_room(note_room),
      .write_go_valid(write_go_valid),
      .write_go_ready(write_go_ready),
      .write_go(write_go),
      .copy_note_valid(copy_note_valid),
      .copy_note_ready(copy_note_ready),
      .copy_note(copy_note),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq(acq),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel(rel),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done)
  );

  assign cancel_valid = work_valid && piece_done && status_is_error(final_status);
  assign cancel_ns = info.home_ns;
  assign cancel_slot = info.slot;

  assign retire_valid = work_valid && piece_done && (info.atomic || info.multi);
  assign retire_class.ns = info.home_ns;
  assign retire_class.atomic = info.atomic;
  assign retire_class.multi = info.multi;

  // Report the end of a zero piece's data, which lets its tenant request the next one
  assign zero_sent_valid = work_valid && !work_evt.grant && (info.op == POP_ZEROES_PI)
      && (evt.kind == PEV_WR_SENT);
  assign zero_sent_ns = info.home_ns;

`ifndef SYNTHESIS
  logic [NUM_TAG-1:0] busy;
  logic [NUM_TAG-1:0] done_flag;

  // Follow tags from issue to return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      done_flag <= '0;
    end else begin
      if (free_valid) begin
        busy[TAG_IDX_W'(free_tag)] <= 1'b0;
      end
      if (work_valid && piece_done) begin
        done_flag[TAG_IDX_W'(evt.tag)] <= 1'b1;
      end
      if (tag_write_valid) begin
        busy[TAG_IDX_W'(tag_write_tag)] <= 1'b1;
        done_flag[TAG_IDX_W'(tag_write_tag)] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      tag_write_valid |-> !busy[TAG_IDX_W'(tag_write_tag)])
  else $error("fxn_track_event: tag issued twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> busy[TAG_IDX_W'(fetch_evt.evt.tag)])
  else $error("fxn_track_event: event for a tag that is not in use");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid |-> !done_flag[TAG_IDX_W'(evt.tag)])
  else $error("fxn_track_event: event for tag %0d after its piece finished", evt.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && (info.op == POP_READ)
      |-> (evt.kind == PEV_HOST_DONE) || (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: event of kind %0d for a read piece", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && ((info.op == POP_WRITE) || (info.op == POP_ZEROES_PI))
      |-> (evt.kind == PEV_WR_LANDED) || (evt.kind == PEV_WR_SENT) || (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: event of kind %0d for a write piece", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && (info.op == POP_COMPARE)
      |-> (evt.kind == PEV_WR_LANDED) || (evt.kind == PEV_CMP_DONE) || (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: event of kind %0d for a compare piece", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && (info.op == POP_CAW) && !work_caw_write
      |-> (evt.kind != PEV_WR_SENT))
  else $error("fxn_track_event: write sent for a fused pair before its compare ended");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && (info.op == POP_CAW) && work_caw_write
      |-> (evt.kind == PEV_WR_SENT) || (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: compare event for a fused pair in its write");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_seen && !work_evt.grant && (evt.kind != PEV_WR_LANDED) && !first.land_fail
      && (info.op != POP_LIST) && !first.staged |-> first.got_media != (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: same event twice for tag %0d", evt.tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_seen && !work_evt.grant && first.land_fail |-> evt.kind == PEV_CMP_DONE)
  else $error("fxn_track_event: event of kind %0d after a failed compare landing", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_evt.grant |-> !(work_seen && first.land_fail))
  else $error("fxn_track_event: lock grant after a failed compare landing");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_evt.grant && (info.op == POP_LIST)
      |-> (evt.kind == PEV_WR_LANDED) || ((evt.kind == PEV_LIST_DONE) && work_seen))
  else $error("fxn_track_event: event of kind %0d for a list piece", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_evt.grant |-> (info.op != POP_FLUSH) && (info.op != POP_LIST))
  else $error("fxn_track_event: lock grant for a flush");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (info.op == POP_FLUSH) |-> !work_evt.grant && evt.kind == PEV_MEDIA_DONE)
  else $error("fxn_track_event: data event for a flush");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (space_op || (info.op == POP_VERIFY))
      |-> (work_evt.grant || evt.kind == PEV_MEDIA_DONE) && !work_seen)
  else $error("fxn_track_event: event of kind %0d for a Verify or barrier piece", evt.kind);
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && work_evt.grant |-> !space_op)
  else $error("fxn_track_event: lock grant for a barrier piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_evt.staged |-> copy_op && !work_copy_write && !work_seen)
  else $error("fxn_track_event: staged event for a piece that is not a Copy source phase");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && copy_op && !work_evt.grant && !work_evt.staged && work_copy_write
      |-> (evt.kind == PEV_WR_SENT) || (evt.kind == PEV_MEDIA_DONE))
  else $error("fxn_track_event: event of kind %0d for a Copy piece in its write", evt.kind);
`endif

endmodule
