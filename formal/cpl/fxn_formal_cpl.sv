// Completion unit proof harness

module fxn_formal_cpl
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED,
    // Entries of every CQ, of which one always stays empty
    parameter int unsigned CQ_SIZE = 3
) (
    input logic                       clk,
    input logic                       ctrl_en,
    input io_cfg_t                    io_cfg,
    input logic                       ctx_valid,
    input cmd_ctx_t                   ctx,
    input logic                       dec_cpl_valid,
    input cpl_req_t                   dec_cpl,
    input logic                       trk_cpl_valid,
    input cpl_req_t                   trk_cpl,
    input logic                       adm_cpl_valid,
    input cpl_req_t                   adm_cpl,
    input logic                       cq_req_ready,
    input logic                       cq_gnt_valid,
    input cq_gnt_t                    cq_gnt,
    input logic      [CFG.num_qp-1:0] cq_full,
    input logic                       cqe_wr_ready,
    input logic                       wr_issue_valid,
    input slot_t                      wr_issue_slot,
    input logic                       wr_rsp_valid,
    input wr_rsp_t                    wr_rsp,
    input logic      [CFG.num_qp-1:0] host_pop,
    input logic                       evt_ready
);

  localparam int unsigned NUM_SLOT = CFG.num_slot;
  localparam int unsigned NUM_CQ = CFG.num_qp;
  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOT);
  localparam int unsigned CQ_IDX_W = (NUM_CQ > 1) ? $clog2(NUM_CQ) : 1;
  localparam int unsigned RANK_W = $clog2(NUM_SLOT + 1);
  localparam int unsigned COPY_W = 5;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  // An entry and its phase as one number, phase 1 below CQ_SIZE
  localparam int unsigned SEQ_W = $clog2(2 * CQ_SIZE);
  localparam int unsigned FILL_W = $clog2(CQ_SIZE + 1);
  localparam int unsigned DATA_MAX = 2;

  logic rst_n;
  logic started;

  // Unit outputs
  logic dec_cpl_ready;
  logic trk_cpl_ready;
  logic adm_cpl_ready;
  logic cq_req_valid;
  cq_req_t cq_req;
  logic cqe_wr_valid;
  cqe_wr_t cqe_wr;
  logic slot_free_valid;
  slot_free_t slot_free;
  logic sq_done_valid;
  qid_t sq_done_qid;
  logic cq_parked;
  logic evt_valid;
  event_t evt;
  logic msix_rd_valid;
  vec_t msix_rd_vector;
  logic [NUM_CQ-1:0] msix_pending;
  logic msix_awvalid;
  addr_t msix_awaddr;
  logic msix_wvalid;
  logic [MSIX_DATA_W-1:0] msix_wdata;
  logic [MSIX_DATA_W/8-1:0] msix_wstrb;
  logic msix_bready;
  logic msix_idle;
  vec_cfg_t vec_cfg[NUM_CQ];

  assign vec_cfg = '{default: '0};

  fxn_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .vec_cfg(vec_cfg),
      .io_cfg(io_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .dec_cpl_valid(dec_cpl_valid),
      .dec_cpl_ready(dec_cpl_ready),
      .dec_cpl(dec_cpl),
      .trk_cpl_valid(trk_cpl_valid),
      .trk_cpl_ready(trk_cpl_ready),
      .trk_cpl(trk_cpl),
      .adm_cpl_valid(adm_cpl_valid),
      .adm_cpl_ready(adm_cpl_ready),
      .adm_cpl(adm_cpl),
      .cq_req_valid(cq_req_valid),
      .cq_req_ready(cq_req_ready),
      .cq_req(cq_req),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .cq_full(cq_full),
      .cqe_wr_valid(cqe_wr_valid),
      .cqe_wr_ready(cqe_wr_ready),
      .cqe_wr(cqe_wr),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot(wr_issue_slot),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp(wr_rsp),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .sq_done_valid(sq_done_valid),
      .sq_done_qid(sq_done_qid),
      .msix_enable(1'b0),
      .msix_function_mask(1'b1),
      .msix_mask('1),
      .msix_rd_valid(msix_rd_valid),
      .msix_rd_vector(msix_rd_vector),
      .msix_rd_entry('0),
      .msix_pending(msix_pending),
      .msix_awvalid(msix_awvalid),
      .msix_awready(1'b0),
      .msix_awaddr(msix_awaddr),
      .msix_wvalid(msix_wvalid),
      .msix_wready(1'b0),
      .msix_wdata(msix_wdata),
      .msix_wstrb(msix_wstrb),
      .msix_bvalid(1'b0),
      .msix_bready(msix_bready),
      .msix_bresp(2'b00),
      .msix_idle(msix_idle),
      .cq_parked(cq_parked),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  // Reset in the first cycle only
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Handshakes at the ports
  logic dec_take;
  logic trk_take;
  logic adm_take;
  logic take;
  slot_t take_slot;
  logic cq_req_take;
  logic cqe_take;
  logic cqe_rsp;
  logic data_rsp;
  logic [SLOT_IDX_W-1:0] take_index;
  logic [SLOT_IDX_W-1:0] free_index;
  logic [SLOT_IDX_W-1:0] cqe_index;
  logic [SLOT_IDX_W-1:0] rsp_index;
  logic [SLOT_IDX_W-1:0] ctx_index;
  logic [SLOT_IDX_W-1:0] issue_index;

  assign dec_take = dec_cpl_valid && dec_cpl_ready;
  assign trk_take = trk_cpl_valid && trk_cpl_ready;
  assign adm_take = adm_cpl_valid && adm_cpl_ready;
  assign take = dec_take || trk_take || adm_take;
  assign take_slot = dec_take ? dec_cpl.slot : (trk_take ? trk_cpl.slot : adm_cpl.slot);
  assign cq_req_take = cq_req_valid && cq_req_ready;
  assign cqe_take = cqe_wr_valid && cqe_wr_ready;
  assign cqe_rsp = wr_rsp_valid && wr_rsp.is_cqe;
  assign data_rsp = wr_rsp_valid && !wr_rsp.is_cqe;
  assign take_index = SLOT_IDX_W'(take_slot);
  assign free_index = SLOT_IDX_W'(slot_free.slot);
  assign cqe_index = SLOT_IDX_W'(cqe_wr.slot);
  assign rsp_index = SLOT_IDX_W'(wr_rsp.slot);
  assign ctx_index = SLOT_IDX_W'(ctx.slot);
  assign issue_index = SLOT_IDX_W'(wr_issue_slot);

  // Follow every slot from its accepted completion to its free
  logic [NUM_SLOT-1:0] completing;
  logic [NUM_SLOT-1:0] cqe_done;
  logic [NUM_SLOT-1:0] cqe_out;
  logic [NUM_SLOT-1:0] answered;
  logic [NUM_SLOT-1:0] disabled;
  logic [NUM_SLOT-1:0] ctx_seen;
  logic [NUM_SLOT-1:0][1:0] data_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completing <= '0;
      cqe_done <= '0;
      cqe_out <= '0;
      answered <= '0;
      disabled <= '0;
      ctx_seen <= '0;
      for (int s = 0; s < NUM_SLOT; s++) begin
        data_count[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (completing[s] && !ctrl_en) begin
          disabled[s] <= 1'b1;
        end
        if (slot_free_valid && (free_index == s)) begin
          completing[s] <= 1'b0;
        end
        if (cqe_take && (cqe_index == s)) begin
          cqe_done[s] <= 1'b1;
          cqe_out[s] <= 1'b1;
        end
        if (cqe_rsp && (rsp_index == s)) begin
          cqe_out[s] <= 1'b0;
          answered[s] <= 1'b1;
        end
        if (take && (take_index == s)) begin
          completing[s] <= 1'b1;
          cqe_done[s] <= 1'b0;
          answered[s] <= 1'b0;
          disabled[s] <= !ctrl_en;
        end
        if (ctx_valid && (ctx_index == s)) begin
          ctx_seen[s] <= 1'b1;
        end
        data_count[s] <= data_count[s] + 2'(wr_issue_valid && (issue_index == s))
            - 2'(data_rsp && (rsp_index == s));
      end
    end
  end

  // Reservations that the queue context has taken and not yet answered, oldest first
  logic [DEPTH-1:0][CQ_IDX_W-1:0] asked_cq;
  logic [COUNT_W-1:0] asked_count;
  logic [CQ_IDX_W-1:0] gnt_index;

  assign gnt_index = CQ_IDX_W'(cq_gnt.cqid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_count <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        asked_cq[i] <= '0;
      end
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (cq_gnt_valid) begin
          asked_cq[i] <= (i + 1 < DEPTH) ? asked_cq[(i+1)%DEPTH] : '0;
        end
        if (cq_req_take && (32'(asked_count) - 32'(cq_gnt_valid) == i)) begin
          asked_cq[i] <= CQ_IDX_W'(cq_req.cqid);
        end
      end
      asked_count <= asked_count + COUNT_W'(cq_req_take) - COUNT_W'(cq_gnt_valid);
    end
  end

  // Keep every CQ as the queue context and the host see it, with its tail, the next entry to
  // be written, the entries the host has not consumed and those not yet written
  logic [NUM_CQ-1:0][SEQ_W-1:0] tail_seq;
  logic [NUM_CQ-1:0][SEQ_W-1:0] write_seq;
  logic [NUM_CQ-1:0][FILL_W-1:0] held;
  logic [NUM_CQ-1:0][FILL_W-1:0] unwritten;
  logic enabled_always;
  logic [CQ_IDX_W-1:0] cqe_cq;
  logic [SEQ_W-1:0] cqe_seq;
  logic gnt_ok;

  function automatic logic [SEQ_W-1:0] seq_next(input logic [SEQ_W-1:0] seq);
    return (32'(seq) == 2 * CQ_SIZE - 1) ? '0 : seq + 1'b1;
  endfunction

  function automatic logic [SEQ_W-1:0] seq_add(input logic [SEQ_W-1:0] seq, input int unsigned step);
    return SEQ_W'((32'(seq) + step) % (2 * CQ_SIZE));
  endfunction

  function automatic addr_t entry_addr(input logic [CQ_IDX_W-1:0] cq, input logic [SEQ_W-1:0] seq);
    return addr_t'({4'(cq), 4'(32'(seq) % CQ_SIZE), 4'b0});
  endfunction

  assign cqe_cq = CQ_IDX_W'(cqe_wr.addr[11:8]);
  assign cqe_seq = (cqe_wr.cqe[112] ? SEQ_W'(cqe_wr.addr[7:4]) : SEQ_W'(32'(cqe_wr.addr[7:4]) + CQ_SIZE));
  assign gnt_ok = (32'(held[gnt_index]) < CQ_SIZE - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_always <= 1'b1;
      for (int c = 0; c < NUM_CQ; c++) begin
        tail_seq[c] <= '0;
        write_seq[c] <= '0;
        held[c] <= '0;
        unwritten[c] <= '0;
      end
    end else begin
      if (!ctrl_en) begin
        enabled_always <= 1'b0;
      end
      for (int c = 0; c < NUM_CQ; c++) begin
        if (cq_gnt_valid && cq_gnt.ok && (gnt_index == c)) begin
          tail_seq[c] <= seq_next(tail_seq[c]);
        end
        if (cqe_take && (cqe_cq == c)) begin
          write_seq[c] <= seq_next(write_seq[c]);
        end
        held[c] <= held[c] + FILL_W'(cq_gnt_valid && cq_gnt.ok && (gnt_index == c))
            - FILL_W'(host_pop[c] && (held[c] > unwritten[c]));
        unwritten[c] <= unwritten[c] + FILL_W'(cq_gnt_valid && cq_gnt.ok && (gnt_index == c))
            - FILL_W'(cqe_take && (cqe_cq == c));
      end
    end
  end

  // Environment, as the sources, decode, the queue context and the host drive the unit
  logic take_fresh;
  logic ctx_fresh;
  logic gnt_sane;
  logic issue_sane;
  logic rsp_sane;

  function automatic logic fresh(input slot_t slot, input logic [NUM_SLOT-1:0] busy,
                                 input logic [NUM_SLOT-1:0] seen);
    return (32'(slot) < NUM_SLOT) && !busy[SLOT_IDX_W'(slot)] && seen[SLOT_IDX_W'(slot)];
  endfunction

  assign take_fresh = (!dec_take || fresh(dec_cpl.slot, completing, ctx_seen))
      && (!trk_take || fresh(trk_cpl.slot, completing, ctx_seen))
      && (!adm_take || fresh(adm_cpl.slot, completing, ctx_seen));
  assign ctx_fresh = (32'(ctx.slot) < NUM_SLOT) && !completing[ctx_index]
      && (32'(ctx.cqid) < NUM_CQ);
  assign gnt_sane = (asked_count != '0) && (cq_gnt.cqid == qid_t'(asked_cq[0]))
      && (cq_gnt.ok == gnt_ok)
      && (!cq_gnt.ok || ((cq_gnt.addr == entry_addr(gnt_index, tail_seq[gnt_index]))
      && (cq_gnt.phase == (32'(tail_seq[gnt_index]) < CQ_SIZE))));
  assign issue_sane = (32'(wr_issue_slot) < NUM_SLOT) && (32'(data_count[issue_index]) < DATA_MAX);
  assign rsp_sane = (32'(wr_rsp.slot) < NUM_SLOT)
      && (wr_rsp.is_cqe ? cqe_out[rsp_index] : (data_count[rsp_index] != '0));

  assume property (@(posedge clk) !rst_n || take_fresh);
  assume property (@(posedge clk) !rst_n || !ctx_valid || ctx_fresh);
  assume property (@(posedge clk) !rst_n || !cq_gnt_valid || gnt_sane);
  assume property (@(posedge clk) !rst_n || !wr_issue_valid || issue_sane);
  assume property (@(posedge clk) !rst_n || !wr_rsp_valid || rsp_sane);

  // A slot is freed only while its completion is in the unit, and gets at most one CQE
  assert property (@(posedge clk) !rst_n || !slot_free_valid
      || ((32'(slot_free.slot) < NUM_SLOT) && completing[free_index]));
  assert property (@(posedge clk) !rst_n || !cqe_take
      || ((32'(cqe_wr.slot) < NUM_SLOT) && completing[cqe_index] && !cqe_done[cqe_index]));

  // A slot freed without its CQE written and answered saw the controller disabled
  assert property (@(posedge clk) !rst_n || !slot_free_valid || answered[free_index]
      || disabled[free_index]);

  // CQEs of a CQ fill its entries in order, with the phase of each pass
  assert property (@(posedge clk) !rst_n || !cqe_take || !enabled_always
      || ((32'(cqe_cq) < NUM_CQ) && (cqe_seq == write_seq[cqe_cq])));

  // Shadow the parked lists, with the CQ and place of every parked slot
  logic [NUM_SLOT-1:0] listed;
  logic [NUM_SLOT-1:0][CQ_IDX_W-1:0] list_cq;
  logic [NUM_SLOT-1:0][RANK_W-1:0] rank;
  logic [NUM_CQ-1:0][RANK_W-1:0] list_count;
  logic pop_end;
  logic [CQ_IDX_W-1:0] pop_list;
  logic append;
  logic [SLOT_IDX_W-1:0] append_index;
  logic [CQ_IDX_W-1:0] append_list;

  assign pop_end = u_cpl.u_park.pop_finish;
  assign pop_list = CQ_IDX_W'(u_cpl.u_park.pop_cq);
  assign append = u_cpl.u_park.append_valid;
  assign append_index = SLOT_IDX_W'(u_cpl.u_park.append_slot);
  assign append_list = CQ_IDX_W'(u_cpl.u_park.append_cq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
      for (int s = 0; s < NUM_SLOT; s++) begin
        list_cq[s] <= '0;
        rank[s] <= '0;
      end
      for (int c = 0; c < NUM_CQ; c++) begin
        list_count[c] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (pop_end && listed[s] && (list_cq[s] == pop_list)) begin
          if (rank[s] == '0) begin
            listed[s] <= 1'b0;
          end else begin
            rank[s] <= rank[s] - 1'b1;
          end
        end
        if (append && (append_index == s)) begin
          listed[s] <= 1'b1;
          list_cq[s] <= append_list;
          rank[s] <= list_count[append_list] - RANK_W'(pop_end && (pop_list == append_list));
        end
      end
      for (int c = 0; c < NUM_CQ; c++) begin
        list_count[c] <= list_count[c] + RANK_W'(append && (append_list == c))
            - RANK_W'(pop_end && (pop_list == c));
      end
    end
  end

  // Count the copies of every completion across the unit's stages
  logic [NUM_SLOT-1:0][COPY_W-1:0] copies;
  logic [NUM_SLOT-1:0] kept_once;
  logic [DEPTH-1:0][SLOT_IDX_W-1:0] flight_slot;
  logic [DEPTH-1:0] flight_retry;
  logic [DEPTH-1:0][CQ_IDX_W-1:0] flight_cq;
  logic [DEPTH-1:0] flight_held;
  logic [DEPTH-1:0][SLOT_IDX_W-1:0] queued_slot;
  logic [DEPTH-1:0] queued_held;
  logic [DEPTH-1:0][ADDR_W-1:0] queued_addr;
  logic [DEPTH-1:0] queued_phase;
  logic retry_out;
  logic [CQ_IDX_W-1:0] busy_list;
  logic [SLOT_IDX_W-1:0] l1_index;
  logic [SLOT_IDX_W-1:0] req_index;

  for (genvar i = 0; i < DEPTH; i++) begin : g_fifo
    logic [PTR_W-1:0] flight_ptr;
    logic [PTR_W-1:0] queued_ptr;
    assign flight_ptr = PTR_W'(u_cpl.u_flight_fifo.g_flops.read_ptr + PTR_W'(i));
    assign queued_ptr = PTR_W'(u_cpl.u_cqe_fifo.g_flops.read_ptr + PTR_W'(i));
    assign flight_held[i] = (32'(i) < 32'(u_cpl.flight_count));
    assign flight_slot[i] = SLOT_IDX_W'(u_cpl.u_flight_fifo.g_flops.storage[flight_ptr].slot);
    assign flight_retry[i] = u_cpl.u_flight_fifo.g_flops.storage[flight_ptr].retry;
    assign flight_cq[i] = CQ_IDX_W'(u_cpl.u_flight_fifo.g_flops.storage[flight_ptr].cqid);
    assign queued_held[i] = (32'(i) < 32'(u_cpl.cqe_count));
    assign queued_slot[i] = SLOT_IDX_W'(u_cpl.u_cqe_fifo.g_flops.storage[queued_ptr].wr.slot);
    assign queued_addr[i] = u_cpl.u_cqe_fifo.g_flops.storage[queued_ptr].wr.addr;
    assign queued_phase[i] = u_cpl.u_cqe_fifo.g_flops.storage[queued_ptr].wr.cqe[112];
  end

  assign retry_out = u_cpl.u_park.retry_busy;
  assign busy_list = CQ_IDX_W'(u_cpl.u_park.busy_cq);
  assign l1_index = SLOT_IDX_W'(u_cpl.l1_slot);
  assign req_index = SLOT_IDX_W'(u_cpl.req_flight.slot);

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      copies[s] = COPY_W'(u_cpl.pending[s]);
      if (u_cpl.l1_valid && (l1_index == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_cpl.req_valid && (req_index == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (flight_held[i] && (flight_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
        if (queued_held[i] && (queued_slot[i] == s)) begin
          copies[s] = copies[s] + 1'b1;
        end
      end

      // A parked completion out on its retry is counted where the retry is
      if (listed[s] && !(retry_out && (list_cq[s] == busy_list) && (rank[s] == '0))) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_cpl.cqe_out_valid && (cqe_index == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (cqe_out[s]) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (u_cpl.rsp_valid && (SLOT_IDX_W'(u_cpl.rsp_slot) == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      if (slot_free_valid && (free_index == s)) begin
        copies[s] = copies[s] + 1'b1;
      end
      kept_once[s] = (copies[s] == COPY_W'(completing[s]));
    end
  end

  // Every accepted completion is held exactly once until its slot is freed
  assert property (@(posedge clk) !rst_n || (kept_once == '1));

  // Lemmas for the induction
  localparam int unsigned INFO_CQ_LSB = TENANT_W;
  localparam int unsigned POSITIONS = DEPTH + 1;
  localparam int unsigned WAIT_W = $clog2(POSITIONS + 1);

  logic [NUM_SLOT-1:0][CQ_IDX_W-1:0] info_cq;
  logic [NUM_SLOT-1:0] info_sane;
  logic [NUM_CQ-1:0][SLOT_IDX_W-1:0] list_head;
  logic [NUM_CQ-1:0] head_known;
  logic [NUM_CQ-1:0] tail_known;
  logic [NUM_CQ-1:0][RANK_W-1:0] members;
  logic [NUM_CQ-1:0] list_sane;
  logic [NUM_SLOT-1:0] link_sane;
  logic [NUM_SLOT-1:0] rank_sane;
  logic [NUM_SLOT-1:0] early;
  logic [NUM_SLOT-1:0] flags_sane;
  logic [NUM_SLOT-1:0] range_sane;
  logic [SLOT_IDX_W-1:0] retry_slot;
  logic [2:0] retry_items;
  logic retry_sane;
  logic fifo_sane;
  logic asked_sane;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
    assign info_cq[s] = CQ_IDX_W'(u_cpl.u_info_ram.g_flops.storage[s][INFO_CQ_LSB+:QID_W]);
    assign info_sane[s] = !ctx_seen[s]
        || (32'(u_cpl.u_info_ram.g_flops.storage[s][INFO_CQ_LSB+:QID_W]) < NUM_CQ);
  end

  // The parked lists agree with the shadow
  always_comb begin
    for (int c = 0; c < NUM_CQ; c++) begin
      members[c] = '0;
      head_known[c] = (list_count[c] == '0);
      tail_known[c] = (list_count[c] == '0);
      list_head[c] = '0;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (listed[s] && (list_cq[s] == c)) begin
          members[c] = members[c] + 1'b1;
          if (rank[s] == '0) begin
            list_head[c] = SLOT_IDX_W'(s);
            head_known[c] = (u_cpl.u_park.head[c] == slot_t'(s));
          end
          if (rank[s] == list_count[c] - 1'b1) begin
            tail_known[c] = (u_cpl.u_park.tail[c] == slot_t'(s));
          end
        end
      end
      list_sane[c] = (members[c] == list_count[c]) && head_known[c] && tail_known[c]
          && (u_cpl.u_park.parked[c] == (list_count[c] != '0));
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      rank_sane[s] = !listed[s] || ((32'(list_cq[s]) < NUM_CQ) && (rank[s] < list_count[list_cq[s]])
          && ctx_seen[s] && (info_cq[s] == list_cq[s]));
      link_sane[s] = 1'b1;
      for (int t = 0; t < NUM_SLOT; t++) begin
        if (listed[s] && listed[t] && (s != t) && (list_cq[s] == list_cq[t])) begin
          if (rank[s] == rank[t]) begin
            rank_sane[s] = 1'b0;
          end
          if (rank[t] == rank[s] + 1'b1) begin
            link_sane[s] = link_sane[s]
                && (u_cpl.u_park.u_next_ram.g_flops.storage[s] == slot_t'(t));
          end
        end
      end
    end
  end

  // One retry at a time, for the head of the busy list
  always_comb begin
    retry_items = 3'(u_cpl.l1_valid && u_cpl.l1_retry) + 3'(u_cpl.req_valid && u_cpl.req_flight.retry);
    for (int i = 0; i < DEPTH; i++) begin
      retry_items = retry_items + 3'(flight_held[i] && flight_retry[i]);
    end
    retry_slot = list_head[busy_list];
    retry_sane = (u_cpl.u_park.pop_finish ? (retry_out && (retry_items == '0)
        && (u_cpl.u_park.pop_cq == u_cpl.u_park.busy_cq)
        && (u_cpl.u_park.pop_single == (list_count[busy_list] == 1))
        && ((list_count[busy_list] == 1)
        || (u_cpl.u_park.pop_next == slot_t'(ranked(busy_list, 1)))))
        : (retry_items == 3'(retry_out)))
        && (!retry_out || ((32'(u_cpl.u_park.busy_cq) < NUM_CQ) && (list_count[busy_list] != '0)))
        && (!(u_cpl.l1_valid && u_cpl.l1_retry) || (l1_index == retry_slot))
        && (!(u_cpl.req_valid && u_cpl.req_flight.retry) || ((req_index == retry_slot)
        && (u_cpl.req_flight.cqid == qid_t'(busy_list))));
    for (int i = 0; i < DEPTH; i++) begin
      if (flight_held[i] && flight_retry[i] && ((flight_slot[i] != retry_slot)
          || (flight_cq[i] != busy_list))) begin
        retry_sane = 1'b0;
      end
    end
  end

  function automatic logic [SLOT_IDX_W-1:0] ranked(input logic [CQ_IDX_W-1:0] cq,
                                                   input int unsigned place);
    ranked = '0;
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (listed[s] && (list_cq[s] == cq) && (32'(rank[s]) == place)) begin
        ranked = SLOT_IDX_W'(s);
      end
    end
  endfunction

  // Stage contents name real slots and carry the CQ of their context
  always_comb begin
    range_sane = '1;
    if (u_cpl.l1_valid && ((32'(u_cpl.l1_slot) >= NUM_SLOT)
        || (u_cpl.slot_info.cqid != qid_t'(info_cq[l1_index]))
        || (32'(u_cpl.slot_info.cqid) >= NUM_CQ))) begin
      range_sane[0] = 1'b0;
    end
    if (u_cpl.req_valid && ((32'(u_cpl.req_flight.slot) >= NUM_SLOT)
        || (u_cpl.req_flight.cqid != qid_t'(info_cq[req_index])))) begin
      range_sane[1] = 1'b0;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (flight_held[i] && ((32'(u_cpl.u_flight_fifo.g_flops.storage[PTR_W'(
          u_cpl.u_flight_fifo.g_flops.read_ptr + PTR_W'(i))].slot) >= NUM_SLOT)
          || (u_cpl.u_flight_fifo.g_flops.storage[PTR_W'(u_cpl.u_flight_fifo.g_flops.read_ptr
          + PTR_W'(i))].cqid != qid_t'(info_cq[flight_slot[i]])))) begin
        range_sane[2] = 1'b0;
      end
      if (queued_held[i] && ((32'(u_cpl.u_cqe_fifo.g_flops.storage[PTR_W'(
          u_cpl.u_cqe_fifo.g_flops.read_ptr + PTR_W'(i))].wr.slot) >= NUM_SLOT)
          || (queued_addr[i][ADDR_W-1:12] != '0) || (queued_addr[i][3:0] != '0)
          || (32'(queued_addr[i][11:8]) >= NUM_CQ) || (32'(queued_addr[i][7:4]) >= CQ_SIZE))) begin
        range_sane[3] = 1'b0;
      end
    end
    if (u_cpl.cqe_out_valid && ((32'(cqe_wr.slot) >= NUM_SLOT) || (cqe_wr.addr[ADDR_W-1:12] != '0)
        || (cqe_wr.addr[3:0] != '0) || (32'(cqe_wr.addr[11:8]) >= NUM_CQ)
        || (32'(cqe_wr.addr[7:4]) >= CQ_SIZE))) begin
      range_sane[0] = 1'b0;
    end
    if (u_cpl.rsp_valid && (32'(u_cpl.rsp_slot) >= NUM_SLOT)) begin
      range_sane[1] = 1'b0;
    end
    if (slot_free_valid && (32'(slot_free.slot) >= NUM_SLOT)) begin
      range_sane[2] = 1'b0;
    end
  end

  // What the harness has seen of each completion agrees with where it is
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      early[s] = u_cpl.pending[s] || (u_cpl.l1_valid && (l1_index == s))
          || (u_cpl.req_valid && (req_index == s)) || listed[s];
      for (int i = 0; i < DEPTH; i++) begin
        if ((flight_held[i] && (flight_slot[i] == s)) || (queued_held[i] && (queued_slot[i] == s))) begin
          early[s] = 1'b1;
        end
      end
      if (u_cpl.cqe_out_valid && (cqe_index == s)) begin
        early[s] = 1'b1;
      end
      flags_sane[s] = (!early[s] || (!cqe_done[s] && !answered[s]))
          && (!cqe_out[s] || (cqe_done[s] && !answered[s]))
          && (!(u_cpl.rsp_valid && (SLOT_IDX_W'(u_cpl.rsp_slot) == s)) || answered[s])
          && (!(slot_free_valid && (free_index == s)) || answered[s] || disabled[s])
          && (!completing[s] || ctx_seen[s]) && info_sane[s];
    end
  end

  assign fifo_sane = (32'(u_cpl.flight_count) <= DEPTH) && (32'(u_cpl.cqe_count) <= DEPTH)
      && (u_cpl.u_flight_fifo.g_flops.write_ptr
      == PTR_W'(u_cpl.u_flight_fifo.g_flops.read_ptr + PTR_W'(u_cpl.flight_count)))
      && (u_cpl.u_cqe_fifo.g_flops.write_ptr
      == PTR_W'(u_cpl.u_cqe_fifo.g_flops.read_ptr + PTR_W'(u_cpl.cqe_count)))
      && (u_cpl.u_flight_fifo.accepting || (u_cpl.flight_count == '0))
      && (u_cpl.u_cqe_fifo.accepting || (u_cpl.cqe_count == '0))
      && (32'(u_cpl.req_valid) + 32'(u_cpl.flight_count) + 32'(u_cpl.cqe_count) <= DEPTH);

  always_comb begin
    asked_sane = (asked_count == u_cpl.flight_count);
    for (int i = 0; i < DEPTH; i++) begin
      if (flight_held[i] && (asked_cq[i] != flight_cq[i])) begin
        asked_sane = 1'b0;
      end
    end
  end

  // CQEs waiting to be written hold consecutive entries of their CQ, oldest first
  logic [POSITIONS-1:0] wait_held;
  logic [POSITIONS-1:0][CQ_IDX_W-1:0] wait_cq;
  logic [POSITIONS-1:0][SEQ_W-1:0] wait_seq;
  logic [NUM_CQ-1:0][WAIT_W-1:0] waiting;
  logic [NUM_CQ-1:0] order_sane;

  function automatic logic [SEQ_W-1:0] seq_of(input addr_t addr, input logic phase);
    return phase ? SEQ_W'(addr[7:4]) : SEQ_W'(32'(addr[7:4]) + CQ_SIZE);
  endfunction

  always_comb begin
    wait_held[0] = u_cpl.cqe_out_valid;
    wait_cq[0] = CQ_IDX_W'(cqe_wr.addr[11:8]);
    wait_seq[0] = seq_of(cqe_wr.addr, cqe_wr.cqe[112]);
    for (int i = 0; i < DEPTH; i++) begin
      wait_held[i+1] = queued_held[i];
      wait_cq[i+1] = CQ_IDX_W'(queued_addr[i][11:8]);
      wait_seq[i+1] = seq_of(queued_addr[i], queued_phase[i]);
    end
    for (int c = 0; c < NUM_CQ; c++) begin
      waiting[c] = '0;
      order_sane[c] = 1'b1;
      for (int i = 0; i < POSITIONS; i++) begin
        if (wait_held[i] && (wait_cq[i] == c)) begin
          if (wait_seq[i] != seq_add(write_seq[c], 32'(waiting[c]))) begin
            order_sane[c] = 1'b0;
          end
          waiting[c] = waiting[c] + 1'b1;
        end
      end
      order_sane[c] = !enabled_always || (order_sane[c] && (waiting[c] == WAIT_W'(unwritten[c]))
          && (tail_seq[c] == seq_add(write_seq[c], 32'(unwritten[c]))));
      order_sane[c] = order_sane[c] && (waiting[c] <= WAIT_W'(unwritten[c])) && (unwritten[c] <= held[c])
          && (32'(held[c]) < CQ_SIZE) && (32'(write_seq[c]) < 2 * CQ_SIZE)
          && (32'(tail_seq[c]) < 2 * CQ_SIZE);
    end
  end

  assert property (@(posedge clk) !rst_n || (list_sane == '1));
  assert property (@(posedge clk) !rst_n || (rank_sane == '1));
  assert property (@(posedge clk) !rst_n || (link_sane == '1));
  assert property (@(posedge clk) !rst_n || retry_sane);
  assert property (@(posedge clk) !rst_n || (range_sane == '1));
  assert property (@(posedge clk) !rst_n || (flags_sane == '1));
  assert property (@(posedge clk) !rst_n || fifo_sane);
  assert property (@(posedge clk) !rst_n || asked_sane);
  assert property (@(posedge clk) !rst_n || (order_sane == '1));

`ifdef COVER
  // Reach the cases the proof is about
  logic [NUM_SLOT-1:0] was_parked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_parked <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (append && (append_index == s)) begin
          was_parked[s] <= 1'b1;
        end
        if (take && (take_index == s)) begin
          was_parked[s] <= 1'b0;
        end
      end
    end
  end

  // A completion parked on a full CQ is written once the tail has wrapped
  cover property (@(posedge clk) rst_n && enabled_always && cqe_take && was_parked[cqe_index]
      && !cqe_wr.cqe[112]);

  // Two parked completions of one CQ, the second appended while the first is popped
  cover property (@(posedge clk) rst_n && enabled_always && u_cpl.u_park.pop_forward);

  // A retry that finds the CQ full again
  cover property (@(posedge clk) rst_n && u_cpl.retry_keep);

  // A parked completion discarded while the controller is disabled
  cover property (@(posedge clk) rst_n && slot_free_valid && was_parked[free_index]
      && !answered[free_index]);
`endif

endmodule
