// Tracker event output queues

module fxn_track_event_out
  import fxn_pkg::*;
  import fxn_track_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // Results of the event in the work stage
    input  logic       work_valid,
    input  logic       go_push,
    input  med_cmd_t   go_cmd,
    input  logic       note_push,
    input  copy_note_t note_entry,
    input  logic       acq_push,
    input  lock_acq_t  acq_entry,
    input  logic       rel_push,
    input  logic       piece_done,
    input  lock_rel_t  retire_lock,
    input  trk_done_t  done_entry,
    // Room for the events in flight
    output logic       room,
    output logic       note_room,
    // Queues
    output logic       write_go_valid,
    input  logic       write_go_ready,
    output med_cmd_t   write_go,
    output logic       copy_note_valid,
    input  logic       copy_note_ready,
    output copy_note_t copy_note,
    output logic       acq_valid,
    input  logic       acq_ready,
    output lock_acq_t  acq,
    output logic       rel_valid,
    input  logic       rel_ready,
    output lock_rel_t  rel,
    output logic       free_valid,
    output tag_t       free_tag,
    output logic       done_valid,
    input  logic       done_ready,
    output trk_done_t  done
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned GO_DEPTH = TRK_GO_DEPTH;
  localparam int unsigned GO_COUNT_W = TRK_GO_COUNT_W;

  typedef struct packed {
    logic release_lock;
    lock_rel_t lock;
    logic free;
    tag_t tag;
  } retire_t;

  logic [OUT_COUNT_W-1:0] done_count;
  logic [GO_COUNT_W-1:0] go_count;
  logic [OUT_COUNT_W-1:0] acq_count;
  logic [OUT_COUNT_W-1:0] retire_count;
  logic [OUT_COUNT_W-1:0] note_count;
  logic unused_done_ready;
  logic unused_go_ready;
  logic unused_acq_ready;
  logic unused_retire_ready;
  logic unused_note_ready;
  retire_t retire_entry;
  logic retire_out_valid;
  retire_t retire_head;
  logic retire_pop;

  // Leave room in every queue for the events already in the pipeline. Every event may wait for
  // the media command queue, because the media port takes each command without waiting for the
  // data mover, so that queue drains whatever the events do.
  assign room = (done_count <= OUT_COUNT_W'(OUT_DEPTH - 3))
      && (acq_count <= OUT_COUNT_W'(OUT_DEPTH - 3))
      && (retire_count <= OUT_COUNT_W'(OUT_DEPTH - 3))
      && (go_count <= GO_COUNT_W'(GO_DEPTH - 3));

  // Only grants and media events become Copy notes. A staged piece never waits for note room,
  // because the engine stops taking notes while its staged pieces wait here.
  assign note_room = (note_count <= OUT_COUNT_W'(OUT_DEPTH - 3));

  // Media commands of granted pieces
  fxn_lib_fifo #(
      .T(med_cmd_t),
      .DEPTH(GO_DEPTH)
  ) u_go (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && go_push),
      .in_ready(unused_go_ready),
      .in_data(go_cmd),
      .out_valid(write_go_valid),
      .out_ready(write_go_ready),
      .out_data(write_go),
      .count(go_count)
  );

  // Copy source read grants and responses
  fxn_lib_fifo #(
      .T(copy_note_t),
      .DEPTH(OUT_DEPTH)
  ) u_note (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && note_push),
      .in_ready(unused_note_ready),
      .in_data(note_entry),
      .out_valid(copy_note_valid),
      .out_ready(copy_note_ready),
      .out_data(copy_note),
      .count(note_count)
  );

  // Lock requests
  fxn_lib_fifo #(
      .T(lock_acq_t),
      .DEPTH(OUT_DEPTH)
  ) u_acq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && acq_push),
      .in_ready(unused_acq_ready),
      .in_data(acq_entry),
      .out_valid(acq_valid),
      .out_ready(acq_ready),
      .out_data(acq),
      .count(acq_count)
  );

  // Release the lock, then return the tag, in that order so a reused tag never meets its old lock
  assign retire_entry.release_lock = rel_push;
  assign retire_entry.lock = retire_lock;
  assign retire_entry.free = piece_done;
  assign retire_entry.tag = retire_lock.tag;

  fxn_lib_fifo #(
      .T(retire_t),
      .DEPTH(OUT_DEPTH)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && (rel_push || piece_done)),
      .in_ready(unused_retire_ready),
      .in_data(retire_entry),
      .out_valid(retire_out_valid),
      .out_ready(retire_pop),
      .out_data(retire_head),
      .count(retire_count)
  );

  assign rel_valid = retire_out_valid && retire_head.release_lock;
  assign rel = retire_head.lock;
  assign retire_pop = retire_out_valid && (!retire_head.release_lock || rel_ready);
  assign free_valid = retire_pop && retire_head.free;
  assign free_tag = retire_head.tag;

  // Finished pieces
  fxn_lib_fifo #(
      .T(trk_done_t),
      .DEPTH(OUT_DEPTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && piece_done),
      .in_ready(unused_done_ready),
      .in_data(done_entry),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data(done),
      .count(done_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && go_push |-> unused_go_ready)
  else $error("fxn_track_event_out: media command queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && note_push |-> unused_note_ready)
  else $error("fxn_track_event_out: Copy note queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && acq_push |-> unused_acq_ready)
  else $error("fxn_track_event_out: acquire queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (rel_push || piece_done) |-> unused_retire_ready)
  else $error("fxn_track_event_out: retire queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && piece_done |-> unused_done_ready)
  else $error("fxn_track_event_out: done queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq
  ))
  else $error("fxn_track_event_out: acquire changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel
  ))
  else $error("fxn_track_event_out: release changed while waiting");
`endif

endmodule
