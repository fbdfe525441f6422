// Tracker command table proof harness

module fxn_formal_table
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_SLOT  = 4,
    // Pieces of one command
    parameter int unsigned MAX_PIECE = 3
) (
    input logic           clk,
    input logic           adm_valid,
    input adm_cmd_t       adm,
    input logic           split_end_valid,
    input trk_split_end_t split_end,
    input logic           done_valid,
    input trk_done_t      done,
    input logic           cpl_ready
);

  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned PIECE_W = $clog2(MAX_PIECE + 1);
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned CPL_PTR_W = $clog2(CPL_DEPTH);

  // Same layout as the table's own entry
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
  } entry_t;

  localparam logic [1:0] OP_INIT = 2'd0;
  localparam logic [1:0] OP_ABORT = 2'd1;
  localparam logic [1:0] OP_END = 2'd2;
  localparam logic [1:0] OP_DONE = 2'd3;

  logic rst_n;
  logic started;
  logic adm_ready;
  logic split_end_ready;
  logic done_ready;
  logic cpl_valid;
  cpl_req_t cpl;
  logic enq_valid;
  slot_t enq_slot;
  slot_t enq_second_slot;
  ns_t enq_ns;

  logic adm_take;
  logic end_take;
  logic done_take;
  logic cpl_take;
  logic [SLOT_IDX_W-1:0] adm_slot;
  logic [SLOT_IDX_W-1:0] adm_second;
  logic [SLOT_IDX_W-1:0] end_slot;
  logic [SLOT_IDX_W-1:0] done_slot;
  logic [SLOT_IDX_W-1:0] cpl_slot;

  // Every slot as the ports see it
  logic [NUM_SLOT-1:0] open;
  logic [NUM_SLOT-1:0] ended;
  logic [NUM_SLOT-1:0][PIECE_W-1:0] total;
  logic [NUM_SLOT-1:0][PIECE_W-1:0] done_count;
  logic [NUM_SLOT-1:0] fused;
  logic [NUM_SLOT-1:0][SLOT_IDX_W-1:0] partner;
  logic [NUM_SLOT-1:0] second;
  logic [NUM_SLOT-1:0] waiting_first;
  logic [NUM_SLOT-1:0] primary;
  logic [NUM_SLOT-1:0][SLOT_IDX_W-1:0] owner;
  logic [NUM_SLOT-1:0] owed;
  logic [NUM_SLOT-1:0] busy;
  logic [NUM_SLOT-1:0] finished;
  logic [NUM_SLOT-1:0] last_arrival;
  logic [NUM_SLOT-1:0] finishing;

  // Checked values
  logic adm_fresh;
  logic end_allowed;
  logic done_allowed;
  logic cpl_owed;
  logic [NUM_SLOT-1:0] kept_once;
  logic [NUM_SLOT-1:0] counts_agree;
  logic [8:0] pipe_sane;

  fxn_track_table #(
      .NUM_SLOT(NUM_SLOT)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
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
      .cpl(cpl)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  assign adm_take = adm_valid && adm_ready;
  assign end_take = split_end_valid && split_end_ready;
  assign done_take = done_valid && done_ready;
  assign cpl_take = cpl_valid && cpl_ready;
  assign adm_slot = SLOT_IDX_W'(adm.slot);
  assign adm_second = SLOT_IDX_W'(adm.second_slot);
  assign end_slot = SLOT_IDX_W'(split_end.slot);
  assign done_slot = SLOT_IDX_W'(done.slot);
  assign cpl_slot = SLOT_IDX_W'(cpl.slot);

  // A command is finished once its split has ended and every piece is done
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      busy[s] = open[s] || second[s] || owed[s];
      finished[s] = open[s] && ended[s] && (done_count[s] == total[s]);
    end
  end

  // Follow every slot from admission to its completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      ended <= '0;
      fused <= '0;
      second <= '0;
      waiting_first <= '0;
      owed <= '0;
      for (int s = 0; s < NUM_SLOT; s++) begin
        total[s] <= '0;
        done_count[s] <= '0;
        partner[s] <= '0;
        owner[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (adm_take && (adm_slot == s)) begin
          fused[s] <= adm.fused;
          partner[s] <= adm_second;
          ended[s] <= 1'b0;
          total[s] <= '0;
          done_count[s] <= '0;
          if (adm.abort) begin
            owed[s] <= 1'b1;
          end else begin
            open[s] <= 1'b1;
          end
        end
        if (adm_take && adm.fused && (adm_second == s)) begin
          second[s] <= 1'b1;
          waiting_first[s] <= 1'b1;
          owner[s] <= adm_slot;
          if (adm.abort) begin
            owed[s] <= 1'b1;
          end
        end
        if (end_take && (end_slot == s)) begin
          ended[s] <= 1'b1;
          total[s] <= PIECE_W'(split_end.count);
        end
        if (done_take && (done_slot == s)) begin
          done_count[s] <= done_count[s] + 1'b1;
        end
        if (finishing[s]) begin
          owed[s] <= 1'b1;
        end
        if (cpl_take && second[s] && waiting_first[s] && (cpl_slot == owner[s])) begin
          waiting_first[s] <= 1'b0;
        end
        if (cpl_take && (cpl_slot == s)) begin
          waiting_first[s] <= 1'b0;
          owed[s] <= 1'b0;
          open[s] <= 1'b0;
          second[s] <= 1'b0;
          ended[s] <= 1'b0;
          done_count[s] <= '0;
        end
      end
    end
  end

  // Mark the slots whose last piece or split end arrives, a pair as one
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      last_arrival[s] = (end_take && (end_slot == s)
          && (done_count[s] == PIECE_W'(split_end.count)))
          || (done_take && (done_slot == s) && ended[s]
          && ((done_count[s] + 1'b1) == total[s]));
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      finishing[s] = last_arrival[s] || (second[s] && last_arrival[owner[s]]);
    end
  end

  // Environment, as the rate limiter, the split and the event unit drive the table
  assign adm_fresh = (32'(adm.slot) < NUM_SLOT) && !busy[adm_slot]
      && (!adm.fused || ((32'(adm.second_slot) < NUM_SLOT) && (adm_second != adm_slot)
      && !busy[adm_second]));
  assign end_allowed = (32'(split_end.slot) < NUM_SLOT) && open[end_slot] && !ended[end_slot]
      && !owed[end_slot] && (split_end.count <= blkcnt_t'(MAX_PIECE))
      && (PIECE_W'(split_end.count) >= done_count[end_slot]);
  assign done_allowed = (32'(done.slot) < NUM_SLOT) && open[done_slot] && !owed[done_slot]
      && (done_count[done_slot] != PIECE_W'(MAX_PIECE))
      && (!ended[done_slot] || (done_count[done_slot] < total[done_slot]));

  assume property (@(posedge clk) !adm_valid || adm_fresh);
  assume property (@(posedge clk) !split_end_valid || end_allowed);
  assume property (@(posedge clk) !done_valid || done_allowed);

  // A completion names an owed slot, and the Compare of a pair leaves before its Write
  assign cpl_owed = (32'(cpl.slot) < NUM_SLOT) && owed[cpl_slot]
      && !(second[cpl_slot] && waiting_first[cpl_slot]);

  assert property (@(posedge clk) !rst_n || !cpl_valid || cpl_owed);

  // Count the copies of every owed completion in the pipeline and the completion FIFO
  logic [3:0] copies[NUM_SLOT];
  logic [1:0] read_kind;
  logic [1:0] work_kind;
  logic [SLOT_IDX_W-1:0] read_slot;
  logic [SLOT_IDX_W-1:0] work_slot;
  logic [SLOT_IDX_W-1:0] forward_slot;
  entry_t stored[NUM_SLOT];
  entry_t forward_entry;
  logic [1:0] in_flight_done[NUM_SLOT];
  logic [NUM_SLOT-1:0] in_flight_end;
  logic [NUM_SLOT-1:0] in_flight_init;
  logic [NUM_SLOT-1:0] in_flight_op;
  logic [CPL_DEPTH-1:0] queued;
  logic [CPL_DEPTH-1:0] half_sent;
  logic [CPL_DEPTH-1:0][SLOT_IDX_W-1:0] queued_slot;
  logic [CPL_DEPTH-1:0][SLOT_IDX_W-1:0] queued_second;
  logic [CPL_DEPTH-1:0] queued_fused;
  logic [CPL_DEPTH-1:0] queued_sane;
  logic [SLOT_IDX_W-1:0] finish_slot;
  logic [SLOT_IDX_W-1:0] finish_second;
  logic finish_sane;
  logic abort_sane;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_stored
    assign stored[s] = u_table.u_entry.g_flops.storage[s];
  end

  for (genvar i = 0; i < CPL_DEPTH; i++) begin : g_queued
    logic [CPL_PTR_W-1:0] index;
    assign index = CPL_PTR_W'(u_table.u_finish.g_flops.read_ptr + CPL_PTR_W'(i));
    assign queued[i] = 32'(i) < 32'(u_table.finish_count);
    assign half_sent[i] = (i == 0) && u_table.cpl_second;
    assign queued_slot[i] = SLOT_IDX_W'(u_table.u_finish.g_flops.storage[index].slot);
    assign queued_second[i] = SLOT_IDX_W'(u_table.u_finish.g_flops.storage[index].second_slot);
    assign queued_fused[i] = u_table.u_finish.g_flops.storage[index].fused;
    assign queued_sane[i] = !queued[i]
        || ((half_sent[i] || ((32'(u_table.u_finish.g_flops.storage[index].slot) < NUM_SLOT)
        && primary[queued_slot[i]] && owed[queued_slot[i]]
        && (queued_fused[i] == fused[queued_slot[i]])
        && (!queued_fused[i] || (u_table.u_finish.g_flops.storage[index].second_slot
        == slot_t'(partner[queued_slot[i]])))))
        && (!queued_fused[i] || ((32'(u_table.u_finish.g_flops.storage[index].second_slot)
        < NUM_SLOT) && second[queued_second[i]] && owed[queued_second[i]]
        && (waiting_first[queued_second[i]] == !half_sent[i]))));
  end

  assign read_kind = u_table.read_req.kind;
  assign work_kind = u_table.work_req.kind;
  assign read_slot = SLOT_IDX_W'(u_table.read_req.slot);
  assign work_slot = SLOT_IDX_W'(u_table.work_req.slot);
  assign forward_slot = SLOT_IDX_W'(u_table.forward_slot);
  assign forward_entry = u_table.forward_entry;
  assign finish_slot = SLOT_IDX_W'(u_table.finish_entry.slot);
  assign finish_second = SLOT_IDX_W'(u_table.finish_entry.second_slot);

  assign finish_sane = !u_table.work_valid || !u_table.finish
      || ((u_table.finish_entry.slot == slot_t'(finish_slot)) && primary[finish_slot] && owed[finish_slot]
      && (u_table.finish_entry.fused == fused[finish_slot])
      && (!u_table.finish_entry.fused || (u_table.finish_entry.second_slot == slot_t'(partner[finish_slot]))));
  assign abort_sane = !u_table.read_valid || (read_kind != OP_ABORT)
      || (primary[read_slot] && owed[read_slot] && !open[read_slot]
      && (u_table.read_req.fused == fused[read_slot])
      && (!fused[read_slot] || (u_table.read_req.second_slot == slot_t'(partner[read_slot]))));

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      primary[s] = open[s] || (owed[s] && !second[s]);
      in_flight_done[s] = 2'(u_table.read_valid && (read_kind == OP_DONE) && (read_slot == s))
          + 2'(u_table.work_valid && (work_kind == OP_DONE) && (work_slot == s));
      in_flight_end[s] = (u_table.read_valid && (read_kind == OP_END) && (read_slot == s))
          || (u_table.work_valid && (work_kind == OP_END) && (work_slot == s));
      in_flight_init[s] = (u_table.read_valid && (read_kind == OP_INIT) && (read_slot == s))
          || (u_table.work_valid && (work_kind == OP_INIT) && (work_slot == s));
      in_flight_op[s] = (u_table.read_valid && (read_slot == s))
          || (u_table.work_valid && (work_slot == s));
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      copies[s] = '0;

      // Entries in the completion FIFO, less the Compare half already sent
      for (int i = 0; i < CPL_DEPTH; i++) begin
        if (queued[i] && !half_sent[i] && (queued_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (queued[i] && queued_fused[i] && (queued_second[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end

      // The finishing operation in the last stage
      if (u_table.work_valid && u_table.finish) begin
        if (finish_slot == s) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (u_table.finish_entry.fused && (finish_second == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end

      // An operation read for a command that the ports already count as finished
      if (u_table.read_valid && (read_kind == OP_ABORT)) begin
        if (read_slot == s) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (u_table.read_req.fused && (SLOT_IDX_W'(u_table.read_req.second_slot) == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      if (u_table.read_valid && ((read_kind == OP_END) || (read_kind == OP_DONE))
          && owed[read_slot] && open[read_slot]) begin
        if (read_slot == s) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (fused[read_slot] && (partner[read_slot] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end

      kept_once[s] = (copies[s] == (owed[s] ? 4'd1 : 4'd0));
    end
  end

  // Every owed completion is held exactly once, so none is lost or sent twice
  assert property (@(posedge clk) !rst_n || (kept_once == '1));

  // Lemmas for the induction, the entries agree with the counts at the ports
  logic [NUM_SLOT-1:0][11:0] slot_sane;
  entry_t base[NUM_SLOT];
  logic init_sane;

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      base[s] = in_flight_init[s] ? '0 : stored[s];
      if (!open[s]) begin
        counts_agree[s] = 1'b1;
      end else begin
        counts_agree[s] = (base[s].done_count + blkcnt_t'(in_flight_done[s])
            == blkcnt_t'(done_count[s]))
            && ((base[s].ended || in_flight_end[s]) == ended[s])
            && (!base[s].ended || !in_flight_end[s])
            && (!base[s].ended || (base[s].total == blkcnt_t'(total[s])))
            && (in_flight_init[s] || (stored[s].fused == fused[s]))
            && (in_flight_init[s] || !fused[s]
            || (stored[s].second_slot == slot_t'(partner[s])));
      end
      slot_sane[s][0] = !ended[s] || (done_count[s] <= total[s]);
      slot_sane[s][1] = (32'(done_count[s]) <= MAX_PIECE) && (32'(total[s]) <= MAX_PIECE);
      slot_sane[s][2] = !open[s] || !second[s];
      slot_sane[s][3] = !open[s] || (owed[s] == finished[s]);
      slot_sane[s][4] = open[s] || (!ended[s] && (done_count[s] == '0));
      slot_sane[s][5] = busy[s] || !in_flight_op[s];
      slot_sane[s][6] = !in_flight_init[s] || open[s];
      slot_sane[s][7] = !primary[s] || !fused[s] || ((partner[s] != s) && second[partner[s]]
          && waiting_first[partner[s]] && (owner[partner[s]] == SLOT_IDX_W'(s))
          && (owed[partner[s]] == owed[s]));
      slot_sane[s][8] = !second[s] || !waiting_first[s] || ((owner[s] != s) && primary[owner[s]]
          && fused[owner[s]] && (partner[owner[s]] == SLOT_IDX_W'(s)) && (owed[owner[s]] == owed[s]));
      slot_sane[s][9] = !second[s] || waiting_first[s] || owed[s];
      slot_sane[s][10] = second[s] || !waiting_first[s];
      slot_sane[s][11] = !in_flight_op[s] || primary[s];
    end
  end

  assign pipe_sane[0] = (32'(u_table.finish_count) + 32'(u_table.read_valid)
      + 32'(u_table.work_valid) <= CPL_DEPTH);
  assign pipe_sane[1] = (u_table.u_finish.g_flops.write_ptr
      == CPL_PTR_W'(u_table.u_finish.g_flops.read_ptr + CPL_PTR_W'(u_table.finish_count)));
  assign pipe_sane[2] = u_table.u_finish.accepting || (u_table.finish_count == '0);
  assign pipe_sane[3] = !u_table.cpl_second || (u_table.finish_valid && u_table.finish_head.fused);
  assign pipe_sane[4] = !u_table.forward_valid || (stored[forward_slot] == forward_entry);
  assign pipe_sane[5] = !u_table.work_valid || (u_table.current == stored[work_slot]);
  assign pipe_sane[6] = !u_table.read_valid || !u_table.work_valid || (read_slot != work_slot)
      || (read_kind != OP_INIT);
  assign pipe_sane[7] = (!u_table.read_valid || (32'(u_table.read_req.slot) < NUM_SLOT))
      && (!u_table.work_valid || (32'(u_table.work_req.slot) < NUM_SLOT));
  assign pipe_sane[8] = (queued_sane == '1) && finish_sane && abort_sane;
  assign init_sane = (!u_table.read_valid || (read_kind != OP_INIT)
      || ((u_table.read_req.fused == fused[read_slot]) && (!fused[read_slot]
      || (u_table.read_req.second_slot == slot_t'(partner[read_slot])))))
      && (!u_table.work_valid || (work_kind != OP_INIT)
      || ((u_table.work_req.fused == fused[work_slot]) && (!fused[work_slot]
      || (u_table.work_req.second_slot == slot_t'(partner[work_slot])))));

  assert property (@(posedge clk) !rst_n || (counts_agree == '1));
  assert property (@(posedge clk) !rst_n || (slot_sane[0] == '1));
  assert property (@(posedge clk) !rst_n || (slot_sane[1] == '1));
  assert property (@(posedge clk) !rst_n || (slot_sane[2] == '1));
  assert property (@(posedge clk) !rst_n || (slot_sane[3] == '1));
  assert property (@(posedge clk) !rst_n || pipe_sane[0]);
  assert property (@(posedge clk) !rst_n || pipe_sane[1]);
  assert property (@(posedge clk) !rst_n || pipe_sane[2]);
  assert property (@(posedge clk) !rst_n || pipe_sane[3]);
  assert property (@(posedge clk) !rst_n || pipe_sane[4]);
  assert property (@(posedge clk) !rst_n || pipe_sane[5]);
  assert property (@(posedge clk) !rst_n || pipe_sane[6]);
  assert property (@(posedge clk) !rst_n || pipe_sane[7]);
  assert property (@(posedge clk) !rst_n || (queued_sane == '1));
  assert property (@(posedge clk) !rst_n || finish_sane);
  assert property (@(posedge clk) !rst_n || abort_sane);
  assert property (@(posedge clk) !rst_n || init_sane);

endmodule
