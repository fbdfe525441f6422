// SQ arbitration and fetch

module fxn_fetch
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type FETCH_REQ_T = fetch_req_t,
    parameter type FETCH_GNT_T = fetch_gnt_t,
    parameter type AR_T = axi_ar_t,
    parameter type R_T = axi_r_t,
    parameter type SQE_T = sqe_t,
    parameter type SLOT_FREE_T = slot_free_t,
    parameter type EVENT_T = event_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctrl_en,
    input  arb_cfg_t                     arb_cfg,
    input  tenant_cfg_t                  tenant_cfg     [CFG.num_tenant],
    // SQ state
    input  logic        [CFG.num_qp-1:0] sq_ready,
    input  tenant_t                      sq_tenant      [    CFG.num_qp],
    input  prio_e                        sq_prio        [    CFG.num_qp],
    input  logic        [CFG.num_qp-1:0] fused_held,
    // Grants from queue context
    output logic                         fetch_req_valid,
    input  logic                         fetch_req_ready,
    output FETCH_REQ_T                   fetch_req,
    input  logic                         fetch_gnt_valid,
    input  FETCH_GNT_T                   fetch_gnt,
    output logic                         sq_stop_valid,
    output qid_t                         sq_stop_qid,
    output logic        [   BURST_W-1:0] sq_stop_count,
    // Host reads, IDs 0 to 15
    output logic                         ar_valid,
    input  logic                         ar_ready,
    output AR_T                          ar,
    input  logic                         r_valid,
    output logic                         r_ready,
    input  R_T                           r,
    // Entries toward decode
    output logic                         sqe_valid,
    input  logic                         sqe_ready,
    output SQE_T                         sqe,
    // SQ head past the entries held here, for the CQEs
    output logic                         head_valid,
    output qid_t                         head_qid,
    output qidx_t                        head_index,
    // Slot release from completion
    input  logic                         slot_free_valid,
    input  SLOT_FREE_T                   slot_free,
    output logic                         idle,
    // Firmware events
    output logic                         evt_valid,
    input  logic                         evt_ready,
    output EVENT_T                       evt
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned NT = CFG.num_tenant;
  localparam int unsigned NB = CFG.fetch_slots;
  localparam int unsigned BUF_W = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned SQ_INDEX_W = $clog2(NQ);
  localparam int unsigned SQ_SPAN = 2 ** SQ_INDEX_W;
  localparam int unsigned ENTRY_W = $clog2(CFG.max_burst);
  localparam int unsigned RAM_DEPTH = NB * CFG.max_burst;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned QUIET_CYCLES = 7;

  typedef logic [BURST_W-1:0] burst_t;

  typedef struct packed {
    logic [BUF_W-1:0] buffer;
    qid_t qid;
    logic [1:0] class_id;
    logic admin;
    logic reserve;
    tenant_t tenant;
    burst_t count;
  } request_t;

  // Slot accounting
  logic [NT-1:0] tenant_normal_ok;
  logic [NT-1:0] tenant_reserve_ok;
  logic admin_ok;
  logic quota_empty;

  // SQ stop state
  logic [NQ-1:0] sq_stopped;
  logic [NQ-1:0] sq_seen_low;
  logic [2:0] stop_quiet;
  logic [SQ_SPAN-1:0] sq_stopped_span;

  // Fetch buffers
  logic [NB-1:0] buf_busy;
  logic [NB-1:0] buf_granted;
  logic [NB-1:0] buf_landed;
  logic [NB-1:0] buf_err;
  logic [NB-1:0] buf_drop;
  logic [NB-1:0] buf_reserve;
  logic [NB-1:0] buf_admin;
  qid_t buf_qid[NB];
  burst_t buf_count[NB];
  qidx_t buf_first[NB];
  qidx_t buf_next[NB];
  logic [NB-1:0] buf_to_tail;
  tenant_t buf_tenant[NB];
  qid_t buf_cqid[NB];
  logic [ENTRY_W-1:0] buf_beat[NB];
  logic [NB-1:0] buf_after[NB];

  // Candidate from the arbiter
  logic arb_enable;
  logic cand_valid;
  qid_t cand_qid;
  logic cand_admin;
  logic [1:0] cand_class;
  tenant_t cand_tenant;
  logic cand_fused;
  logic cand_done;
  logic cand_take;

  // Request stage
  logic take_reserve;
  burst_t take_count;
  logic [NB-1:0] buffer_free;
  logic buffer_any;
  logic [BUF_W-1:0] buffer_pick;

  logic request_in_ready;
  logic request_out_valid;
  request_t request_in;
  request_t request_head;
  logic [$clog2(NB+1)-1:0] request_count;

  // Grant stage
  logic grant_fire;
  burst_t grant_release;
  logic [NB-1:0] grant_match;
  logic grant_drop;
  logic ar_push;
  logic ar_in_ready;
  AR_T ar_in;
  logic [$clog2(NB+1)-1:0] ar_count;

  // Read data stage
  logic beat_valid;
  logic [BUF_W-1:0] beat_buffer;
  logic [SQE_W-1:0] beat_data;
  logic beat_err;
  logic beat_last;
  logic [RAM_ADDR_W-1:0] beat_addr;

  // Delivery stage
  logic [BUF_W-1:0] deliver_buffer;
  logic [BUF_W-1:0] select_buffer;
  logic event_needed;
  logic drop_fire;
  logic drop_error;
  logic load_fire;
  logic issue;
  logic issue_last;
  logic [NB-1:0] free_mask;
  slot_t slot_pick;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic [SQE_W-1:0] read_data;

  logic event_push;
  logic event_in_ready;
  EVENT_T event_in;
  logic [1:0] event_count;

  // Registered arbitration settings
  arb_cfg_t arb_setting;

  // Registered slot release
  logic free_valid;
  slot_t free_slot;

  // Register the arbitration settings at the unit's edge. Their short paths into the class
  // credits took hold buffers that pushed the long paths from the weights past the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_setting <= '0;
    else arb_setting <= arb_cfg;
  end

  // Arbiter
  assign arb_enable = ctrl_en && buffer_any && request_in_ready;

  fxn_fetch_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .wrr_en(arb_setting.wrr_en),
      .high_weight(arb_setting.high_weight),
      .medium_weight(arb_setting.medium_weight),
      .low_weight(arb_setting.low_weight),
      .enable(arb_enable),
      .sq_ready(sq_ready),
      .sq_tenant(sq_tenant),
      .sq_prio(sq_prio),
      .fused_held(fused_held),
      .sq_stopped(sq_stopped),
      .tenant_normal_ok(tenant_normal_ok),
      .tenant_reserve_ok(tenant_reserve_ok),
      .admin_ok(admin_ok),
      .cand_valid(cand_valid),
      .cand_qid(cand_qid),
      .cand_admin(cand_admin),
      .cand_class(cand_class),
      .cand_tenant(cand_tenant),
      .cand_fused(cand_fused),
      .cand_done(cand_done),
      .cand_take(cand_take),
      .take_count(take_count),
      .refund_valid(grant_fire && !request_head.admin && grant_release != '0),
      .refund_class(request_head.class_id),
      .refund_count(grant_release)
  );

  // Slot quotas and request size
  fxn_fetch_quota #(
      .CFG(CFG),
      .SLOT_FREE_T(SLOT_FREE_T)
  ) u_quota (
      .clk(clk),
      .rst_n(rst_n),
      .burst_cfg(arb_setting.burst),
      .tenant_cfg(tenant_cfg),
      .tenant_normal_ok(tenant_normal_ok),
      .tenant_reserve_ok(tenant_reserve_ok),
      .admin_ok(admin_ok),
      .cand_admin(cand_admin),
      .cand_tenant(cand_tenant),
      .cand_fused(cand_fused),
      .cand_take(cand_take),
      .take_count(take_count),
      .take_reserve(take_reserve),
      .grant_fire(grant_fire),
      .grant_admin(request_head.admin),
      .grant_reserve(request_head.reserve),
      .grant_tenant(request_head.tenant),
      .grant_release(grant_release),
      .grant_empty(fetch_gnt.count == '0),
      .drop_fire(drop_fire),
      .drop_admin(buf_admin[select_buffer]),
      .drop_reserve(buf_reserve[select_buffer]),
      .drop_tenant(buf_tenant[select_buffer]),
      .drop_count(buf_count[select_buffer]),
      .issue(issue),
      .issue_slot(slot_pick),
      .issue_reserve(buf_reserve[deliver_buffer]),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .empty(quota_empty)
  );

  // Pick a free fetch buffer
  always_comb begin
    buffer_free = ~buf_busy;
    buffer_any  = |buffer_free;
    buffer_pick = '0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (buffer_free[b]) begin
        buffer_pick = BUF_W'(b);
      end
    end
  end

  // Pad the stop flags, so a queue number past the last reads as running
  assign sq_stopped_span = SQ_SPAN'(sq_stopped);

  assign cand_done = cand_valid && !fetch_req_valid;
  assign cand_take = cand_done && ctrl_en && buffer_any && request_in_ready &&
      !sq_stopped_span[cand_qid[SQ_INDEX_W-1:0]] && take_count != '0;

  // Issue the request to queue context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_valid <= 1'b0;
      fetch_req <= '0;
    end else if (cand_take) begin
      fetch_req_valid <= 1'b1;
      fetch_req.qid <= cand_qid;
      fetch_req.max_count <= take_count;
    end else if (fetch_req_ready) begin
      fetch_req_valid <= 1'b0;
    end
  end

  // Remember requests until their grants return
  always_comb begin
    request_in.buffer = buffer_pick;
    request_in.qid = cand_qid;
    request_in.class_id = cand_class;
    request_in.admin = cand_admin;
    request_in.reserve = take_reserve;
    request_in.tenant = cand_tenant;
    request_in.count = take_count;
  end

  fxn_lib_fifo #(
      .T(request_t),
      .DEPTH(NB)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cand_take),
      .in_ready(request_in_ready),
      .in_data(request_in),
      .out_valid(request_out_valid),
      .out_ready(fetch_gnt_valid),
      .out_data(request_head),
      .count(request_count)
  );

  // Take the grant
  always_comb begin
    grant_fire = fetch_gnt_valid;
    grant_release = request_head.count - fetch_gnt.count;
    for (int b = 0; b < NB; b++) begin
      grant_match[b] = buf_busy[b] && buf_granted[b] && !free_mask[b] &&
          buf_qid[b] == fetch_gnt.qid;
    end
    grant_drop = sq_stopped_span[fetch_gnt.qid[SQ_INDEX_W-1:0]] ||
        (drop_error && buf_qid[select_buffer] == fetch_gnt.qid);
    ar_push = grant_fire && fetch_gnt.count != '0 && !grant_drop;
    ar_in.id = AXI_ID_W'(AXI_ID_FETCH_BASE) + AXI_ID_W'(request_head.buffer);
    ar_in.addr = fetch_gnt.addr;
    ar_in.len = AXI_LEN_W'(fetch_gnt.count - 1'b1);
  end

  // Queue read addresses toward the host port
  fxn_lib_fifo #(
      .T(AR_T),
      .DEPTH(NB)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_push),
      .in_ready(ar_in_ready),
      .in_data(ar_in),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data(ar),
      .count(ar_count)
  );

  // Register read data
  assign r_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_buffer <= '0;
      beat_err <= 1'b0;
      beat_last <= 1'b0;
    end else begin
      beat_valid <= r_valid;
      beat_buffer <= BUF_W'(r.id - AXI_ID_W'(AXI_ID_FETCH_BASE));
      beat_err <= r.resp != AXI_RESP_OKAY;
      beat_last <= r.last;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      beat_data <= r.data;
    end
  end

  assign beat_addr = {beat_buffer, buf_beat[beat_buffer]};

  // Buffer RAM, written by read data and read by delivery
  fxn_lib_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(SQE_W)
  ) u_ram (
      .clk(clk),
      .write_en(beat_valid),
      .write_addr(beat_addr),
      .write_data(beat_data),
      .read_en(issue),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  // Deliver landed bursts in order
  fxn_fetch_deliver #(
      .CFG  (CFG),
      .SQE_T(SQE_T)
  ) u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .buf_busy(buf_busy),
      .buf_granted(buf_granted),
      .buf_landed(buf_landed),
      .buf_err(buf_err),
      .buf_drop(buf_drop),
      .buf_after(buf_after),
      .buf_to_tail(buf_to_tail),
      .buf_qid(buf_qid),
      .buf_count(buf_count),
      .buf_first(buf_first),
      .buf_tenant(buf_tenant),
      .buf_cqid(buf_cqid),
      .select_buffer(select_buffer),
      .event_needed(event_needed),
      .event_ready(event_in_ready),
      .drop_fire(drop_fire),
      .drop_error(drop_error),
      .load_fire(load_fire),
      .free_mask(free_mask),
      .issue(issue),
      .issue_last(issue_last),
      .deliver_buffer(deliver_buffer),
      .read_addr(read_addr),
      .read_data(read_data),
      .slot_pick(slot_pick),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe)
  );

  // Track every fetch buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy <= '0;
      buf_granted <= '0;
      buf_landed <= '0;
      buf_err <= '0;
      buf_drop <= '0;
      buf_reserve <= '0;
      buf_admin <= '0;
      buf_to_tail <= '0;
      for (int b = 0; b < NB; b++) begin
        buf_qid[b] <= '0;
        buf_count[b] <= '0;
        buf_first[b] <= '0;
        buf_next[b] <= '0;
        buf_tenant[b] <= '0;
        buf_cqid[b] <= '0;
        buf_beat[b] <= '0;
        buf_after[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NB; b++) begin
        buf_after[b] <= buf_after[b] & ~free_mask;
      end

      if (cand_take) begin
        buf_busy[buffer_pick] <= 1'b1;
        buf_granted[buffer_pick] <= 1'b0;
        buf_landed[buffer_pick] <= 1'b0;
        buf_err[buffer_pick] <= 1'b0;
        buf_drop[buffer_pick] <= 1'b0;
        buf_reserve[buffer_pick] <= take_reserve;
        buf_admin[buffer_pick] <= cand_admin;
        buf_tenant[buffer_pick] <= cand_tenant;
      end

      if (beat_valid) begin
        buf_beat[beat_buffer] <= buf_beat[beat_buffer] + 1'b1;
        if (beat_err) begin
          buf_err[beat_buffer] <= 1'b1;
        end
        if (beat_last) begin
          buf_landed[beat_buffer] <= 1'b1;
        end
      end

      if (drop_error) begin
        for (int b = 0; b < NB; b++) begin
          if (buf_busy[b] && buf_granted[b] && buf_qid[b] == buf_qid[select_buffer]) begin
            buf_drop[b] <= 1'b1;
          end
        end
      end

      if (grant_fire) begin
        if (fetch_gnt.count == '0) begin
          buf_busy[request_head.buffer] <= 1'b0;
        end else begin
          buf_granted[request_head.buffer] <= 1'b1;
          buf_landed[request_head.buffer] <= grant_drop;
          buf_drop[request_head.buffer] <= grant_drop;
          buf_qid[request_head.buffer] <= fetch_gnt.qid;
          buf_count[request_head.buffer] <= fetch_gnt.count;
          buf_first[request_head.buffer] <= fetch_gnt.first_index;
          buf_next[request_head.buffer] <= fetch_gnt.next_index;
          buf_to_tail[request_head.buffer] <= fetch_gnt.to_tail;
          buf_cqid[request_head.buffer] <= fetch_gnt.cqid;
          buf_beat[request_head.buffer] <= '0;
          buf_after[request_head.buffer] <= grant_match;
        end
      end

      if (issue_last) begin
        buf_busy[deliver_buffer] <= 1'b0;
        buf_granted[deliver_buffer] <= 1'b0;
      end
      if (drop_fire) begin
        buf_busy[select_buffer] <= 1'b0;
        buf_granted[select_buffer] <= 1'b0;
      end
    end
  end

  // Move the SQ head past a burst once its entries sit in the buffer RAM. The host may refill
  // an entry as soon as a CQE shows the head past it, so the head can't move at the grant,
  // while the entry's read is still in flight. Bursts of one SQ start delivery in grant order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= load_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (load_fire) begin
      head_qid   <= buf_qid[select_buffer];
      head_index <= buf_next[select_buffer];
    end
  end

  // Report a stopped SQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_stop_valid <= 1'b0;
      sq_stop_qid   <= '0;
      sq_stop_count <= '0;
    end else begin
      sq_stop_valid <= drop_fire;
      if (drop_fire) begin
        sq_stop_qid   <= buf_qid[select_buffer];
        sq_stop_count <= buf_count[select_buffer];
      end
    end
  end

  always_comb begin
    event_push = drop_fire && event_needed;
    event_in = '0;
    event_in.code = EVT_SQ_FETCH_ERROR;
    event_in.arg = EVT_ARG_W'(buf_qid[select_buffer]);
  end

  fxn_lib_fifo #(
      .T(EVENT_T),
      .DEPTH(2)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(event_in_ready),
      .in_data(event_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(event_count)
  );

  // Keep an SQ stopped until queue context has shown it gone and back
  // The low level only counts once a few quiet cycles have passed after the last stop, because
  // sq_ready lags the stop pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_stopped  <= '0;
      sq_seen_low <= '0;
      stop_quiet  <= '0;
    end else begin
      if (drop_fire) begin
        stop_quiet <= 3'(QUIET_CYCLES);
      end else if (stop_quiet != '0) begin
        stop_quiet <= stop_quiet - 1'b1;
      end
      for (int q = 0; q < NQ; q++) begin
        if (sq_stopped[q] && sq_seen_low[q] && sq_ready[q]) begin
          sq_stopped[q]  <= 1'b0;
          sq_seen_low[q] <= 1'b0;
        end else if (sq_stopped[q] && !sq_ready[q] && stop_quiet == '0) begin
          sq_seen_low[q] <= 1'b1;
        end
      end
      if (drop_error) begin
        sq_stopped[buf_qid[select_buffer][SQ_INDEX_W-1:0]]  <= 1'b1;
        sq_seen_low[buf_qid[select_buffer][SQ_INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Report idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= buf_busy == '0 && request_count == '0 && !fetch_req_valid && !cand_valid &&
          quota_empty && !cand_take;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req_valid && !fetch_req_ready |=>
                   fetch_req_valid && $stable(
      fetch_req
  ))
  else $error("fxn_fetch: request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_gnt_valid |-> request_out_valid)
  else $error("fxn_fetch: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_gnt_valid |->
                   fetch_gnt.qid == request_head.qid && fetch_gnt.count <= request_head.count)
  else $error("fxn_fetch: grant does not match its request");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_gnt_valid && !request_head.admin &&
                   fetch_gnt.count != '0 |-> fetch_gnt.tenant == request_head.tenant)
  else $error("fxn_fetch: grant does not match its request");
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> ar_in_ready &&
                   32'(ar_count) < NB)
  else $error("fxn_fetch: read address queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=>
                   ar_valid && $stable(
      ar
  ))
  else $error("fxn_fetch: read address changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |->
                   r.id < AXI_ID_W'(AXI_ID_FETCH_BASE + NB))
  else $error("fxn_fetch: read data with a foreign ID");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |->
                   buf_busy[beat_buffer] && buf_granted[beat_buffer] && !buf_landed[beat_buffer])
  else $error("fxn_fetch: read data for an idle buffer");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_last |->
                   burst_t'(buf_beat[beat_buffer]) == buf_count[beat_buffer] - 1'b1)
  else $error("fxn_fetch: burst length does not match the grant");
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_in_ready &&
                   event_count < 2'd2)
  else $error("fxn_fetch: event dropped");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_gnt_valid |-> fetch_gnt.qid < qid_t'(NQ))
  else $error("fxn_fetch: grant queue number past the last queue");
  assert property (@(posedge clk) disable iff (!rst_n) drop_error |->
                   buf_qid[select_buffer] < qid_t'(NQ))
  else $error("fxn_fetch: stopped queue number past the last queue");
`endif

endmodule
