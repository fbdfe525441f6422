// Completion and interrupt unit

// verilog_format: off
module fxn_cpl
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type CPL_T = cpl_req_t,
    parameter type CQ_REQ_T = cq_req_t,
    parameter type CQ_GNT_T = cq_gnt_t,
    parameter type CQE_WR_T = cqe_wr_t,
    parameter type WR_RSP_T = wr_rsp_t,
    parameter type SLOT_FREE_T = slot_free_t,
    parameter type EVENT_T = event_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ctrl_en,
    input  vec_cfg_t                   vec_cfg            [CFG.num_qp],
    input  io_cfg_t                    io_cfg,
    // Context broadcast
    input  logic                       ctx_valid,
    input  CTX_T                       ctx,
    // Completion requests
    input  logic                       dec_cpl_valid,
    output logic                       dec_cpl_ready,
    input  CPL_T                       dec_cpl,
    input  logic                       trk_cpl_valid,
    output logic                       trk_cpl_ready,
    input  CPL_T                       trk_cpl,
    input  logic                       adm_cpl_valid,
    output logic                       adm_cpl_ready,
    input  CPL_T                       adm_cpl,
    // CQ entries
    output logic                       cq_req_valid,
    input  logic                       cq_req_ready,
    output CQ_REQ_T                    cq_req,
    input  logic                       cq_gnt_valid,
    input  CQ_GNT_T                    cq_gnt,
    input  logic      [CFG.num_qp-1:0] cq_full,
    output logic                       cqe_wr_valid,
    input  logic                       cqe_wr_ready,
    output CQE_WR_T                    cqe_wr,
    // Host write reports
    input  logic                       wr_issue_valid,
    input  slot_t                      wr_issue_slot,
    input  logic                       wr_rsp_valid,
    input  WR_RSP_T                    wr_rsp,
    // Slot and SQ release
    output logic                       slot_free_valid,
    output SLOT_FREE_T                 slot_free,
    output logic                       sq_done_valid,
    output qid_t                       sq_done_qid,
    // MSI-X
    input  logic                       msix_enable,
    input  logic                       msix_function_mask,
    input  logic      [CFG.num_qp-1:0] msix_mask,
    output logic                       msix_rd_valid,
    output vec_t                       msix_rd_vector,
    input  msix_entry_t                msix_rd_entry,
    output logic      [CFG.num_qp-1:0] msix_pending,
    output logic                       msix_awvalid,
    input  logic                       msix_awready,
    output addr_t                      msix_awaddr,
    output logic                       msix_wvalid,
    input  logic                       msix_wready,
    output logic      [MSIX_DATA_W-1:0] msix_wdata,
    output logic      [MSIX_DATA_W/8-1:0] msix_wstrb,
    input  logic                       msix_bvalid,
    output logic                       msix_bready,
    input  logic      [1:0]            msix_bresp,
    output logic                       msix_idle,
    // Some completion waits for room in a full CQ
    output logic                       cq_parked,
    // Firmware events
    output logic                       evt_valid,
    input  logic                       evt_ready,
    output EVENT_T                     evt
);
// verilog_format: on

  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned CQ_AW = $clog2(CFG.num_qp);
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned FLIGHT_DEPTH = 4;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(2 * FLIGHT_DEPTH + 2);

  localparam status_t STATUS_XFER_ERROR = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_DATA_XFER_ERROR
  };

  // Per-slot words
  typedef struct packed {
    qid_t sqid;
    logic [CID_W-1:0] cid;
    qid_t cqid;
    tenant_t tenant;
  } slot_info_t;

  typedef struct packed {
    status_t status;
    logic [31:0] dw0;
  } pend_info_t;

  typedef struct packed {
    tenant_t tenant;
    qid_t sqid;
    qid_t cqid;
    vec_t vector;
    logic irq_en;
  } post_info_t;

  // Reservation waiting for its grant
  typedef struct packed {
    slot_t slot;
    logic retry;
    status_t status;
    logic [31:0] dw0;
    logic [CID_W-1:0] cid;
    qid_t sqid;
    qid_t cqid;
    tenant_t tenant;
  } flight_t;

  // CQE waiting for the host write port
  typedef struct packed {
    CQE_WR_T wr;
    tenant_t tenant;
    qid_t sqid;
  } cqe_item_t;

  logic msix_enable_q;
  logic msix_function_mask_q;
  logic [CFG.num_qp-1:0] msix_mask_q;
  logic [19:0] coal_tick_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{ctx.opcode, ctx.fuse, ctx.psdt, ctx.nsid, ctx.ns, ctx.mptr, ctx.prp1,
                           ctx.prp2, ctx.slba, ctx.nlb, ctx.fua, ctx.lr, ctx.prinfo, ctx.cdw2,
                           ctx.cdw3, ctx.cdw10, ctx.cdw11, ctx.cdw12, ctx.cdw13, ctx.cdw14,
                           ctx.cdw15, ctx.data_bytes, ctx.meta_bytes, io_cfg.mdts,
                           io_cfg.admit_window, io_cfg.read_cap, cq_gnt.sqid};

  // Take one request per cycle from the three sources
  logic [2:0] source_request;
  logic [2:0] source_grant;
  logic [1:0] source_index;
  logic source_valid;
  CPL_T accepted;

  assign source_request = {adm_cpl_valid, trk_cpl_valid, dec_cpl_valid};

  fxn_lib_rr_arb #(
      .N(3)
  ) u_source_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(source_request),
      .advance(1'b1),
      .grant(source_grant),
      .grant_index(source_index),
      .grant_valid(source_valid)
  );

  assign dec_cpl_ready = source_grant[0];
  assign trk_cpl_ready = source_grant[1];
  assign adm_cpl_ready = source_grant[2];

  always_comb begin
    case (source_index)
      2'd1: accepted = trk_cpl;
      2'd2: accepted = adm_cpl;
      default: accepted = dec_cpl;
    endcase
  end

  // Slot context from the broadcast
  slot_info_t ctx_info;
  slot_info_t slot_info;
  pend_info_t pend_write;
  pend_info_t pend_info;
  logic launch_fire;
  slot_t launch_slot;

  assign ctx_info.sqid = ctx.sqid;
  assign ctx_info.cid = ctx.cid;
  assign ctx_info.cqid = ctx.cqid;
  assign ctx_info.tenant = ctx.tenant;
  assign pend_write.status = accepted.status;
  assign pend_write.dw0 = accepted.dw0;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(slot_info_t))
  ) u_info_ram (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(SLOT_AW'(ctx.slot)),
      .write_data(ctx_info),
      .read_en(launch_fire),
      .read_addr(SLOT_AW'(launch_slot)),
      .read_data(slot_info)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(pend_info_t))
  ) u_pend_ram (
      .clk(clk),
      .write_en(source_valid),
      .write_addr(SLOT_AW'(accepted.slot)),
      .write_data(pend_write),
      .read_en(launch_fire),
      .read_addr(SLOT_AW'(launch_slot)),
      .read_data(pend_info)
  );

  // Outstanding data writes per slot
  logic [CFG.num_slot-1:0] slot_busy;
  logic [CFG.num_slot-1:0] slot_err;

  fxn_cpl_wcount #(
      .NUM_SLOT(CFG.num_slot),
      .COUNT_W (COUNT_W)
  ) u_wcount (
      .clk(clk),
      .rst_n(rst_n),
      .clear_valid(ctx_valid),
      .clear_slot(ctx.slot),
      .issue_valid(wr_issue_valid),
      .issue_slot(wr_issue_slot),
      .rsp_valid(wr_rsp_valid && !wr_rsp.is_cqe),
      .rsp_slot(wr_rsp.slot),
      .rsp_err(wr_rsp.err),
      .busy(slot_busy),
      .err(slot_err)
  );

  // Completions waiting for their writes
  logic [CFG.num_slot-1:0] pending;
  logic [SLOT_AW-1:0] pick_index;
  logic pick_valid;
  logic pick_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (pick_take) begin
        pending[pick_index] <= 1'b0;
      end
      if (source_valid) begin
        pending[SLOT_AW'(accepted.slot)] <= 1'b1;
      end
    end
  end

  fxn_cpl_pick #(
      .N(CFG.num_slot),
      .GROUP(16)
  ) u_slot_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(pending & ~slot_busy),
      .advance(pick_take),
      .grant_valid(pick_valid),
      .grant_index(pick_index)
  );

  // Launch: a retry of a parked completion goes before a new one
  logic  retry_valid;
  slot_t retry_slot;
  qid_t  retry_cq;
  logic  retry_take;
  logic  l1_valid;
  logic  l1_done;
  logic  l1_load;
  slot_t l1_slot;
  logic  l1_retry;

  assign l1_load = !l1_valid || l1_done;
  assign launch_fire = l1_load && (retry_valid || pick_valid);
  assign launch_slot = retry_valid ? retry_slot : slot_t'(pick_index);
  assign retry_take = launch_fire && retry_valid;
  assign pick_take = launch_fire && !retry_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
      l1_slot  <= '0;
      l1_retry <= 1'b0;
    end else if (l1_load) begin
      l1_valid <= launch_fire;
      l1_slot  <= launch_slot;
      l1_retry <= retry_valid;
    end
  end

  // Decide: discard, park behind earlier completions, or reserve a CQ entry
  logic [CFG.num_qp-1:0] parked;
  logic [2**CQ_AW-1:0] parked_wide;
  status_t l1_status;
  logic l1_discard;
  logic l1_park;
  logic l1_reserve;
  logic l1_release_ok;
  logic l1_park_ok;
  logic l1_reserve_ok;
  logic launch_append_ready;

  assign l1_status = (slot_err[SLOT_AW'(l1_slot)] && pend_info.status == STATUS_SUCCESS) ?
      STATUS_XFER_ERROR : pend_info.status;
  assign parked_wide = (2 ** CQ_AW)'(parked);
  assign cq_parked = (parked != '0);
  assign l1_discard = !ctrl_en;
  assign l1_park = ctrl_en && !l1_retry && parked_wide[CQ_AW'(slot_info.cqid)];
  assign l1_reserve = ctrl_en && !l1_park;

  // Reservation request and grants in flight
  logic req_valid;
  flight_t req_flight;
  logic flight_valid;
  flight_t flight_head;
  logic [$clog2(FLIGHT_DEPTH+1)-1:0] flight_count;
  logic unused_flight_ready;
  logic [$clog2(FLIGHT_DEPTH+1)-1:0] cqe_count;
  logic [CREDIT_W-1:0] outstanding;
  logic release_busy;
  logic discard_release;

  assign outstanding = CREDIT_W'(req_valid) + CREDIT_W'(flight_count) + CREDIT_W'(cqe_count);
  assign l1_release_ok = !release_busy && !discard_release;
  assign l1_park_ok = launch_append_ready;
  assign l1_reserve_ok = (!req_valid || cq_req_ready) && (outstanding < CREDIT_W'(FLIGHT_DEPTH));

  always_comb begin
    if (l1_discard) begin
      l1_done = l1_valid && l1_release_ok;
    end else if (l1_park) begin
      l1_done = l1_valid && l1_park_ok;
    end else begin
      l1_done = l1_valid && l1_reserve_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (l1_valid && l1_reserve && l1_done) begin
      req_valid <= 1'b1;
    end else if (cq_req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid && l1_reserve && l1_done) begin
      req_flight.slot <= l1_slot;
      req_flight.retry <= l1_retry;
      req_flight.status <= l1_status;
      req_flight.dw0 <= pend_info.dw0;
      req_flight.cid <= slot_info.cid;
      req_flight.sqid <= slot_info.sqid;
      req_flight.cqid <= slot_info.cqid;
      req_flight.tenant <= slot_info.tenant;
    end
  end

  assign cq_req_valid = req_valid;
  assign cq_req.cqid  = req_flight.cqid;
  assign cq_req.sqid  = req_flight.sqid;

  fxn_lib_fifo #(
      .T(flight_t),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cq_req_valid && cq_req_ready),
      .in_ready(unused_flight_ready),
      .in_data(req_flight),
      .out_valid(flight_valid),
      .out_ready(cq_gnt_valid),
      .out_data(flight_head),
      .count(flight_count)
  );

  // Grant: build the CQE, or park the completion when the CQ is full
  CQE_WR_T gnt_wr;
  cqe_item_t gnt_item;
  post_info_t gnt_post;
  logic gnt_write;
  logic gnt_append;
  logic retry_pop;
  logic retry_keep;

  always_comb begin
    gnt_wr.addr = cq_gnt.addr;
    gnt_wr.slot = flight_head.slot;
    gnt_wr.cqe = '0;
    gnt_wr.cqe[31:0] = flight_head.dw0;
    gnt_wr.cqe[79:64] = cq_gnt.sq_head;
    gnt_wr.cqe[95:80] = 16'(flight_head.sqid);
    gnt_wr.cqe[111:96] = flight_head.cid;
    gnt_wr.cqe[112] = cq_gnt.phase;
    gnt_wr.cqe[127:113] = flight_head.status;
    gnt_item.wr = gnt_wr;
    gnt_item.tenant = flight_head.tenant;
    gnt_item.sqid = flight_head.sqid;
    gnt_post.tenant = flight_head.tenant;
    gnt_post.sqid = flight_head.sqid;
    gnt_post.cqid = flight_head.cqid;
    gnt_post.vector = cq_gnt.vector;
    gnt_post.irq_en = cq_gnt.irq_en;
  end

  assign gnt_write = cq_gnt_valid && cq_gnt.ok;
  assign gnt_append = cq_gnt_valid && !cq_gnt.ok && !flight_head.retry;
  assign retry_keep = cq_gnt_valid && !cq_gnt.ok && flight_head.retry;

  // A retry leaves its list when written, or at once while the controller is disabled
  assign retry_pop = (gnt_write && flight_head.retry) ||
      (l1_valid && l1_retry && l1_discard && l1_done);

  fxn_cpl_park #(
      .NUM_SLOT(CFG.num_slot),
      .NUM_CQ  (CFG.num_qp)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .cq_full(cq_full),
      .parked(parked),
      .gnt_append_valid(gnt_append),
      .gnt_append_slot(flight_head.slot),
      .gnt_append_cq(flight_head.cqid),
      .launch_append_valid(l1_valid && l1_park),
      .launch_append_ready(launch_append_ready),
      .launch_append_slot(l1_slot),
      .launch_append_cq(slot_info.cqid),
      .retry_valid(retry_valid),
      .retry_slot(retry_slot),
      .retry_cq(retry_cq),
      .retry_take(retry_take),
      .retry_pop(retry_pop),
      .retry_keep(retry_keep)
  );

  logic unused_retry_cq;
  assign unused_retry_cq = ^retry_cq;

  // Keep what the CQE write response needs
  post_info_t post_info;
  logic rsp_take;

  assign rsp_take = wr_rsp_valid && wr_rsp.is_cqe;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(post_info_t))
  ) u_post_ram (
      .clk(clk),
      .write_en(gnt_write),
      .write_addr(SLOT_AW'(flight_head.slot)),
      .write_data(gnt_post),
      .read_en(rsp_take),
      .read_addr(SLOT_AW'(wr_rsp.slot)),
      .read_data(post_info)
  );

  // CQEs toward the host write port
  logic cqe_valid;
  logic cqe_pop;
  cqe_item_t cqe_head;
  logic unused_cqe_ready;
  logic cqe_out_valid;
  logic cqe_load;

  fxn_lib_fifo #(
      .T(cqe_item_t),
      .DEPTH(FLIGHT_DEPTH)
  ) u_cqe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gnt_write),
      .in_ready(unused_cqe_ready),
      .in_data(gnt_item),
      .out_valid(cqe_valid),
      .out_ready(cqe_pop),
      .out_data(cqe_head),
      .count(cqe_count)
  );

  // Drop CQEs not yet offered once the controller is disabled
  assign cqe_load = cqe_valid && ctrl_en && (!cqe_out_valid || cqe_wr_ready);
  assign discard_release = cqe_valid && !ctrl_en && !release_busy;
  assign cqe_pop = cqe_load || discard_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_out_valid <= 1'b0;
    end else if (cqe_load) begin
      cqe_out_valid <= 1'b1;
    end else if (cqe_wr_ready) begin
      cqe_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_load) begin
      cqe_wr <= cqe_head.wr;
    end
  end

  assign cqe_wr_valid = cqe_out_valid;

  // CQE write response
  logic  rsp_valid;
  logic  rsp_err;
  slot_t rsp_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_err   <= 1'b0;
      rsp_slot  <= '0;
    end else begin
      rsp_valid <= rsp_take;
      rsp_err   <= wr_rsp.err;
      rsp_slot  <= wr_rsp.slot;
    end
  end

  assign release_busy = rsp_valid;

  // Free the slot: CQE answered, CQE dropped, or completion discarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      slot_free <= '0;
      sq_done_valid <= 1'b0;
      sq_done_qid <= '0;
    end else begin
      slot_free_valid <= 1'b0;
      sq_done_valid   <= 1'b0;
      if (rsp_valid) begin
        slot_free_valid <= 1'b1;
        slot_free.slot <= rsp_slot;
        slot_free.tenant <= post_info.tenant;
        slot_free.sqid <= post_info.sqid;
        sq_done_valid <= 1'b1;
        sq_done_qid <= post_info.sqid;
      end else if (discard_release) begin
        slot_free_valid <= 1'b1;
        slot_free.slot <= cqe_head.wr.slot;
        slot_free.tenant <= cqe_head.tenant;
        slot_free.sqid <= cqe_head.sqid;
        sq_done_valid <= 1'b1;
        sq_done_qid <= cqe_head.sqid;
      end else if (l1_valid && l1_discard && l1_done) begin
        slot_free_valid <= 1'b1;
        slot_free.slot <= l1_slot;
        slot_free.tenant <= slot_info.tenant;
        slot_free.sqid <= slot_info.sqid;
        sq_done_valid <= 1'b1;
        sq_done_qid <= slot_info.sqid;
      end
    end
  end

  // Interrupts
  logic post_valid;
  logic msix_error_valid;
  logic msix_error_ready;
  vec_t msix_error_vector;

  assign post_valid = rsp_valid && !rsp_err && post_info.irq_en;

  // Register the capability bits at the edge, because the PCIe controller drives them
  // from its own configuration logic late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_enable_q <= 1'b0;
      msix_function_mask_q <= 1'b1;
    end else begin
      msix_enable_q <= msix_enable;
      msix_function_mask_q <= msix_function_mask;
    end
  end

  // Register the vector masks and the tick period at the edge, because each of them fans
  // out to every vector's coalescing state and the message pick. A zero period in the
  // first cycle after reset only restarts the idle prescaler, since no vector is armed yet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_mask_q <= '1;
      coal_tick_q <= '0;
    end else begin
      msix_mask_q <= msix_mask;
      coal_tick_q <= io_cfg.coal_tick;
    end
  end

  fxn_cpl_msix #(
      .NUM_VEC(CFG.num_qp)
  ) u_msix (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .vec_cfg(vec_cfg),
      .coal_tick(coal_tick_q),
      .post_valid(post_valid),
      .post_vector(post_info.vector),
      .msix_enable(msix_enable_q),
      .msix_function_mask(msix_function_mask_q),
      .msix_mask(msix_mask_q),
      .msix_rd_valid(msix_rd_valid),
      .msix_rd_vector(msix_rd_vector),
      .msix_rd_entry(msix_rd_entry),
      .msix_pending(msix_pending),
      .msix_awvalid(msix_awvalid),
      .msix_awready(msix_awready),
      .msix_awaddr(msix_awaddr),
      .msix_wvalid(msix_wvalid),
      .msix_wready(msix_wready),
      .msix_wdata(msix_wdata),
      .msix_wstrb(msix_wstrb),
      .msix_bvalid(msix_bvalid),
      .msix_bready(msix_bready),
      .msix_bresp(msix_bresp),
      .error_valid(msix_error_valid),
      .error_ready(msix_error_ready),
      .error_vector(msix_error_vector),
      .idle(msix_idle)
  );

  // Firmware events; a CQ write error that finds the queue full is dropped
  logic cq_error;
  logic event_push;
  logic event_space;
  EVENT_T event_in;
  logic [$clog2(EVENT_DEPTH+1)-1:0] unused_event_count;

  assign cq_error = rsp_valid && rsp_err;
  assign msix_error_ready = event_space && !cq_error;
  assign event_push = cq_error || msix_error_valid;

  always_comb begin
    event_in = '0;
    if (cq_error) begin
      event_in.code = EVT_CQ_WRITE_ERROR;
      event_in.arg  = EVT_ARG_W'(post_info.cqid);
    end else begin
      event_in.code = EVT_MSIX_WRITE_ERROR;
      event_in.arg  = EVT_ARG_W'(msix_error_vector);
    end
  end

  fxn_lib_fifo #(
      .T(EVENT_T),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(event_space),
      .in_data(event_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(unused_event_count)
  );

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) cq_req_valid && !cq_req_ready |=> cq_req_valid && $stable(
      cq_req
  ))
  else $error("fxn_cpl: cq_req changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) cqe_wr_valid && !cqe_wr_ready |=> cqe_wr_valid && $stable(
      cqe_wr
  ))
  else $error("fxn_cpl: cqe_wr changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_grant))
  else $error("fxn_cpl: two sources taken at once");

  // Grants arrive in request order for reservations in flight
  assert property (@(posedge clk) disable iff (!rst_n)
                   cq_gnt_valid |-> flight_valid && cq_gnt.cqid == flight_head.cqid)
  else $error("fxn_cpl: grant without a matching reservation");
  assert property (@(posedge clk) disable iff (!rst_n) gnt_write |-> unused_cqe_ready)
  else $error("fxn_cpl: CQE queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
                   cq_req_valid && cq_req_ready |-> unused_flight_ready)
  else $error("fxn_cpl: reservation queue overflow");

  // One completion per slot at a time
  assert property (@(posedge clk) disable iff (!rst_n)
                   source_valid |-> !pending[SLOT_AW'(accepted.slot)])
  else $error("fxn_cpl: second completion for a slot");

  // Follow each slot from its accepted completion to its free, so it is freed exactly once
  logic [CFG.num_slot-1:0] completing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completing <= '0;
    end else begin
      if (slot_free_valid) begin
        completing[SLOT_AW'(slot_free.slot)] <= 1'b0;
      end
      if (source_valid) begin
        completing[SLOT_AW'(accepted.slot)] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   source_valid |-> !completing[SLOT_AW'(accepted.slot)])
  else $error("fxn_cpl: completion for slot %0d before its last one was freed", accepted.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_free_valid |-> completing[SLOT_AW'(slot_free.slot)])
  else $error("fxn_cpl: slot %0d freed without a completion", slot_free.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_wr_valid |-> completing[SLOT_AW'(cqe_wr.slot)])
  else $error("fxn_cpl: CQE written for slot %0d, which has no completion", cqe_wr.slot);
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> !slot_busy[pick_index])
  else $error("fxn_cpl: completion launched with data writes outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) retry_valid |-> parked_wide[CQ_AW'(retry_cq)])
  else $error("fxn_cpl: retry of an empty CQ list");

  // Note what each completion has met: its CQE written, the CQE answered, the controller off
  logic [CFG.num_slot-1:0] cqe_written;
  logic [CFG.num_slot-1:0] cqe_answered;
  logic [CFG.num_slot-1:0] seen_disabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_written <= '0;
      cqe_answered <= '0;
      seen_disabled <= '0;
    end else begin
      if (!ctrl_en) begin
        seen_disabled <= seen_disabled | completing;
      end
      if (cqe_wr_valid && cqe_wr_ready) begin
        cqe_written[SLOT_AW'(cqe_wr.slot)] <= 1'b1;
      end
      if (rsp_valid) begin
        cqe_answered[SLOT_AW'(rsp_slot)] <= 1'b1;
      end
      if (source_valid) begin
        cqe_written[SLOT_AW'(accepted.slot)] <= 1'b0;
        cqe_answered[SLOT_AW'(accepted.slot)] <= 1'b0;
        seen_disabled[SLOT_AW'(accepted.slot)] <= !ctrl_en;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_wr_valid && cqe_wr_ready |-> !cqe_written[SLOT_AW'(cqe_wr.slot)])
  else $error("fxn_cpl: second CQE for slot %0d", cqe_wr.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_free_valid |-> cqe_answered[SLOT_AW'(slot_free.slot)]
                   || seen_disabled[SLOT_AW'(slot_free.slot)])
  else $error("fxn_cpl: slot %0d freed without its CQE while the controller was enabled", slot_free.slot);

  // Number the granted entries, which must leave the CQE queue in grant order with their own
  // entry address and phase
  logic [31:0] granted_count;
  logic [31:0] left_count;
  logic [31:0] grant_number[CFG.num_slot];
  addr_t grant_addr[CFG.num_slot];
  logic [CFG.num_slot-1:0] grant_phase;
  logic [SLOT_AW-1:0] head_index;
  logic [SLOT_AW-1:0] out_index;

  assign head_index = SLOT_AW'(cqe_head.wr.slot);
  assign out_index = SLOT_AW'(cqe_wr.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_count <= '0;
      left_count <= '0;
    end else begin
      if (gnt_write) begin
        granted_count <= granted_count + 1'b1;
      end
      if (cqe_pop) begin
        left_count <= left_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gnt_write) begin
      grant_number[SLOT_AW'(flight_head.slot)] <= granted_count;
      grant_addr[SLOT_AW'(flight_head.slot)] <= cq_gnt.addr;
      grant_phase[SLOT_AW'(flight_head.slot)] <= cq_gnt.phase;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_pop |-> grant_number[head_index] == left_count
                   && cqe_head.wr.addr == grant_addr[head_index]
                   && cqe_head.wr.cqe[112] == grant_phase[head_index])
  else $error("fxn_cpl: CQE of slot %0d leaves out of grant order", cqe_head.wr.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_wr_valid |-> cqe_wr.addr == grant_addr[out_index]
                   && cqe_wr.cqe[112] == grant_phase[out_index])
  else $error("fxn_cpl: CQE of slot %0d written outside its granted entry", cqe_wr.slot);

  // Hold every accepted completion in exactly one stage: count the stages against the
  // completions accepted and not yet freed. A parked completion out on its retry is in its
  // list and in the retry's stage, so the retry in flight is taken off once.
  logic [SLOT_AW:0] in_unit;
  logic [SLOT_AW:0] parked_total;
  logic [SLOT_AW:0] cqe_unanswered;
  logic [SLOT_AW+3:0] in_stages;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_unit <= '0;
      parked_total <= '0;
      cqe_unanswered <= '0;
    end else begin
      in_unit <= in_unit + (SLOT_AW + 1)'(source_valid) - (SLOT_AW + 1)'(slot_free_valid);
      parked_total <= parked_total + (SLOT_AW + 1)'(u_park.append_valid)
          - (SLOT_AW + 1)'(u_park.pop_finish);
      cqe_unanswered <= cqe_unanswered + (SLOT_AW + 1)'(cqe_wr_valid && cqe_wr_ready)
          - (SLOT_AW + 1)'(rsp_take);
    end
  end

  assign in_stages = (SLOT_AW + 4)'($countones(pending)) + (SLOT_AW + 4)'(l1_valid)
      + (SLOT_AW + 4)'(req_valid) + (SLOT_AW + 4)'(flight_count) + (SLOT_AW + 4)'(cqe_count)
      + (SLOT_AW + 4)'(cqe_out_valid) + (SLOT_AW + 4)'(cqe_unanswered) + (SLOT_AW + 4)'(rsp_valid)
      + (SLOT_AW + 4)'(slot_free_valid) + (SLOT_AW + 4)'(parked_total)
      - (SLOT_AW + 4)'(u_park.retry_busy);

  assert property (@(posedge clk) disable iff (!rst_n) in_stages == (SLOT_AW + 4)'(in_unit))
  else $error("fxn_cpl: %0d completions in the stages against %0d accepted and not freed",
              in_stages, in_unit);
  assert property (@(posedge clk) disable iff (!rst_n) (parked_total == '0) == (parked == '0))
  else $error("fxn_cpl: parked lists disagree with their count");
`endif

endmodule
