// Decode proof harness

module fxn_formal_decode
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED,
    parameter int unsigned NUM_SLOT = 8
) (
    input logic                        clk,
    input logic                        ctrl_en,
    input ns_cfg_t                     ns_cfg      [CFG.num_ns],
    input io_cfg_t                     io_cfg,
    input logic       [CFG.num_qp-1:0] sq_deleting,
    input logic                        sqe_valid,
    input sqe_t                        sqe,
    input logic                        cpl_ready,
    input logic                        admin_ready,
    input logic                        adm_ready
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned QP_IDX_W = $clog2(NUM_QP);
  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned COPY_W = 5;
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned CPL_PTR_W = $clog2(CPL_DEPTH);
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);

  logic rst_n;
  logic started;
  logic sqe_ready;
  logic ctx_valid;
  cmd_ctx_t ctx;
  logic cpl_valid;
  cpl_req_t cpl;
  logic admin_valid;
  admin_cmd_t admin;
  logic adm_valid;
  adm_req_t adm;
  logic [NUM_QP-1:0] fused_held;

  fxn_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(sq_deleting),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .adm_valid(adm_valid),
      .adm_ready(adm_ready),
      .adm(adm),
      .fused_held(fused_held)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Handshakes at the ports
  logic take;
  logic cpl_take;
  logic admin_take;
  logic adm_take;
  logic pair_take;
  logic [SLOT_IDX_W-1:0] take_index;
  logic [SLOT_IDX_W-1:0] ctx_index;
  logic [SLOT_IDX_W-1:0] cpl_index;
  logic [SLOT_IDX_W-1:0] admin_index;
  logic [SLOT_IDX_W-1:0] adm_index;
  logic [SLOT_IDX_W-1:0] second_index;

  assign take = sqe_valid && sqe_ready;
  assign cpl_take = cpl_valid && cpl_ready;
  assign admin_take = admin_valid && admin_ready;
  assign adm_take = adm_valid && adm_ready;
  assign pair_take = adm_take && adm.fused;
  assign take_index = SLOT_IDX_W'(sqe.slot);
  assign ctx_index = SLOT_IDX_W'(ctx.slot);
  assign cpl_index = SLOT_IDX_W'(cpl.slot);
  assign admin_index = SLOT_IDX_W'(admin.slot);
  assign adm_index = SLOT_IDX_W'(adm.slot);
  assign second_index = SLOT_IDX_W'(adm.second_slot);

  // Follow every slot from its entry to the place decode passes it to
  logic [NUM_SLOT-1:0] in_decode;
  logic [NUM_SLOT-1:0] ctx_sent;
  logic [NUM_SLOT-1:0] rejected;
  logic [SLOT_IDX_W-1:0] checked_index;
  logic checked_fail;

  assign checked_index = SLOT_IDX_W'(u_decode.status_entry.slot);
  assign checked_fail = u_decode.status_checks.field_fail || u_decode.rest_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_decode <= '0;
      ctx_sent <= '0;
      rejected <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if ((cpl_take && (cpl_index == s)) || (admin_take && (admin_index == s))
            || (adm_take && (adm_index == s)) || (pair_take && (second_index == s))) begin
          in_decode[s] <= 1'b0;
        end
        if (ctx_valid && (ctx_index == s)) begin
          ctx_sent[s] <= 1'b1;
        end
        if (u_decode.advance && (checked_index == s)) begin
          rejected[s] <= checked_fail;
        end
        if (take && (take_index == s)) begin
          in_decode[s] <= 1'b1;
          ctx_sent[s] <= 1'b0;
          rejected[s] <= 1'b0;
        end
      end
    end
  end

  // Environment, as fetch passes a free slot of an existing SQ
  assume property (@(posedge clk) !rst_n || !take
      || ((32'(sqe.slot) < NUM_SLOT) && !in_decode[take_index] && (32'(sqe.qid) < NUM_QP)));

  // Every output names a slot that decode holds and has broadcast
  function automatic logic owned(input slot_t slot, input logic [NUM_SLOT-1:0] held,
                                 input logic [NUM_SLOT-1:0] sent);
    return (32'(slot) < NUM_SLOT) && held[SLOT_IDX_W'(slot)] && sent[SLOT_IDX_W'(slot)];
  endfunction

  assert property (@(posedge clk) !rst_n || !cpl_take || owned(cpl.slot, in_decode, ctx_sent));
  assert property (@(posedge clk) !rst_n || !admin_take || owned(admin.slot, in_decode, ctx_sent));
  assert property (@(posedge clk) !rst_n || !adm_take || owned(adm.slot, in_decode, ctx_sent));
  assert property (@(posedge clk) !rst_n || !pair_take
      || (owned(adm.second_slot, in_decode, ctx_sent) && (adm.second_slot != adm.slot)));

  // Outputs in one cycle name different slots
  assert property (@(posedge clk) !rst_n || !(cpl_take && admin_take) || (cpl.slot != admin.slot));
  assert property (@(posedge clk) !rst_n || !(cpl_take && adm_take)
      || ((cpl.slot != adm.slot) && (!adm.fused || (cpl.slot != adm.second_slot))));
  assert property (@(posedge clk) !rst_n || !(admin_take && adm_take)
      || ((admin.slot != adm.slot) && (!adm.fused || (admin.slot != adm.second_slot))));

  // The context goes out once, while the command is in decode
  assert property (@(posedge clk) !rst_n || !ctx_valid
      || ((32'(ctx.slot) < NUM_SLOT) && in_decode[ctx_index] && !ctx_sent[ctx_index]));

  // A command that failed a check never reaches admission
  assert property (@(posedge clk) !rst_n || !adm_take || (!rejected[adm_index]
      && (!adm.fused || !rejected[second_index])));

  // Count the copies of every command across the stages, the held firsts and the outputs
  logic [NUM_SLOT-1:0][COPY_W-1:0] copies;
  logic [NUM_SLOT-1:0] kept_once;
  logic [NUM_QP-1:0][SLOT_IDX_W-1:0] held_index;
  logic [CPL_DEPTH-1:0] cpl_held;
  logic [CPL_DEPTH-1:0][SLOT_IDX_W-1:0] cpl_slot;
  logic [OUT_DEPTH-1:0] admin_held;
  logic [OUT_DEPTH-1:0][SLOT_IDX_W-1:0] admin_slot;
  logic [OUT_DEPTH-1:0] adm_held;
  logic [OUT_DEPTH-1:0][SLOT_IDX_W-1:0] adm_slot;
  logic [OUT_DEPTH-1:0][SLOT_IDX_W-1:0] adm_second;
  logic [OUT_DEPTH-1:0] adm_fused;

  for (genvar q = 0; q < NUM_QP; q++) begin : g_held
    assign held_index[q] = SLOT_IDX_W'(u_decode.u_route.u_slot_ram.g_flops.storage[q]);
  end

  for (genvar i = 0; i < CPL_DEPTH; i++) begin : g_cpl
    logic [CPL_PTR_W-1:0] index;
    assign index = CPL_PTR_W'(u_decode.u_route.u_cpl_fifo.g_flops.read_ptr + CPL_PTR_W'(i));
    assign cpl_held[i] = (32'(i) < 32'(u_decode.u_route.cpl_count));
    assign cpl_slot[i] = SLOT_IDX_W'(u_decode.u_route.u_cpl_fifo.g_flops.storage[index].slot);
  end

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out
    logic [OUT_PTR_W-1:0] admin_ptr;
    logic [OUT_PTR_W-1:0] adm_ptr;
    assign admin_ptr = OUT_PTR_W'(u_decode.u_route.u_admin_fifo.g_flops.read_ptr + OUT_PTR_W'(i));
    assign adm_ptr = OUT_PTR_W'(u_decode.u_route.u_adm_fifo.g_flops.read_ptr + OUT_PTR_W'(i));
    assign admin_held[i] = (32'(i) < 32'(u_decode.u_route.admin_count));
    assign admin_slot[i] = SLOT_IDX_W'(u_decode.u_route.u_admin_fifo.g_flops.storage[admin_ptr].slot);
    assign adm_held[i] = (32'(i) < 32'(u_decode.u_route.adm_count));
    assign adm_slot[i] = SLOT_IDX_W'(u_decode.u_route.u_adm_fifo.g_flops.storage[adm_ptr].slot);
    assign adm_second[i] = SLOT_IDX_W'(u_decode.u_route.u_adm_fifo.g_flops.storage[adm_ptr].second_slot);
    assign adm_fused[i] = u_decode.u_route.u_adm_fifo.g_flops.storage[adm_ptr].fused;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      copies[s] = '0;
      if (u_decode.field_valid && (SLOT_IDX_W'(u_decode.field_entry.slot) == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_decode.sum_valid && (SLOT_IDX_W'(u_decode.sum_entry.slot) == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_decode.range_valid && (SLOT_IDX_W'(u_decode.range_entry.slot) == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_decode.status_valid && (checked_index == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_decode.u_route.route_valid && (SLOT_IDX_W'(u_decode.u_route.route_entry.slot) == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      for (int q = 0; q < NUM_QP; q++) begin
        if (fused_held[q] && (held_index[q] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      for (int i = 0; i < CPL_DEPTH; i++) begin
        if (cpl_held[i] && (cpl_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (admin_held[i] && (admin_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (adm_held[i] && (adm_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (adm_held[i] && adm_fused[i] && (adm_second[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      kept_once[s] = (copies[s] == COPY_W'(in_decode[s]));
    end
  end

  // Every command taken is held exactly once until it is passed on
  assert property (@(posedge clk) !rst_n || (kept_once == '1));

  // Lemmas for the induction
  localparam int unsigned KEY_W = SLOT_W + 32 + LBA_W + NLB_W + 1 + STATUS_W;

  logic [NUM_QP-1:0] held_sane;
  logic [7:0] stage_sane;
  logic fifo_sane;
  logic route_sane;
  logic drop_sane;

  function automatic logic real_entry(input logic valid, input sqe_t entry,
                                      input logic [NUM_SLOT-1:0] sent);
    return !valid || ((32'(entry.slot) < NUM_SLOT) && (32'(entry.qid) < NUM_QP)
        && !sent[SLOT_IDX_W'(entry.slot)]);
  endfunction

  // A held first sits in both tables of its SQ, which is an I/O SQ
  for (genvar q = 0; q < NUM_QP; q++) begin : g_held_sane
    assign held_sane[q] = !fused_held[q] || ((q != 0)
        && (u_decode.u_route.u_key_ram.g_flops.storage[q][KEY_W-1-:SLOT_W]
        == u_decode.u_route.u_slot_ram.g_flops.storage[q])
        && (32'(u_decode.u_route.u_slot_ram.g_flops.storage[q]) < NUM_SLOT)
        && ctx_sent[held_index[q]]
        && (u_decode.u_route.u_key_ram.g_flops.storage[q][STATUS_W]
        == rejected[held_index[q]]));
  end

  assign stage_sane[0] = real_entry(u_decode.field_valid, u_decode.field_entry, ctx_sent);
  assign stage_sane[1] = real_entry(u_decode.sum_valid, u_decode.sum_entry, ctx_sent);
  assign stage_sane[2] = real_entry(u_decode.range_valid, u_decode.range_entry, ctx_sent);
  assign stage_sane[3] = real_entry(u_decode.status_valid, u_decode.status_entry, ctx_sent);
  assign stage_sane[4] = real_entry(u_decode.u_route.route_valid, u_decode.u_route.route_entry, '0)
      && (!ctx_valid || u_decode.u_route.route_valid);

  always_comb begin
    stage_sane[5] = 1'b1;
    for (int i = 0; i < CPL_DEPTH; i++) begin
      if (cpl_held[i] && ((32'(u_decode.u_route.u_cpl_fifo.g_flops.storage[CPL_PTR_W'(
          u_decode.u_route.u_cpl_fifo.g_flops.read_ptr + CPL_PTR_W'(i))].slot) >= NUM_SLOT)
          || !ctx_sent[cpl_slot[i]])) begin
        stage_sane[5] = 1'b0;
      end
    end
    stage_sane[6] = 1'b1;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (admin_held[i] && ((32'(u_decode.u_route.u_admin_fifo.g_flops.storage[OUT_PTR_W'(
          u_decode.u_route.u_admin_fifo.g_flops.read_ptr + OUT_PTR_W'(i))].slot) >= NUM_SLOT)
          || !ctx_sent[admin_slot[i]])) begin
        stage_sane[6] = 1'b0;
      end
    end
    stage_sane[7] = 1'b1;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (adm_held[i] && ((32'(u_decode.u_route.u_adm_fifo.g_flops.storage[OUT_PTR_W'(
          u_decode.u_route.u_adm_fifo.g_flops.read_ptr + OUT_PTR_W'(i))].slot) >= NUM_SLOT)
          || !ctx_sent[adm_slot[i]] || rejected[adm_slot[i]]
          || (adm_fused[i] && ((32'(u_decode.u_route.u_adm_fifo.g_flops.storage[OUT_PTR_W'(
          u_decode.u_route.u_adm_fifo.g_flops.read_ptr + OUT_PTR_W'(i))].second_slot) >= NUM_SLOT)
          || !ctx_sent[adm_second[i]] || rejected[adm_second[i]])))) begin
        stage_sane[7] = 1'b0;
      end
    end
  end

  assign fifo_sane = (32'(u_decode.u_route.cpl_count) <= CPL_DEPTH)
      && (32'(u_decode.u_route.admin_count) <= OUT_DEPTH)
      && (32'(u_decode.u_route.adm_count) <= OUT_DEPTH)
      && (u_decode.u_route.u_cpl_fifo.g_flops.write_ptr
      == CPL_PTR_W'(u_decode.u_route.u_cpl_fifo.g_flops.read_ptr + CPL_PTR_W'(u_decode.u_route.cpl_count)))
      && (u_decode.u_route.u_admin_fifo.g_flops.write_ptr
      == OUT_PTR_W'(u_decode.u_route.u_admin_fifo.g_flops.read_ptr
      + OUT_PTR_W'(u_decode.u_route.admin_count)))
      && (u_decode.u_route.u_adm_fifo.g_flops.write_ptr
      == OUT_PTR_W'(u_decode.u_route.u_adm_fifo.g_flops.read_ptr + OUT_PTR_W'(u_decode.u_route.adm_count)))
      && (u_decode.u_route.u_cpl_fifo.accepting || (u_decode.u_route.cpl_count == '0))
      && (u_decode.u_route.u_admin_fifo.accepting || (u_decode.u_route.admin_count == '0))
      && (u_decode.u_route.u_adm_fifo.accepting || (u_decode.u_route.adm_count == '0))
      && (u_decode.running || !u_decode.field_valid) && (u_decode.u_route.running
      || !u_decode.u_route.route_valid);

  // The route stage reads the held first of its own SQ, and the checks its entry was given
  assign route_sane = !u_decode.u_route.route_valid
      || ((u_decode.u_route.held_key == u_decode.u_route.u_key_ram.g_flops.storage[
      u_decode.u_route.route_qp])
      && (ctx_sent[SLOT_IDX_W'(u_decode.u_route.route_entry.slot)] == !ctx_valid)
      && (!ctx_valid || (ctx.slot == u_decode.u_route.route_entry.slot))
      && (u_decode.u_route.route_adm.slot == u_decode.u_route.route_entry.slot)
      && !u_decode.u_route.route_adm.fused
      && (rejected[SLOT_IDX_W'(u_decode.u_route.route_entry.slot)]
      == (u_decode.u_route.route_field_fail || u_decode.u_route.route_rest_fail))
      && ((u_decode.u_route.route_pair == 2'd0)
      || !u_decode.u_route.route_held));

  // A drop about to be sent holds the slot of its SQ's held first
  assign drop_sane = (u_decode.u_route.drop_state == 1'b0)
      || ((32'(u_decode.u_route.drop_qp) < NUM_QP)
      && (u_decode.u_route.drop_slot == u_decode.u_route.u_slot_ram.g_flops.storage[
      u_decode.u_route.drop_qp]));

  assert property (@(posedge clk) !rst_n || (held_sane == '1));
  assert property (@(posedge clk) !rst_n || (stage_sane == '1));
  assert property (@(posedge clk) !rst_n || fifo_sane);
  assert property (@(posedge clk) !rst_n || route_sane);
  assert property (@(posedge clk) !rst_n || drop_sane);

`ifdef COVER
  // Reach the cases the proof is about
  cover property (@(posedge clk) rst_n && pair_take);
  cover property (@(posedge clk) rst_n && u_decode.u_route.drop_push);
  cover property (@(posedge clk) rst_n && u_decode.u_route.route_cpl_push
      && (u_decode.u_route.route_pair != 2'd0));
  cover property (@(posedge clk) rst_n && admin_take && cpl_take && adm_take);
  cover property (@(posedge clk) rst_n && (32'(u_decode.u_route.cpl_count) == CPL_DEPTH));
`endif

endmodule
