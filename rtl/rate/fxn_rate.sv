// Rate limiter and piece admission

module fxn_rate
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type ADM_REQ_T = adm_req_t,
    parameter type ADM_CMD_T = adm_cmd_t,
    parameter type PIECE_REQ_T = piece_req_t,
    // Admissions of other namespaces that a namespace with tokens and a waiting piece may see
    parameter int unsigned ADMIT_BOUND = 1024
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  ns_cfg_t                         ns_cfg           [CFG.num_ns],
    input  io_cfg_t                         io_cfg,
    input  logic       [    CFG.num_qp-1:0] sq_deleting,
    // Tenants whose credit lists are full enough to hold their admissions
    input  logic       [CFG.num_tenant-1:0] tenant_hold,
    // Namespaces whose waiting pieces are admitted at once without charge
    input  logic       [    CFG.num_ns-1:0] free_ns,
    // Commands from decode
    input  logic                            adm_req_valid,
    output logic                            adm_req_ready,
    input  ADM_REQ_T                        adm_req,
    // Commands toward the tracker's namespace queues
    output logic                            adm_cmd_valid,
    input  logic                            adm_cmd_ready,
    output ADM_CMD_T                        adm_cmd,
    // Piece requests, at most two a namespace not yet granted
    input  logic                            piece_req_valid,
    input  PIECE_REQ_T                      piece_req,
    // Admitted pieces, by namespace
    output logic                            piece_gnt_valid,
    input  logic                            piece_gnt_ready,
    output ns_t                             piece_gnt_ns,
    output logic                            piece_gnt_free,
    // Window release as each piece finishes
    input  logic                            win_release_valid,
    input  bytes_t                          win_release_bytes
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned TENANT_AW = (CFG.num_tenant > 1) ? $clog2(CFG.num_tenant) : 1;
  localparam int unsigned QP_IDX_W = $clog2(CFG.num_qp);
  localparam int unsigned NUM_KIND = 4;
  localparam int unsigned MANT_W = 17;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned IOPS_COST_W = 21;
  localparam int unsigned COST_W = 32;
  localparam int unsigned PIECE_BYTES_W = 17;
  localparam int unsigned RATIO_W = 9;
  localparam int unsigned BYTE_CHARGE_W = PIECE_BYTES_W + RATIO_W;
  localparam int unsigned SHARE_W = 16;
  localparam int unsigned CMD_CHARGE_W = SHARE_W + RATIO_W - 4;
  localparam int unsigned DEFICIT_W = COST_W + 2;
  localparam int unsigned QUANTUM_SHIFT = 18;
  localparam int unsigned CREDIT_CAP_SHIFT = QUANTUM_SHIFT + 2;
  localparam int unsigned REFILL_LEVELS = 14;
  localparam int unsigned LEVEL_W = $clog2(REFILL_LEVELS + 1);
  localparam int unsigned ENTRY_COUNT_W = 2;
  localparam int unsigned SUM_W = BYTES_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PIECE_MAX = 65536;
  // Room below which admissions wait for the window sum to settle
  localparam int unsigned TIGHT_ROOM = 3 * PIECE_MAX;
  localparam int unsigned WAIT_W = $clog2(ADMIT_BOUND + 1);
  localparam int unsigned LINGER_W = 6;

  typedef logic [COST_W-1:0] cost_t;

  typedef struct packed {
    ns_t  ns;
    logic free;
  } grant_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // One waiting piece, charges ready for the buckets
  typedef struct packed {
    logic [BYTE_CHARGE_W-1:0] total_bytes;
    logic [PIECE_BYTES_W-1:0] bytes;
    logic [CMD_CHARGE_W-1:0] total_cmds;
    logic [SHARE_W-1:0] write_cmds;
    logic [NUM_KIND-1:0] mask;
    cost_t cost;
  } entry_t;

  // Every piece costs something, so zero-byte pieces can't hold a positive deficit for good
  localparam cost_t COST_FLOOR = cost_t'(16);

  localparam deficit_t QUANTUM = deficit_t'(1) <<< QUANTUM_SHIFT;
  localparam deficit_t CREDIT_CAP = deficit_t'(1) <<< CREDIT_CAP_SHIFT;

  function automatic logic deleting(input qid_t qid);
    logic [2**QP_IDX_W-1:0] deleting_bits;
    deleting_bits = (2 ** QP_IDX_W)'(sq_deleting);
    return deleting_bits[qid[QP_IDX_W-1:0]] && (qid < qid_t'(CFG.num_qp));
  endfunction

  // Command intake
  ADM_CMD_T intake;
  logic unused_intake_fields;

  // Reciprocals and cost
  logic [MANT_W-1:0] bw_mant[NUM_NS];
  logic [SHIFT_W-1:0] bw_shift[NUM_NS];
  logic [IOPS_COST_W-1:0] iops_cost[NUM_NS];
  logic enq_valid;
  ns_t enq_ns_field;
  logic [NS_IDX_W-1:0] enq_ns;
  entry_t enq_entry;
  cost_t enq_bw_cost;
  cost_t enq_iops_cost;
  cost_t enq_cost;

  // Waiting pieces, two a namespace
  entry_t head[NUM_NS];
  entry_t second[NUM_NS];
  entry_t head_next[NUM_NS];
  entry_t second_next[NUM_NS];
  logic [ENTRY_COUNT_W-1:0] entry_count[NUM_NS];
  logic [ENTRY_COUNT_W-1:0] count_next[NUM_NS];
  logic [NUM_NS-1:0] push;

  // Buckets and eligibility
  logic [NUM_KIND-1:0] positive[NUM_NS];
  logic [NUM_KIND-1:0] positive_next[NUM_NS];
  logic [NUM_NS-1:0] hard_limit;
  logic [NUM_NS-1:0] soft_limit;
  logic [NUM_NS-1:0] pending;
  logic [NUM_NS-1:0] tokens;
  logic [NUM_NS-1:0] tokens_next;
  logic any_tokens;
  logic [NUM_NS-1:0] admissible;
  logic [NUM_NS-1:0] held;
  logic [NUM_NS-1:0] admissible_next;
  deficit_t deficit[NUM_NS];
  logic [LINGER_W-1:0] linger[NUM_NS];
  logic [NUM_NS-1:0] lingering;
  logic [NUM_NS-1:0] credit;
  logic [NUM_NS-1:0] eligible;
  logic [NUM_NS-1:0] eligible_next;

  // Selection
  logic [NUM_NS-1:0] grant;
  logic [NUM_NS-1:0] taken;
  logic [NS_IDX_W-1:0] grant_ns;
  logic grant_valid;
  logic credit_ok;
  logic [CREDIT_W-1:0] credits;
  logic select;
  entry_t select_entry;
  logic select_tokens;
  logic refill;
  logic [LEVEL_W-1:0] refill_level;
  deficit_t refill_amount;

  // Free admissions of stopped commands
  logic [NUM_NS-1:0] free_seen;
  logic [NUM_NS-1:0] free_wait;
  logic [NUM_NS-1:0] free_pick;
  logic [NS_IDX_W-1:0] free_index;
  logic free_go;

  // Charge, one cycle after selection
  logic charge_pending;
  logic charge_free;
  logic charge_live;
  grant_t out_grant;
  logic [NS_IDX_W-1:0] charge_ns;
  entry_t charge_entry;
  logic charge_tokens;
  deficit_t charged;

  // Window and grants
  logic out_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [SUM_W-1:0] window_sum;
  logic [SUM_W-1:0] sum_after_release;
  logic [SUM_W+1:0] room_next;
  logic [SUM_W+1:0] room;
  logic sum_zero;
  logic tight;
  logic [1:0] recent;
  logic [NUM_NS-1:0] fits;
  bytes_t admit_window;
  logic unused_io_cfg;

  assign unused_io_cfg = ^{io_cfg.mdts, io_cfg.read_cap, io_cfg.coal_tick};

  // Pass commands on in arrival order, marking those of deleting SQs
  always_comb begin
    intake = '0;
    intake.slot = adm_req.slot;
    intake.second_slot = adm_req.second_slot;
    intake.fused = adm_req.fused;
    intake.abort = deleting(adm_req.sqid);
    intake.sqid = adm_req.sqid;
    intake.ns = adm_req.ns;
    intake.tenant = adm_req.tenant;
    intake.bytes = adm_req.bytes;
  end

  assign unused_intake_fields = ^{adm_req.is_write, adm_req.blocks};

  fxn_lib_skid #(
      .T(ADM_CMD_T)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(adm_req_valid),
      .in_ready(adm_req_ready),
      .in_data(intake),
      .out_valid(adm_cmd_valid),
      .out_ready(adm_cmd_ready),
      .out_data(adm_cmd)
  );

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
      .PIECE_REQ_T(PIECE_REQ_T)
  ) u_cost (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .bw_mant(bw_mant),
      .bw_shift(bw_shift),
      .iops_cost(iops_cost),
      .in_valid(piece_req_valid),
      .in_req(piece_req),
      .out_valid(enq_valid),
      .out_ns(enq_ns_field),
      .out_total_bytes(enq_entry.total_bytes),
      .out_bytes(enq_entry.bytes),
      .out_total_cmds(enq_entry.total_cmds),
      .out_write_cmds(enq_entry.write_cmds),
      .out_mask(enq_entry.mask),
      .out_bw_cost(enq_bw_cost),
      .out_iops_cost(enq_iops_cost)
  );

  assign enq_ns = NS_IDX_W'(enq_ns_field);

  // Take the larger cost as the entry is written, off the cost pipeline's last stage
  assign enq_cost = (enq_bw_cost > enq_iops_cost) ? enq_bw_cost : enq_iops_cost;
  assign enq_entry.cost = (enq_cost < COST_FLOOR) ? COST_FLOOR : enq_cost;

  // Move entries up on selection, append on arrival
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      push[n] = enq_valid && (enq_ns == NS_IDX_W'(n));
      count_next[n] = entry_count[n] + ENTRY_COUNT_W'(push[n]) - ENTRY_COUNT_W'(taken[n]);
      head_next[n] = head[n];
      second_next[n] = second[n];
      if (taken[n]) begin
        head_next[n] = (entry_count[n] == ENTRY_COUNT_W'(2)) ? second[n] : enq_entry;
      end else if (push[n] && (entry_count[n] == '0)) begin
        head_next[n] = enq_entry;
      end
      if (push[n] && (entry_count[n] == (taken[n] ? ENTRY_COUNT_W'(2) : ENTRY_COUNT_W'(1)))) begin
        second_next[n] = enq_entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        head[n] <= '0;
        second[n] <= '0;
        entry_count[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        head[n] <= head_next[n];
        second[n] <= second_next[n];
        entry_count[n] <= count_next[n];
      end
    end
  end

  fxn_rate_bucket #(
      .CFG(CFG)
  ) u_bucket (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .charge_valid(charge_live && charge_tokens),
      .charge_ns(ns_t'(charge_ns)),
      .charge_total_bytes(charge_entry.total_bytes),
      .charge_bytes(charge_entry.bytes),
      .charge_total_cmds(charge_entry.total_cmds),
      .charge_write_cmds(charge_entry.write_cmds),
      .charge_mask(charge_entry.mask),
      .positive(positive),
      .positive_next(positive_next)
  );

  // Find who holds tokens and who may be admitted
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      hard_limit[n] = ns_cfg[n].rate_en && ns_cfg[n].rate_hard;
      soft_limit[n] = ns_cfg[n].rate_en && !ns_cfg[n].rate_hard;
      pending[n] = (entry_count[n] != '0);
      tokens[n] = ((head[n].mask & ~positive[n]) == '0);
      tokens_next[n] = ((head_next[n].mask & ~positive_next[n]) == '0);
      credit[n] = !deficit[n][DEFICIT_W-1] && (deficit[n] != '0);
    end
  end

  // Register each namespace's hold, off the path into the eligibility
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        held[n] <= tenant_hold[TENANT_AW'(ns_cfg[n].tenant)];
      end
    end
  end

  // The registered eligibility sees the Soft rule one cycle late, so a Soft namespace without
  // tokens can still be selected in the first cycle in which another waiting piece holds them
  assign any_tokens = ((pending & tokens & ~held) != '0);

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      admissible[n] = pending[n] && !held[n] && !free_seen[n]
          && (tokens[n] || (soft_limit[n] && !any_tokens));
      admissible_next[n] = (count_next[n] != '0) && !held[n] && !free_seen[n]
          && (tokens_next[n] || (soft_limit[n] && !any_tokens));
    end
  end

  // Pick a namespace among the registered eligible ones, and hold the turn until its piece fits
  assign credit_ok = (credits != '0);

  // Near a full window, admit only once the last two admissions are in the room figure
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      fits[n] = !tight ||
          ((recent == '0) && (sum_zero || ($signed((SUM_W + 2)'(head[n].bytes)) <= $signed(room))));
    end
  end

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible & {NUM_NS{credit_ok}}),
      .advance(select),
      .grant(grant),
      .grant_index(grant_ns),
      .grant_valid(grant_valid)
  );

  // Take the waiting pieces of stopped commands first, lowest namespace first, and charge nothing.
  // The tracker makes no other request of such a namespace, so no live piece is taken here.
  // Register the tracker's bits, which keeps the admission loop inside this unit. A bit that falls
  // a cycle late is safe, because a new request of the namespace needs the cost pipeline first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_seen <= '0;
    end else begin
      free_seen <= free_ns;
    end
  end

  assign free_wait = free_seen & pending;
  assign free_pick = free_wait & (~free_wait + 1'b1);

  always_comb begin
    free_index = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (free_pick[n]) begin
        free_index = NS_IDX_W'(n);
      end
    end
  end

  assign free_go = (free_wait != '0) && credit_ok;
  assign select  = grant_valid && ((grant & fits) != '0) && !free_go;
  assign taken   = (grant & {NUM_NS{select}}) | (free_pick & {NUM_NS{free_go}});

  always_comb begin
    select_entry  = '0;
    select_tokens = 1'b0;
    for (int n = 0; n < NUM_NS; n++) begin
      if (grant[n]) begin
        select_entry  = select_entry | head[n];
        select_tokens = select_tokens | tokens[n];
      end
    end
  end

  // Count a namespace as backlogged for a few cycles after its entries run out, because its
  // next request is still on the way. Topping up others in that gap would skew the shares.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        linger[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (pending[n]) begin
          linger[n] <= '1;
        end else if (linger[n] != '0) begin
          linger[n] <= linger[n] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      lingering[n] = !pending[n] && (linger[n] != '0);
    end
  end

  // Top up every admissible or lingering namespace once none has credit left.
  // Back-to-back top-ups double the amount, so a namespace deep in debt from a costly piece
  // is reached in a few cycles. The cap keeps a cheap namespace from banking many rounds.
  // An eligible namespace holds off the top-up as well. In the late Soft cycle above it can be
  // selected after it stops being admissible, and others must not be topped up while it has credit.
  assign refill = !charge_pending && (admissible != '0)
      && (((admissible | lingering | eligible) & credit) == '0);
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

  assign charged = deficit[charge_ns] - deficit_t'(charge_entry.cost);

  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      if (charge_live && (charge_ns == NS_IDX_W'(n))) begin
        eligible_next[n] = admissible_next[n] && !charged[DEFICIT_W-1] && (charged != '0);
      end else begin
        eligible_next[n] = admissible_next[n] && credit[n];
      end
      eligible_next[n] = eligible_next[n] && !taken[n] && !refill;
    end
  end

  // Update deficits and eligibility
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        deficit[n] <= '0;
      end
      eligible <= '0;
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (refill && (admissible[n] || lingering[n])) begin
          deficit[n] <= (deficit[n] + refill_amount > CREDIT_CAP) ? CREDIT_CAP
              : deficit[n] + refill_amount;
        end
      end
      if (charge_live) begin
        deficit[charge_ns] <= charged;
      end
      eligible <= eligible_next;
    end
  end

  // Remember the selection for the charge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_pending <= 1'b0;
      charge_free <= 1'b0;
      charge_ns <= '0;
      charge_entry <= '0;
      charge_tokens <= 1'b0;
    end else begin
      charge_pending <= select || free_go;
      charge_free <= free_go;
      if (free_go) begin
        charge_ns <= free_index;
        charge_entry <= head[free_index];
        charge_tokens <= 1'b0;
      end else if (select) begin
        charge_ns <= grant_ns;
        charge_entry <= select_entry;
        charge_tokens <= select_tokens;
      end
    end
  end

  // Count free grant entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credits <= credits - CREDIT_W'(select || free_go) + CREDIT_W'(piece_gnt_valid && piece_gnt_ready);
    end
  end

  // A free admission charges nothing and takes no deficit or window bytes
  assign charge_live = charge_pending && !charge_free;

  // Queue grants toward the tracker
  fxn_lib_fifo #(
      .T(grant_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(charge_pending),
      .in_ready(out_in_ready),
      .in_data({ns_t'(charge_ns), charge_free}),
      .out_valid(piece_gnt_valid),
      .out_ready(piece_gnt_ready),
      .out_data(out_grant),
      .count(out_count)
  );

  assign piece_gnt_ns = out_grant.ns;
  assign piece_gnt_free = out_grant.free;

  // Track bytes of pieces in progress
  assign sum_after_release = win_release_valid ? window_sum - SUM_W'(win_release_bytes) : window_sum;
  assign room_next = (SUM_W + 2)'(admit_window) - (SUM_W + 2)'(window_sum);

  // Register the window size at the edge. Its path through the room adder missed the clock in
  // the unit's layout, and a firmware change of the window may take effect a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_window <= '0;
    end else begin
      admit_window <= io_cfg.admit_window;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sum <= '0;
      room <= '0;
      sum_zero <= 1'b1;
      tight <= 1'b1;
      recent <= '0;
    end else begin
      window_sum <= charge_live ? sum_after_release + SUM_W'(charge_entry.bytes)
          : sum_after_release;
      room <= room_next;
      sum_zero <= (window_sum == '0);
      tight <= room_next[SUM_W+1] || (room_next < (SUM_W + 2)'(TIGHT_ROOM));
      recent <= {recent[0], select};
    end
  end

`ifndef SYNTHESIS
  // Count admissions of others while a namespace with tokens waits
  logic [WAIT_W-1:0] waited[NUM_NS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        waited[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (taken[n] || !pending[n] || !tokens[n] || held[n]) begin
          waited[n] <= '0;
        end else if (select && (waited[n] != WAIT_W'(ADMIT_BOUND))) begin
          waited[n] <= waited[n] + 1'b1;
        end
      end
    end
  end

  for (genvar n = 0; n < NUM_NS; n++) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) waited[n] < WAIT_W'(ADMIT_BOUND))
    else $error("fxn_rate: namespace %0d holds tokens and waited %0d admissions", n, ADMIT_BOUND);
  end

  // Keep the cost of each namespace's last piece and of the cheapest piece admitted during its wait
  cost_t previous_cost[NUM_NS];
  cost_t cheapest[NUM_NS];
  longint rounds[NUM_NS];
  longint turns[NUM_NS];
  longint admit_limit[NUM_NS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        previous_cost[n] <= '0;
        cheapest[n] <= '1;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        if (taken[n]) begin
          previous_cost[n] <= select_entry.cost;
        end
        if (taken[n] || !pending[n] || !tokens[n]) begin
          cheapest[n] <= '1;
        end else if (select && (select_entry.cost < cheapest[n])) begin
          cheapest[n] <= select_entry.cost;
        end
      end
    end
  end

  // Compute A of each wait. A namespace that has had no piece yet is counted as owing one round.
  always_comb begin
    for (int n = 0; n < NUM_NS; n++) begin
      rounds[n] = (longint'(previous_cost[n]) + longint'(QUANTUM) - longint'(1)) / longint'(QUANTUM)
          + longint'(previous_cost[n] == '0);
      turns[n] = (longint'(CREDIT_CAP) + longint'(cheapest[n]) - longint'(1))
          / longint'(cheapest[n]);
      admit_limit[n] = (longint'(NUM_NS) - longint'(1)) * (longint'(1) + rounds[n] * turns[n]);
    end
  end

  for (genvar n = 0; n < NUM_NS; n++) begin : g_limit
    assert property (@(posedge clk) disable iff (!rst_n) longint'(waited[n]) < admit_limit[n])
    else
      $error(
          "fxn_rate: namespace %0d holds tokens and waited %0d admissions, past A of %0d",
          n,
          waited[n],
          admit_limit[n]
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("fxn_rate: more than one namespace selected");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> (grant & eligible) != '0)
  else $error("fxn_rate: selected namespace not eligible");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> (grant & pending) != '0)
  else $error("fxn_rate: selected namespace has no waiting piece");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> (grant & hard_limit & ~tokens) == '0)
  else $error("fxn_rate: Hard namespace admitted without tokens");
  assert property (@(posedge clk) disable iff (!rst_n) select |=> (eligible & $past(taken)) == '0)
  else $error("fxn_rate: namespace eligible right after its selection");
  assert property (@(posedge clk) disable iff (!rst_n) refill |-> !select)
  else $error("fxn_rate: refill while selecting");
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> (entry_count[enq_ns] != ENTRY_COUNT_W'(2)) || taken[enq_ns])
  else $error("fxn_rate: more than two pieces of one namespace waiting");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(OUT_DEPTH))
  else $error("fxn_rate: grant credits past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_W'(out_count) + CREDIT_W'(charge_pending) + credits <= CREDIT_W'(OUT_DEPTH))
  else $error("fxn_rate: grant credits lost");
  assert property (@(posedge clk) disable iff (!rst_n) charge_pending |-> out_in_ready)
  else $error("fxn_rate: grant pushed into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_live && (window_sum != '0) |->
      SUM_W'(window_sum) + SUM_W'(charge_entry.bytes) <= SUM_W'(admit_window))
  else $error("fxn_rate: window exceeded");
  assert property (@(posedge clk) disable iff (!rst_n)
      win_release_valid |-> window_sum >= SUM_W'(win_release_bytes))
  else $error("fxn_rate: window release underflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_live |=> !charge_live || (charge_ns != $past(
      charge_ns
  )))
  else $error("fxn_rate: namespace admitted in consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= $bits(out_count)'(OUT_DEPTH))
  else $error("fxn_rate: grant FIFO past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_gnt_valid && !piece_gnt_ready |=> piece_gnt_valid && $stable(
      out_grant
  ))
  else $error("fxn_rate: grant changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) select |-> (grant & free_seen) == '0)
  else $error("fxn_rate: namespace with free pieces admitted with a charge");
  assert property (@(posedge clk) disable iff (!rst_n) free_go |-> $onehot(free_pick))
  else $error("fxn_rate: free admission without one namespace");
  // Bound the wait of a stopped command's pieces, which no token may hold back
  logic [8:0] free_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_age <= '0;
    end else if (free_go || (free_wait == '0)) begin
      free_age <= '0;
    end else if (free_age != '1) begin
      free_age <= free_age + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_age != '1)
  else $error("fxn_rate: free piece waited 511 cycles for a grant entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_cmd_valid && !adm_cmd_ready |=> adm_cmd_valid && $stable(
      adm_cmd
  ))
  else $error("fxn_rate: command changed under backpressure");
`endif

endmodule
