// Tracker command table

module fxn_track_table
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_SLOT = 512
) (
    input  logic           clk,
    input  logic           rst_n,
    // Admitted commands
    input  logic           adm_valid,
    output logic           adm_ready,
    input  adm_cmd_t       adm,
    output logic           enq_valid,
    output slot_t          enq_slot,
    output slot_t          enq_second_slot,
    output ns_t            enq_ns,
    // Progress of each command
    input  logic           split_end_valid,
    output logic           split_end_ready,
    input  trk_split_end_t split_end,
    input  logic           done_valid,
    output logic           done_ready,
    input  trk_done_t      done,
    // Completions
    output logic           cpl_valid,
    input  logic           cpl_ready,
    output cpl_req_t       cpl
);

  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam status_t STATUS_SQ_DELETED = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_ABORT_SQ_DELETION
  };

  typedef enum logic [1:0] {
    OP_INIT  = 2'd0,
    OP_ABORT = 2'd1,
    OP_END   = 2'd2,
    OP_DONE  = 2'd3
  } table_op_e;

  typedef struct packed {
    table_op_e kind;
    slot_t slot;
    blkcnt_t count;
    status_t status;
    status_t second_status;
    logic fused;
    slot_t second_slot;
    logic deleted;
    logic [RANGE_IDX_W-1:0] range;
  } table_req_t;

  typedef struct packed {
    blkcnt_t done_count;
    blkcnt_t total;
    logic ended;
    logic cut;
    logic failed;
    blkcnt_t best_offset;
    status_t best_status;
    logic fused;
    slot_t second_slot;
    status_t second_status;
    logic [RANGE_IDX_W-1:0] best_range;
  } table_entry_t;

  // A fused pair finishes as one entry and leaves as two completions, Compare first
  typedef struct packed {
    slot_t   slot;
    status_t status;
    logic    fused;
    slot_t   second_slot;
    status_t second_status;
    logic [RANGE_IDX_W-1:0] range;
  } finish_t;

  logic [2:0] request;
  logic [2:0] grant;
  logic [1:0] unused_grant_index;
  logic unused_grant_valid;
  logic room;
  logic [CPL_COUNT_W-1:0] finish_count;
  logic unused_finish_ready;

  logic read_valid;
  table_req_t read_req;
  table_req_t next_req;
  logic work_valid;
  table_req_t work_req;
  table_entry_t stored;
  table_entry_t current;
  table_entry_t updated;
  logic write_entry;
  logic forward_valid;
  slot_t forward_slot;
  table_entry_t forward_entry;
  logic finish;
  finish_t finish_entry;
  logic finish_valid;
  finish_t finish_head;
  blkcnt_t done_next;
  logic take_failure;
  logic unused_adm_fields;
  logic cpl_second;
  logic cpl_take;

  // Serve intake, split ends and finished pieces in turn
  assign room = (32'(finish_count) + 32'(read_valid) + 32'(work_valid)) < CPL_DEPTH;
  assign request = {done_valid, split_end_valid, adm_valid} & {3{room}};

  fxn_lib_rr_arb #(
      .N(3)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(1'b1),
      .grant(grant),
      .grant_index(unused_grant_index),
      .grant_valid(unused_grant_valid)
  );

  assign adm_ready = grant[0];
  assign split_end_ready = grant[1];
  assign done_ready = grant[2];

  assign unused_adm_fields = ^{adm.sqid, adm.tenant, adm.bytes};

  // Queue the command for splitting as its entry is opened
  assign enq_valid = adm_valid && adm_ready && !adm.abort;
  assign enq_slot = adm.slot;
  assign enq_second_slot = adm.fused ? adm.second_slot : adm.slot;
  assign enq_ns = adm.ns;

  always_comb begin
    next_req = '0;
    if (grant[0]) begin
      next_req.kind = adm.abort ? OP_ABORT : OP_INIT;
      next_req.slot = adm.slot;
      next_req.fused = adm.fused;
      next_req.second_slot = adm.second_slot;
    end else if (grant[1]) begin
      next_req.kind = OP_END;
      next_req.slot = split_end.slot;
      next_req.count = split_end.count;
      next_req.deleted = split_end.deleted;
    end else begin
      next_req.kind = OP_DONE;
      next_req.slot = done.slot;
      next_req.count = done.blk_offset;
      next_req.status = done.status;
      next_req.second_status = done.second_status;
      next_req.range = done.range;
    end
  end

  // Read the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      work_valid <= 1'b0;
    end else begin
      read_valid <= grant != '0;
      work_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_req <= next_req;
    work_req <= read_req;
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH($bits(table_entry_t))
  ) u_entry (
      .clk(clk),
      .write_en(work_valid && write_entry),
      .write_addr(SLOT_IDX_W'(work_req.slot)),
      .write_data(updated),
      .read_en(read_valid),
      .read_addr(SLOT_IDX_W'(read_req.slot)),
      .read_data(stored)
  );

  // Forward an entry written in the cycle its read was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= work_valid && write_entry;
    end
  end

  always_ff @(posedge clk) begin
    forward_slot  <= work_req.slot;
    forward_entry <= updated;
  end

  assign current = (forward_valid && (forward_slot == work_req.slot)) ? forward_entry : stored;

  // Update counts and keep the failure of the lowest piece
  assign done_next = current.done_count + 1'b1;
  assign take_failure = status_is_error(
      work_req.status
  ) && (!current.failed || (work_req.count < current.best_offset));

  always_comb begin
    updated = current;
    write_entry = 1'b1;
    finish = 1'b0;
    case (work_req.kind)
      OP_INIT: begin
        updated = '0;
        updated.fused = work_req.fused;
        updated.second_slot = work_req.second_slot;
      end
      OP_ABORT: begin
        write_entry = 1'b0;
        finish = 1'b1;
      end
      OP_END: begin
        updated.ended = 1'b1;
        updated.cut = work_req.deleted;
        updated.total = work_req.count;
        finish = (current.done_count == work_req.count);
      end
      default: begin
        updated.done_count = done_next;
        if (take_failure) begin
          updated.failed = 1'b1;
          updated.best_offset = work_req.count;
          updated.best_status = work_req.status;
          updated.best_range = work_req.range;
        end
        if (current.fused) begin
          updated.second_status = work_req.second_status;
        end
        finish = current.ended && (done_next == current.total);
      end
    endcase
  end

  always_comb begin
    finish_entry.slot  = work_req.slot;
    finish_entry.range = '0;
    // A command cut for SQ deletion or a controller stop takes the abort status once its issued
    // pieces are done, whatever they reported
    if ((work_req.kind == OP_ABORT) || updated.cut) begin
      finish_entry.status = STATUS_SQ_DELETED;
      finish_entry.fused = (work_req.kind == OP_ABORT) ? work_req.fused : current.fused;
      finish_entry.second_slot = (work_req.kind == OP_ABORT) ? work_req.second_slot :
          current.second_slot;
      finish_entry.second_status = STATUS_SQ_DELETED;
    end else begin
      finish_entry.status = updated.failed ? updated.best_status : STATUS_SUCCESS;
      finish_entry.range = updated.failed ? updated.best_range : '0;
      finish_entry.fused = current.fused;
      finish_entry.second_slot = current.second_slot;
      finish_entry.second_status = updated.second_status;
    end
  end

  // Send completions
  fxn_lib_fifo #(
      .T(finish_t),
      .DEPTH(CPL_DEPTH)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(work_valid && finish),
      .in_ready(unused_finish_ready),
      .in_data(finish_entry),
      .out_valid(finish_valid),
      .out_ready(cpl_take),
      .out_data(finish_head),
      .count(finish_count)
  );

  assign cpl_take = cpl_valid && cpl_ready && (!finish_head.fused || cpl_second);
  assign cpl_valid = finish_valid;
  assign cpl.slot = cpl_second ? finish_head.second_slot : finish_head.slot;
  assign cpl.status = cpl_second ? finish_head.second_status : finish_head.status;
  // A failed Copy reports its failing source range in DW0, and every other command reports zero
  assign cpl.dw0 = cpl_second ? '0 : 32'(finish_head.range);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_second <= 1'b0;
    end else if (cpl_valid && cpl_ready) begin
      cpl_second <= finish_head.fused && !cpl_second;
    end
  end

`ifndef SYNTHESIS
  logic [NUM_SLOT-1:0] open_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_slot <= '0;
    end else begin
      if (work_valid && finish) begin
        open_slot[SLOT_IDX_W'(work_req.slot)] <= 1'b0;
      end
      if (work_valid && (work_req.kind == OP_INIT)) begin
        open_slot[SLOT_IDX_W'(work_req.slot)] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (work_req.kind == OP_INIT || work_req.kind == OP_ABORT)
      |-> !open_slot[SLOT_IDX_W'(work_req.slot)])
  else $error("fxn_track_table: slot admitted while its command is open");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (work_req.kind == OP_END || work_req.kind == OP_DONE)
      |-> open_slot[SLOT_IDX_W'(work_req.slot)])
  else $error("fxn_track_table: progress for a slot with no open command");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (work_req.kind == OP_END) |-> !current.ended
      && current.done_count <= work_req.count)
  else $error("fxn_track_table: split ended twice or more pieces done than issued");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (work_req.kind == OP_DONE) && current.ended |-> done_next <= current.total)
  else $error("fxn_track_table: more pieces done than issued");
  assert property (@(posedge clk) disable iff (!rst_n) work_valid && finish |-> unused_finish_ready)
  else $error("fxn_track_table: completion queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl
  ))
  else $error("fxn_track_table: completion changed while waiting");

  // Follow each finished command to its completion, so every slot is completed exactly once
  logic [  NUM_SLOT-1:0] owed_slot;
  logic [  NUM_SLOT-1:0] first_owed;
  logic [SLOT_IDX_W-1:0] finish_second;

  assign finish_second = SLOT_IDX_W'(finish_entry.second_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_slot  <= '0;
      first_owed <= '0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        owed_slot[SLOT_IDX_W'(cpl.slot)] <= 1'b0;
        if (finish_head.fused && !cpl_second) begin
          first_owed[SLOT_IDX_W'(finish_head.second_slot)] <= 1'b0;
        end
      end
      if (work_valid && finish) begin
        owed_slot[SLOT_IDX_W'(finish_entry.slot)] <= 1'b1;
        if (finish_entry.fused) begin
          owed_slot[finish_second]  <= 1'b1;
          first_owed[finish_second] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && (work_req.kind == OP_INIT || work_req.kind == OP_ABORT)
      |-> !owed_slot[SLOT_IDX_W'(work_req.slot)]
      && (!work_req.fused || !owed_slot[SLOT_IDX_W'(work_req.second_slot)]))
  else $error("fxn_track_table: slot admitted before its last completion left");
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && finish |-> !owed_slot[SLOT_IDX_W'(finish_entry.slot)]
      && (!finish_entry.fused || !owed_slot[finish_second]))
  else $error("fxn_track_table: command finished twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> owed_slot[SLOT_IDX_W'(cpl.slot)] && !first_owed[SLOT_IDX_W'(cpl.slot)])
  else $error("fxn_track_table: completion that is not owed or that passes its Compare");
`endif

endmodule
