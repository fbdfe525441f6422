// Namespace admission

module fxn_rate
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type ADM_REQ_T = adm_req_t,
    parameter type ADM_CMD_T = adm_cmd_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ns_cfg_t                   ns_cfg           [CFG.num_ns],
    input  io_cfg_t                   io_cfg,
    input  logic     [CFG.num_qp-1:0] sq_deleting,
    // Commands from decode
    input  logic                      adm_req_valid,
    output logic                      adm_req_ready,
    input  ADM_REQ_T                  adm_req,
    // Admitted commands toward the tracker
    output logic                      adm_cmd_valid,
    input  logic                      adm_cmd_ready,
    output ADM_CMD_T                  adm_cmd,
    // Window release on command end
    input  logic                      win_release_valid,
    input  bytes_t                    win_release_bytes
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned SLOT_IDX_W = $clog2(CFG.num_slot);
  localparam int unsigned COUNT_W = SLOT_IDX_W + 1;
  localparam int unsigned MANT_W = 17;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned IOPS_COST_W = 21;
  localparam int unsigned COST_W = 32;
  localparam int unsigned DEFICIT_W = COST_W + 2;
  localparam int unsigned QUANTUM_SHIFT = 14;
  localparam int unsigned REFILL_LEVELS = 18;
  localparam int unsigned LEVEL_W = $clog2(REFILL_LEVELS + 1);
  localparam int unsigned SUM_W = BYTES_W + 1;
  localparam int unsigned CAND_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(CAND_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;

  typedef logic [SLOT_IDX_W-1:0] slot_index_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  typedef struct packed {
    slot_t second_slot;
    logic fused;
    qid_t sqid;
    tenant_t tenant;
    bytes_t bytes;
  } payload_t;

  typedef struct packed {
    slot_index_t slot;
    cost_t cost;
  } link_t;

  localparam int unsigned QP_IDX_W = $clog2(CFG.num_qp);

  function automatic logic deleting(input qid_t qid);
    logic [2**QP_IDX_W-1:0] deleting_bits;
    deleting_bits = (2 ** QP_IDX_W)'(sq_deleting);
    return deleting_bits[qid[QP_IDX_W-1:0]] && (qid < qid_t'(CFG.num_qp));
  endfunction

  localparam deficit_t QUANTUM = deficit_t'(1) <<< QUANTUM_SHIFT;

  // Reciprocals and cost
  logic [MANT_W-1:0] bw_mant[NUM_NS];
  logic [SHIFT_W-1:0] bw_shift[NUM_NS];
  logic [IOPS_COST_W-1:0] iops_cost[NUM_NS];
  logic enq_valid;
  ADM_REQ_T enq_req;
  cost_t enq_cost;
  logic [NS_IDX_W-1:0] enq_ns;
  slot_index_t enq_slot;
  logic unused_fields;

  // Queue state
  slot_index_t head_slot[NUM_NS];
  cost_t head_cost[NUM_NS];
  slot_index_t tail_slot[NUM_NS];
  logic [COUNT_W-1:0] queue_count[NUM_NS];
  logic [COUNT_W-1:0] count_next[NUM_NS];
  deficit_t deficit[NUM_NS];
  logic [NUM_NS-1:0] backlog;
  logic [NUM_NS-1:0] positive;
  logic [NUM_NS-1:0] eligible;
  logic [NUM_NS-1:0] eligible_next;
  logic enq_to_head;

  // Selection
  logic [NUM_NS-1:0] grant;
  logic [NS_IDX_W-1:0] grant_ns;
  logic grant_valid;
  logic credit_ok;
  logic [CREDIT_W-1:0] credits;
  logic select;
  slot_index_t select_slot;
  cost_t select_cost;
  logic [COUNT_W-1:0] select_count;
  logic refill;
  logic [LEVEL_W-1:0] refill_level;
  deficit_t refill_amount;

  // Deferred deficit charge and head refresh
  logic charge_pending;
  logic [NS_IDX_W-1:0] charge_ns;
  cost_t charge_cost;
  deficit_t charged;
  logic refresh_pending;
  logic cand_pending;
  slot_index_t cand_slot;
  logic [NS_IDX_W-1:0] cand_ns;

  // RAMs
  link_t link_write_data;
  link_t link_read_data;
  logic link_write_en;
  slot_index_t link_write_addr;
  payload_t payload_write_data;
  payload_t payload_read_data;

  // Candidates and window
  ADM_CMD_T cand_push_data;
  logic cand_in_ready;
  logic cand_out_valid;
  ADM_CMD_T cand_out;
  logic [$clog2(CAND_DEPTH+1)-1:0] cand_count;
  logic cand_pop;
  logic out_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [SUM_W-1:0] window_sum;
  logic [SUM_W-1:0] sum_after_release;
  logic [SUM_W+1:0] window_room;
  logic window_fits;
  logic sum_zero;
  logic same_ns;
  logic admit;
  logic last_admit_valid;
  ns_t last_admit_ns;

  // Always accept, every command owns a slot and so a queue entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_ready <= 1'b0;
    end else begin
      adm_req_ready <= 1'b1;
    end
  end

  fxn_rate_recip #(
      .CFG(CFG)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .bw_mant(bw_mant),
      .bw_shift(bw_shift),
      .iops_cost(iops_cost)
  );

  fxn_rate_cost #(
      .CFG(CFG),
      .ADM_REQ_T(ADM_REQ_T)
  ) u_cost (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .bw_mant(bw_mant),
      .bw_shift(bw_shift),
      .iops_cost(iops_cost),
      .in_valid(adm_req_valid && adm_req_ready),
      .in_req(adm_req),
      .out_valid(enq_valid),
      .out_req(enq_req),
      .out_cost(enq_cost)
  );

  assign enq_ns = enq_req.ns[NS_IDX_W-1:0];
  assign unused_fields = ^{enq_req.is_write, enq_req.blocks, io_cfg.mdts, io_cfg.read_cap, io_cfg.coal_tick};
  assign enq_slot = enq_req.slot[SLOT_IDX_W-1:0];

  // Pick a namespace among the registered eligible ones
  assign credit_ok = (credits != '0);

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible & {NUM_NS{credit_ok}}),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_ns),
      .grant_valid(grant_valid)
  );

  assign select = grant_valid;

  // Read the winner's head through one-hot muxes
  always_comb begin
    select_slot  = '0;
    select_cost  = '0;
    select_count = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (grant[n]) begin
        select_slot |= head_slot[n];
        select_cost |= head_cost[n];
        select_count |= queue_count[n];
      end
    end
  end

  // Append at the tail, or become the head of an empty or draining queue
  assign enq_to_head = (queue_count[enq_ns] == '0) ||
      ((queue_count[enq_ns] == COUNT_W'(1)) && grant[enq_ns]);
  assign link_write_en = enq_valid && !enq_to_head;
  assign link_write_addr = tail_slot[enq_ns];
  assign link_write_data = '{slot: enq_slot, cost: enq_cost};

  assign payload_write_data = '{
          second_slot: enq_req.second_slot,
          fused: enq_req.fused,
          sqid: enq_req.sqid,
          tenant: enq_req.tenant,
          bytes: enq_req.bytes
      };

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(link_t))
  ) u_link_ram (
      .clk(clk),
      .write_en(link_write_en),
      .write_addr(link_write_addr),
      .write_data(link_write_data),
      .read_en(select),
      .read_addr(select_slot),
      .read_data(link_read_data)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk(clk),
      .write_en(enq_valid),
      .write_addr(enq_slot),
      .write_data(payload_write_data),
      .read_en(select),
      .read_addr(select_slot),
      .read_data(payload_read_data)
  );

  // Count entries per namespace
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      count_next[n] = queue_count[n];
      if (enq_valid && (enq_ns == NS_IDX_W'(n))) begin
        count_next[n] = count_next[n] + 1'b1;
      end
      if (grant[n]) begin
        count_next[n] = count_next[n] - 1'b1;
      end
      backlog[n]  = (queue_count[n] != '0);
      positive[n] = !deficit[n][DEFICIT_W-1] && (deficit[n] != '0);
    end
  end

  // Top up every backlogged namespace once none has credit left.
  // Back-to-back top-ups double the amount, so a namespace deep in debt from a costly command
  // is reached in a few cycles. Every backlogged namespace gets the same amount, which keeps
  // the shares.
  assign refill = !charge_pending && (backlog != '0) && ((backlog & positive) == '0);
  assign refill_amount = QUANTUM <<< refill_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_level <= '0;
    end else if (select) begin
      refill_level <= '0;
    end else if (refill && (refill_level != LEVEL_W'(REFILL_LEVELS))) begin
      refill_level <= refill_level + 1'b1;
    end
  end
  assign charged = deficit[charge_ns] - deficit_t'(charge_cost);

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      if (charge_pending && (charge_ns == NS_IDX_W'(n))) begin
        eligible_next[n] = (count_next[n] != '0) && !charged[DEFICIT_W-1] && (charged != '0);
      end else begin
        eligible_next[n] = (count_next[n] != '0) && positive[n];
      end
      eligible_next[n] = eligible_next[n] && !grant[n] && !refill;
    end
  end

  // Update heads, tails, counts and deficits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        head_slot[n] <= '0;
        head_cost[n] <= '0;
        tail_slot[n] <= '0;
        queue_count[n] <= '0;
        deficit[n] <= '0;
      end
      eligible <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        queue_count[n] <= count_next[n];
        if (refill && backlog[n]) begin
          deficit[n] <= deficit[n] + refill_amount;
        end
      end
      if (charge_pending) begin
        deficit[charge_ns] <= charged;
      end
      if (refresh_pending) begin
        head_slot[charge_ns] <= link_read_data.slot;
        head_cost[charge_ns] <= link_read_data.cost;
      end
      if (enq_valid) begin
        tail_slot[enq_ns] <= enq_slot;
        if (enq_to_head) begin
          head_slot[enq_ns] <= enq_slot;
          head_cost[enq_ns] <= enq_cost;
        end
      end
      eligible <= eligible_next;
    end
  end

  // Remember the selection for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_pending <= 1'b0;
      charge_ns <= '0;
      charge_cost <= '0;
      refresh_pending <= 1'b0;
      cand_pending <= 1'b0;
      cand_slot <= '0;
      cand_ns <= '0;
    end else begin
      charge_pending <= select;
      refresh_pending <= select && (select_count > COUNT_W'(1));
      cand_pending <= select;
      if (select) begin
        charge_ns <= grant_ns;
        charge_cost <= select_cost;
        cand_slot <= select_slot;
        cand_ns <= grant_ns;
      end
    end
  end

  // Count free candidate entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(CAND_DEPTH);
    end else begin
      credits <= credits - CREDIT_W'(select) + CREDIT_W'(cand_pop);
    end
  end

  // Queue candidates in selection order
  always_comb begin
    cand_push_data = '0;
    cand_push_data.slot = slot_t'(cand_slot);
    cand_push_data.second_slot = payload_read_data.second_slot;
    cand_push_data.fused = payload_read_data.fused;
    cand_push_data.abort = deleting(payload_read_data.sqid);
    cand_push_data.sqid = payload_read_data.sqid;
    cand_push_data.ns = ns_t'(cand_ns);
    cand_push_data.tenant = payload_read_data.tenant;
    cand_push_data.bytes = payload_read_data.bytes;
  end

  fxn_lib_fifo #(
      .T(ADM_CMD_T),
      .DEPTH(CAND_DEPTH)
  ) u_cand_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cand_pending),
      .in_ready(cand_in_ready),
      .in_data(cand_push_data),
      .out_valid(cand_out_valid),
      .out_ready(cand_pop),
      .out_data(cand_out),
      .count(cand_count)
  );

  // Check the window, aborted commands skip it
  assign sum_zero = (window_sum == '0);
  assign window_room = (SUM_W + 2)'(io_cfg.admit_window) - (SUM_W + 2)'(window_sum) -
      (SUM_W + 2)'(cand_out.bytes);
  assign window_fits = !window_room[SUM_W+1];
  assign same_ns = last_admit_valid && (last_admit_ns == cand_out.ns);
  assign admit = cand_out_valid && out_in_ready && !same_ns &&
      (cand_out.abort || sum_zero || window_fits);
  assign cand_pop = admit;

  fxn_lib_fifo #(
      .T(ADM_CMD_T),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(admit),
      .in_ready(out_in_ready),
      .in_data(cand_out),
      .out_valid(adm_cmd_valid),
      .out_ready(adm_cmd_ready),
      .out_data(adm_cmd),
      .count(out_count)
  );

  // Track admitted bytes, aborted ones too because the tracker releases them
  assign sum_after_release = win_release_valid ? window_sum - SUM_W'(win_release_bytes) : window_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sum <= '0;
      last_admit_valid <= 1'b0;
      last_admit_ns <= '0;
    end else begin
      window_sum <= admit ? sum_after_release + SUM_W'(cand_out.bytes) : sum_after_release;
      last_admit_valid <= admit;
      if (admit) begin
        last_admit_ns <= cand_out.ns;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("fxn_rate: more than one namespace selected");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> (grant & eligible) != '0)
  else $error("fxn_rate: selected namespace not eligible");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> select_count != '0)
  else $error("fxn_rate: selected namespace is empty");
  assert property (@(posedge clk) disable iff (!rst_n) select |=> (eligible & $past(grant)) == '0)
  else $error("fxn_rate: namespace eligible right after its selection");
  assert property (@(posedge clk) disable iff (!rst_n) refill |-> !select)
  else $error("fxn_rate: refill while selecting");
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> queue_count[enq_ns] < COUNT_W'(CFG.num_slot))
  else $error("fxn_rate: namespace queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(CAND_DEPTH))
  else $error("fxn_rate: candidate credits past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_W'(cand_count) + CREDIT_W'(cand_pending) + credits <= CREDIT_W'(CAND_DEPTH))
  else $error("fxn_rate: candidate credits lost");
  assert property (@(posedge clk) disable iff (!rst_n)
      admit && !cand_out.abort && !sum_zero |->
      SUM_W'(window_sum) + SUM_W'(cand_out.bytes) <= SUM_W'(io_cfg.admit_window))
  else $error("fxn_rate: window exceeded");
  assert property (@(posedge clk) disable iff (!rst_n)
      win_release_valid |-> window_sum >= SUM_W'(win_release_bytes))
  else $error("fxn_rate: window release underflow");
  assert property (@(posedge clk) disable iff (!rst_n) admit |=> !admit || (cand_out.ns != $past(
      cand_out.ns
  )))
  else $error("fxn_rate: namespace admitted in consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) cand_pending |-> cand_in_ready)
  else $error("fxn_rate: candidate pushed into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= $bits(out_count)'(OUT_DEPTH))
  else $error("fxn_rate: output FIFO past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_cmd_valid && !adm_cmd_ready |=> adm_cmd_valid && $stable(
      adm_cmd
  ))
  else $error("fxn_rate: admitted command changed under backpressure");
`endif

endmodule
