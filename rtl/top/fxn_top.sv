// Flaxen-NVMe top level

module fxn_top
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // AXI4-Lite slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [LITE_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  LITE_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    // Host AXI4 master
    output logic [     AXI_ID_W-1:0] m_axi_awid,
    output logic [       ADDR_W-1:0] m_axi_awaddr,
    output logic [    AXI_LEN_W-1:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [      HDATA_W-1:0] m_axi_wdata,
    output logic [      HSTRB_W-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [     AXI_ID_W-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [     AXI_ID_W-1:0] m_axi_arid,
    output logic [       ADDR_W-1:0] m_axi_araddr,
    output logic [    AXI_LEN_W-1:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [     AXI_ID_W-1:0] m_axi_rid,
    input  logic [      HDATA_W-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    // MSI-X write master
    output logic                     msix_awvalid,
    input  logic                     msix_awready,
    output logic [       ADDR_W-1:0] msix_awaddr,
    output logic                     msix_wvalid,
    input  logic                     msix_wready,
    output logic [  MSIX_DATA_W-1:0] msix_wdata,
    output logic [MSIX_DATA_W/8-1:0] msix_wstrb,
    input  logic                     msix_bvalid,
    output logic                     msix_bready,
    input  logic [              1:0] msix_bresp,
    input  logic                     msix_enable,
    input  logic                     msix_function_mask,
    // Media request and response
    output logic                     med_req_valid,
    input  logic                     med_req_ready,
    output logic [        TAG_W-1:0] med_req_tag,
    output logic [              3:0] med_req_op,
    output logic [         NS_W-1:0] med_req_ns,
    output logic [        LBA_W-1:0] med_req_slba,
    output logic [        NLB_W-1:0] med_req_nlb,
    output logic                     med_req_fua,
    output logic                     med_req_lr,
    output logic                     med_req_deac,
    input  logic                     med_rsp_valid,
    output logic                     med_rsp_ready,
    input  logic [        TAG_W-1:0] med_rsp_tag,
    input  logic [              3:0] med_rsp_status,
    // Media write stream
    output logic                     med_wr_tvalid,
    input  logic                     med_wr_tready,
    output logic [      HDATA_W-1:0] med_wr_tdata,
    output logic [       META_W-1:0] med_wr_tmeta,
    output logic [        TAG_W-1:0] med_wr_tid,
    output logic                     med_wr_tlast,
    output logic                     med_wr_tuser_abort,
    // Media read stream
    input  logic                     med_rd_tvalid,
    output logic                     med_rd_tready,
    input  logic [      HDATA_W-1:0] med_rd_tdata,
    input  logic [       META_W-1:0] med_rd_tmeta,
    input  logic [        TAG_W-1:0] med_rd_tid,
    input  logic                     med_rd_tlast,
    input  logic [        NLB_W-1:0] med_rd_tuser_blk,
    input  logic                     med_rd_tuser_dealloc,
    input  logic                     med_rd_tuser_uncorr,
    // Media drain
    output logic                     med_drain_req,
    input  logic                     med_drain_ack,
    // Firmware interrupt
    output logic                     fw_irq
);

  logic sync_rst_n;
  logic media_drain_busy;

  // Configuration
  ns_cfg_t ns_cfg[CFG.num_ns];
  tenant_cfg_t tenant_cfg[CFG.num_tenant];
  arb_cfg_t arb_cfg;
  io_cfg_t io_cfg;
  vec_cfg_t vec_cfg[CFG.num_qp];

  // Controller state
  logic ctrl_en;
  logic ctrl_stop;
  logic ctrl_clear;
  logic ctrl_clear_done;
  logic ctrl_idle;
  logic fetch_idle;
  logic msix_idle;
  logic cq_parked;
  logic [CFG.num_qp-1:0] rate_abort;

  // Register block to queue context
  logic db_valid;
  logic db_ready;
  doorbell_t db;
  logic qcmd_valid;
  logic qcmd_ready;
  qcmd_t qcmd;
  logic qcmd_rsp_valid;
  qcmd_rsp_t qcmd_rsp;

  // Queue state
  logic [CFG.num_qp-1:0] sq_ready;
  tenant_t sq_tenant[CFG.num_qp];
  prio_e sq_prio[CFG.num_qp];
  logic [CFG.num_qp-1:0] sq_deleting;
  logic [CFG.num_qp-1:0] cq_full;
  logic [CFG.num_qp-1:0] fused_held;

  // Fetch grants
  logic fetch_req_valid;
  logic fetch_req_ready;
  fetch_req_t fetch_req;
  logic fetch_gnt_valid;
  fetch_gnt_t fetch_gnt;
  logic sq_stop_valid;
  qid_t sq_stop_qid;
  logic [BURST_W-1:0] sq_stop_count;
  logic sq_head_valid;
  qid_t sq_head_qid;
  qidx_t sq_head_index;

  // Host read clients
  logic fetch_ar_valid;
  logic fetch_ar_ready;
  axi_ar_t fetch_ar;
  logic fetch_r_valid;
  logic fetch_r_ready;
  axi_r_t fetch_r;
  logic walk_ar_valid;
  logic walk_ar_ready;
  axi_ar_t walk_ar;
  logic walk_r_valid;
  logic walk_r_ready;
  axi_r_t walk_r;
  logic hrd_valid;
  logic hrd_ready;
  hrd_req_t hrd;
  logic hrd_beat_valid;
  logic hrd_beat_ready;
  hrd_beat_t hrd_beat;

  // Host write clients
  logic hwr_valid;
  logic hwr_ready;
  hwr_req_t hwr;
  logic hwr_beat_valid;
  logic hwr_beat_ready;
  hwr_beat_t hwr_beat;
  logic cqe_wr_valid;
  logic cqe_wr_ready;
  cqe_wr_t cqe_wr;
  logic wr_issue_valid;
  slot_t wr_issue_slot;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;

  // Admin data moves
  logic mbx_rd_valid;
  logic mbx_rd_ready;
  hrd_req_t mbx_rd;
  logic mbx_rd_beat_valid;
  logic mbx_rd_beat_ready;
  hrd_beat_t mbx_rd_beat;
  logic mbx_wr_valid;
  logic mbx_wr_ready;
  hwr_req_t mbx_wr;
  logic mbx_wr_beat_valid;
  logic mbx_wr_beat_ready;
  hwr_beat_t mbx_wr_beat;
  logic mbx_wr_rsp_valid;
  logic mbx_wr_rsp_err;

  // Fetched entries and decode outputs
  logic sqe_valid;
  logic sqe_ready;
  sqe_t sqe;
  logic ctx_valid;
  cmd_ctx_t ctx;
  logic dec_cpl_valid;
  logic dec_cpl_ready;
  cpl_req_t dec_cpl;
  logic admin_valid;
  logic admin_ready;
  admin_cmd_t admin;
  logic adm_req_valid;
  logic adm_req_ready;
  adm_req_t adm_req;

  // Admission and tracker
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  adm_cmd_t adm_cmd;
  logic win_release_valid;
  bytes_t win_release_bytes;
  logic piece_req_valid;
  piece_req_t piece_req;
  logic piece_gnt_valid;
  logic piece_gnt_ready;
  ns_t piece_gnt_ns;
  logic piece_gnt_free;
  logic [CFG.num_ns-1:0] free_ns;
  logic trk_cpl_valid;
  logic barrier_clear_valid;
  ns_t barrier_clear_ns;
  logic barrier_lower_valid;
  ns_t barrier_lower_ns;
  logic trk_cpl_ready;
  cpl_req_t trk_cpl;
  logic adm_cpl_valid;
  logic adm_cpl_ready;
  cpl_req_t adm_cpl;

  // Pieces and media
  logic piece_valid;
  logic piece_ready;
  logic credit_valid;
  piece_credit_t credit;
  logic credit_room;
  logic [CFG.num_tenant-1:0] tenant_hold;
  piece_t piece;
  logic dmov_evt_valid;
  logic dmov_evt_ready;
  piece_evt_t dmov_evt;
  logic med_cmd_valid;
  logic med_cmd_ready;
  med_cmd_t med_cmd;
  logic media_evt_valid;
  logic media_evt_ready;
  piece_evt_t media_evt;
  logic trk_media_evt_valid;
  logic trk_media_evt_ready;
  piece_evt_t trk_media_evt;

  // Verify and barrier pieces
  logic space_valid;
  logic space_ready;
  piece_t space_piece;
  lock_acq_t space_acq;
  logic verify_acq_valid;
  logic verify_acq_ready;
  lock_acq_t verify_acq;
  logic space_cmd_valid;
  logic space_cmd_ready;
  med_cmd_t space_cmd;
  logic space_release_valid;
  ns_t space_release_ns;
  logic space_go_valid;
  ns_t space_go_ns;
  slot_t space_go_slot;
  logic space_go_ok;
  logic spare_want;
  logic spare_valid;
  tag_t spare_tag;
  logic spare_return_valid;
  logic spare_return_ready;
  tag_t spare_return_tag;
  logic wr_go_valid;
  logic wr_go_ready;
  tag_t wr_go_tag;
  logic mbeat_valid;
  logic mbeat_ready;
  med_beat_t mbeat;
  logic seg_req_valid;
  logic seg_req_ready;
  seg_req_t seg_req;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;

  // Completion side
  logic cq_req_valid;
  logic cq_req_ready;
  cq_req_t cq_req;
  logic cq_gnt_valid;
  cq_gnt_t cq_gnt;
  logic slot_free_valid;
  slot_free_t slot_free;
  logic sq_done_valid;
  qid_t sq_done_qid;
  logic [CFG.num_qp-1:0] msix_mask;
  logic msix_rd_valid;
  vec_t msix_rd_vector;
  msix_entry_t msix_rd_entry;
  logic [CFG.num_qp-1:0] msix_pending;

  // Firmware events
  logic qctx_evt_valid;
  logic qctx_evt_ready;
  event_t qctx_evt;
  logic fetch_evt_valid;
  logic fetch_evt_ready;
  event_t fetch_evt;
  logic cpl_evt_valid;
  logic cpl_evt_ready;
  event_t cpl_evt;

  media_op_e med_req_op_enum;
  media_status_e med_rsp_status_enum;

  assign med_req_op = med_req_op_enum;
  assign med_rsp_status_enum = media_status_e'(med_rsp_status);

  // Treat a controller reset or a shutdown as the deletion of every SQ at the rate limiter's
  // intake and in the tracker, so no command waits for tokens
  assign rate_abort = sq_deleting | {CFG.num_qp{ctrl_stop}};

  // Hold the stop sequence for MSI-X messages as well as commands
  assign ctrl_idle = fetch_idle && msix_idle;

  // Synchronize reset release
  fxn_lib_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(sync_rst_n)
  );

  fxn_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(sync_rst_n),
      .s_awvalid(s_axil_awvalid),
      .s_awready(s_axil_awready),
      .s_awaddr(s_axil_awaddr),
      .s_awprot(s_axil_awprot),
      .s_wvalid(s_axil_wvalid),
      .s_wready(s_axil_wready),
      .s_wdata(s_axil_wdata),
      .s_wstrb(s_axil_wstrb),
      .s_bvalid(s_axil_bvalid),
      .s_bready(s_axil_bready),
      .s_bresp(s_axil_bresp),
      .s_arvalid(s_axil_arvalid),
      .s_arready(s_axil_arready),
      .s_araddr(s_axil_araddr),
      .s_arprot(s_axil_arprot),
      .s_rvalid(s_axil_rvalid),
      .s_rready(s_axil_rready),
      .s_rdata(s_axil_rdata),
      .s_rresp(s_axil_rresp),
      .db_valid(db_valid),
      .db_ready(db_ready),
      .db(db),
      .qcmd_valid(qcmd_valid),
      .qcmd_ready(qcmd_ready),
      .qcmd(qcmd),
      .qcmd_rsp_valid(qcmd_rsp_valid),
      .qcmd_rsp(qcmd_rsp),
      .ctrl_en(ctrl_en),
      .ctrl_stop(ctrl_stop),
      .progress_hold(cq_parked || med_drain_req),
      .ctrl_clear(ctrl_clear),
      .ctrl_clear_done(ctrl_clear_done),
      .ctrl_idle(ctrl_idle),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .arb_cfg(arb_cfg),
      .io_cfg(io_cfg),
      .vec_cfg(vec_cfg),
      .msix_mask(msix_mask),
      .msix_rd_valid(msix_rd_valid),
      .msix_rd_vector(msix_rd_vector),
      .msix_rd_entry(msix_rd_entry),
      .msix_pending(msix_pending),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .admin_cpl_valid(adm_cpl_valid),
      .admin_cpl_ready(adm_cpl_ready),
      .admin_cpl(adm_cpl),
      .mbx_rd_valid(mbx_rd_valid),
      .mbx_rd_ready(mbx_rd_ready),
      .mbx_rd(mbx_rd),
      .mbx_rd_beat_valid(mbx_rd_beat_valid),
      .mbx_rd_beat_ready(mbx_rd_beat_ready),
      .mbx_rd_beat(mbx_rd_beat),
      .mbx_wr_valid(mbx_wr_valid),
      .mbx_wr_ready(mbx_wr_ready),
      .mbx_wr(mbx_wr),
      .mbx_wr_beat_valid(mbx_wr_beat_valid),
      .mbx_wr_beat_ready(mbx_wr_beat_ready),
      .mbx_wr_beat(mbx_wr_beat),
      .mbx_wr_rsp_valid(mbx_wr_rsp_valid),
      .mbx_wr_rsp_err(mbx_wr_rsp_err),
      .qctx_evt_valid(qctx_evt_valid),
      .qctx_evt_ready(qctx_evt_ready),
      .qctx_evt(qctx_evt),
      .fetch_evt_valid(fetch_evt_valid),
      .fetch_evt_ready(fetch_evt_ready),
      .fetch_evt(fetch_evt),
      .cpl_evt_valid(cpl_evt_valid),
      .cpl_evt_ready(cpl_evt_ready),
      .cpl_evt(cpl_evt),
      .fw_irq(fw_irq)
  );

  fxn_qctx #(
      .CFG(CFG)
  ) u_qctx (
      .clk(clk),
      .rst_n(sync_rst_n),
      .db_valid(db_valid),
      .db_ready(db_ready),
      .db(db),
      .qcmd_valid(qcmd_valid),
      .qcmd_ready(qcmd_ready),
      .qcmd(qcmd),
      .qcmd_rsp_valid(qcmd_rsp_valid),
      .qcmd_rsp(qcmd_rsp),
      .ctrl_en(ctrl_en),
      .ctrl_clear(ctrl_clear),
      .ctrl_clear_done(ctrl_clear_done),
      .sq_ready(sq_ready),
      .sq_tenant(sq_tenant),
      .sq_prio(sq_prio),
      .sq_deleting(sq_deleting),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req(fetch_req),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .sq_stop_valid(sq_stop_valid),
      .sq_stop_qid(sq_stop_qid),
      .sq_stop_count(sq_stop_count),
      .sq_head_valid(sq_head_valid),
      .sq_head_qid(sq_head_qid),
      .sq_head_index(sq_head_index),
      .cq_req_valid(cq_req_valid),
      .cq_req_ready(cq_req_ready),
      .cq_req(cq_req),
      .cq_gnt_valid(cq_gnt_valid),
      .cq_gnt(cq_gnt),
      .cq_full(cq_full),
      .sq_done_valid(sq_done_valid),
      .sq_done_qid(sq_done_qid),
      .evt_valid(qctx_evt_valid),
      .evt_ready(qctx_evt_ready),
      .evt(qctx_evt)
  );

  fxn_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ctrl_en(ctrl_en),
      .arb_cfg(arb_cfg),
      .tenant_cfg(tenant_cfg),
      .sq_ready(sq_ready),
      .sq_tenant(sq_tenant),
      .sq_prio(sq_prio),
      .fused_held(fused_held),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req(fetch_req),
      .fetch_gnt_valid(fetch_gnt_valid),
      .fetch_gnt(fetch_gnt),
      .sq_stop_valid(sq_stop_valid),
      .sq_stop_qid(sq_stop_qid),
      .sq_stop_count(sq_stop_count),
      .ar_valid(fetch_ar_valid),
      .ar_ready(fetch_ar_ready),
      .ar(fetch_ar),
      .r_valid(fetch_r_valid),
      .r_ready(fetch_r_ready),
      .r(fetch_r),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe),
      .head_valid(sq_head_valid),
      .head_qid(sq_head_qid),
      .head_index(sq_head_index),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .idle(fetch_idle),
      .evt_valid(fetch_evt_valid),
      .evt_ready(fetch_evt_ready),
      .evt(fetch_evt)
  );

  fxn_hif #(
      .CFG(CFG)
  ) u_hif (
      .clk(clk),
      .rst_n(sync_rst_n),
      .io_cfg(io_cfg),
      .tenant_cfg(tenant_cfg),
      .m_awid(m_axi_awid),
      .m_awaddr(m_axi_awaddr),
      .m_awlen(m_axi_awlen),
      .m_awsize(m_axi_awsize),
      .m_awburst(m_axi_awburst),
      .m_awvalid(m_axi_awvalid),
      .m_awready(m_axi_awready),
      .m_wdata(m_axi_wdata),
      .m_wstrb(m_axi_wstrb),
      .m_wlast(m_axi_wlast),
      .m_wvalid(m_axi_wvalid),
      .m_wready(m_axi_wready),
      .m_bid(m_axi_bid),
      .m_bresp(m_axi_bresp),
      .m_bvalid(m_axi_bvalid),
      .m_bready(m_axi_bready),
      .m_arid(m_axi_arid),
      .m_araddr(m_axi_araddr),
      .m_arlen(m_axi_arlen),
      .m_arsize(m_axi_arsize),
      .m_arburst(m_axi_arburst),
      .m_arvalid(m_axi_arvalid),
      .m_arready(m_axi_arready),
      .m_rid(m_axi_rid),
      .m_rdata(m_axi_rdata),
      .m_rresp(m_axi_rresp),
      .m_rlast(m_axi_rlast),
      .m_rvalid(m_axi_rvalid),
      .m_rready(m_axi_rready),
      .fetch_ar_valid(fetch_ar_valid),
      .fetch_ar_ready(fetch_ar_ready),
      .fetch_ar(fetch_ar),
      .fetch_r_valid(fetch_r_valid),
      .fetch_r_ready(fetch_r_ready),
      .fetch_r(fetch_r),
      .walk_ar_valid(walk_ar_valid),
      .walk_ar_ready(walk_ar_ready),
      .walk_ar(walk_ar),
      .walk_r_valid(walk_r_valid),
      .walk_r_ready(walk_r_ready),
      .walk_r(walk_r),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .mbx_rd_valid(mbx_rd_valid),
      .mbx_rd_ready(mbx_rd_ready),
      .mbx_rd(mbx_rd),
      .mbx_rd_beat_valid(mbx_rd_beat_valid),
      .mbx_rd_beat_ready(mbx_rd_beat_ready),
      .mbx_rd_beat(mbx_rd_beat),
      .mbx_wr_valid(mbx_wr_valid),
      .mbx_wr_ready(mbx_wr_ready),
      .mbx_wr(mbx_wr),
      .mbx_wr_beat_valid(mbx_wr_beat_valid),
      .mbx_wr_beat_ready(mbx_wr_beat_ready),
      .mbx_wr_beat(mbx_wr_beat),
      .mbx_wr_rsp_valid(mbx_wr_rsp_valid),
      .mbx_wr_rsp_err(mbx_wr_rsp_err),
      .cqe_wr_valid(cqe_wr_valid),
      .cqe_wr_ready(cqe_wr_ready),
      .cqe_wr(cqe_wr),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot(wr_issue_slot),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp(wr_rsp)
  );

  fxn_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ctrl_en(ctrl_en),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(sq_deleting),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe(sqe),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .cpl_valid(dec_cpl_valid),
      .cpl_ready(dec_cpl_ready),
      .cpl(dec_cpl),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .adm_valid(adm_req_valid),
      .adm_ready(adm_req_ready),
      .adm(adm_req),
      .fused_held(fused_held)
  );

  fxn_rate #(
      .CFG(CFG)
  ) u_rate (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .io_cfg(io_cfg),
      .sq_deleting(rate_abort),
      .tenant_hold(tenant_hold),
      .free_ns(free_ns),
      .adm_req_valid(adm_req_valid),
      .adm_req_ready(adm_req_ready),
      .adm_req(adm_req),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .piece_gnt_free(piece_gnt_free),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes)
  );

  // Copy engine links to the tracker, the data mover and the media port
  logic copy_go_valid;
  copy_go_t copy_go;
  logic copy_step_valid;
  logic copy_step_ready;
  copy_step_t copy_step;
  logic copy_note_valid;
  logic copy_note_ready;
  copy_note_t copy_note;
  logic copy_acq_valid;
  logic copy_acq_ready;
  lock_acq_t copy_acq;
  logic copy_rel_valid;
  logic copy_rel_ready;
  lock_rel_t copy_rel;
  logic copy_cmd_valid;
  logic copy_cmd_ready;
  med_cmd_t copy_cmd;
  logic copy_piece_valid;
  copy_piece_t copy_piece;
  logic copy_piece_room;
  logic copy_stage_valid;
  logic copy_stage_ready;
  copy_stage_t copy_stage;
  logic copy_pi_valid;
  logic copy_pi_ready;
  pi_set_t copy_pi;

  fxn_track #(
      .CFG(CFG)
  ) u_track (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .sq_deleting(rate_abort),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .piece_gnt_free(piece_gnt_free),
      .free_ns(free_ns),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .dmov_evt_valid(dmov_evt_valid),
      .dmov_evt_ready(dmov_evt_ready),
      .dmov_evt(dmov_evt),
      .space_valid(space_valid),
      .space_ready(space_ready),
      .space_piece(space_piece),
      .space_acq(space_acq),
      .verify_acq_valid(verify_acq_valid),
      .verify_acq_ready(verify_acq_ready),
      .verify_acq(verify_acq),
      .space_cmd_valid(space_cmd_valid),
      .space_cmd_ready(space_cmd_ready),
      .space_cmd(space_cmd),
      .space_release_valid(space_release_valid),
      .space_release_ns(space_release_ns),
      .space_go_valid(space_go_valid),
      .space_go_ns(space_go_ns),
      .space_go_slot(space_go_slot),
      .space_go_ok(space_go_ok),
      .spare_want(spare_want),
      .spare_valid(spare_valid),
      .spare_tag(spare_tag),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_tag(spare_return_tag),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd),
      .media_evt_valid(trk_media_evt_valid),
      .media_evt_ready(trk_media_evt_ready),
      .media_evt(trk_media_evt),
      .cpl_valid(trk_cpl_valid),
      .cpl_ready(trk_cpl_ready),
      .cpl(trk_cpl),
      .barrier_clear_valid(barrier_clear_valid),
      .barrier_clear_ns(barrier_clear_ns),
      .barrier_lower_valid(barrier_lower_valid),
      .barrier_lower_ns(barrier_lower_ns),
      .copy_go_valid(copy_go_valid),
      .copy_go(copy_go),
      .copy_step_valid(copy_step_valid),
      .copy_step_ready(copy_step_ready),
      .copy_step(copy_step),
      .copy_note_valid(copy_note_valid),
      .copy_note_ready(copy_note_ready),
      .copy_note(copy_note),
      .copy_acq_valid(copy_acq_valid),
      .copy_acq_ready(copy_acq_ready),
      .copy_acq(copy_acq),
      .copy_rel_valid(copy_rel_valid),
      .copy_rel_ready(copy_rel_ready),
      .copy_rel(copy_rel),
      .copy_cmd_valid(copy_cmd_valid),
      .copy_cmd_ready(copy_cmd_ready),
      .copy_cmd(copy_cmd)
  );

  // Host lists, from the data mover to the space engine and through it to the Copy engine
  logic list_landed_valid;
  logic list_landed_ready;
  list_landed_t list_landed;
  logic list_req_valid;
  logic list_req_ready;
  list_req_t list_req;
  logic list_data_valid;
  logic list_data_ready;
  logic [HDATA_W-1:0] list_data;
  logic copy_landed_valid;
  logic copy_landed_ready;
  list_landed_t copy_landed;
  logic copy_req_valid;
  logic copy_req_ready;
  list_req_t copy_req;
  logic copy_data_valid;
  logic copy_data_ready;
  logic [HDATA_W-1:0] copy_data;

  // Protection settings of each piece, from the data mover and the space engine to the media port
  logic dmov_pi_valid;
  tag_t dmov_pi_tag;
  pi_ctl_t dmov_pi_ctl;
  logic pi_set_valid;
  tag_t pi_set_tag;
  pi_ctl_t pi_set_ctl;
  logic verify_slot_request;

  fxn_cvs_space #(
      .CFG(CFG)
  ) u_space (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .sq_deleting(rate_abort),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .piece_valid(space_valid),
      .piece_ready(space_ready),
      .piece(space_piece),
      .piece_acq(space_acq),
      .verify_acq_valid(verify_acq_valid),
      .verify_acq_ready(verify_acq_ready),
      .verify_acq(verify_acq),
      .dmov_pi_valid(dmov_pi_valid),
      .dmov_pi_tag(dmov_pi_tag),
      .dmov_pi_ctl(dmov_pi_ctl),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .copy_pi_valid(copy_pi_valid),
      .copy_pi_ready(copy_pi_ready),
      .verify_slot_request(verify_slot_request),
      .barrier_clear_valid(barrier_clear_valid),
      .barrier_clear_ns(barrier_clear_ns),
      .barrier_lower_valid(barrier_lower_valid),
      .barrier_lower_ns(barrier_lower_ns),
      .cmd_valid(space_cmd_valid),
      .cmd_ready(space_cmd_ready),
      .cmd(space_cmd),
      .media_evt_valid(media_evt_valid),
      .media_evt_ready(media_evt_ready),
      .media_evt(media_evt),
      .evt_valid(trk_media_evt_valid),
      .evt_ready(trk_media_evt_ready),
      .evt(trk_media_evt),
      .release_valid(space_release_valid),
      .release_ns(space_release_ns),
      .go_valid(space_go_valid),
      .go_ns(space_go_ns),
      .go_slot(space_go_slot),
      .go_ok(space_go_ok),
      .spare_want(spare_want),
      .spare_valid(spare_valid),
      .spare_tag(spare_tag),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_tag(spare_return_tag),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(list_landed_ready),
      .list_landed(list_landed),
      .list_req_valid(list_req_valid),
      .list_req_ready(list_req_ready),
      .list_req(list_req),
      .list_data_valid(list_data_valid),
      .list_data_ready(list_data_ready),
      .list_data(list_data),
      .copy_landed_valid(copy_landed_valid),
      .copy_landed_ready(copy_landed_ready),
      .copy_landed(copy_landed),
      .copy_req_valid(copy_req_valid),
      .copy_req_ready(copy_req_ready),
      .copy_req(copy_req),
      .copy_data_valid(copy_data_valid),
      .copy_data_ready(copy_data_ready),
      .copy_data(copy_data)
  );

  fxn_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .ar_valid(walk_ar_valid),
      .ar_ready(walk_ar_ready),
      .ar(walk_ar),
      .r_valid(walk_r_valid),
      .r_ready(walk_r_ready),
      .r(walk_r)
  );

  // Protection settings of each piece, from the data mover and the space engine to the media port
  logic media_pi_valid;
  tag_t media_pi_tag;
  pi_ctl_t media_pi_ctl;
  pi_ctl_t media_pi_check_ctl;

  // Media outcome of Compare reads, from the media port to the data mover
  logic cmp_media_valid;
  logic cmp_media_ready;
  piece_evt_t cmp_media_evt;

  fxn_dmov #(
      .CFG(CFG)
  ) u_dmov (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .tenant_hold(tenant_hold),
      .evt_valid(dmov_evt_valid),
      .evt_ready(dmov_evt_ready),
      .evt(dmov_evt),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .wr_go_valid(wr_go_valid),
      .wr_go_ready(wr_go_ready),
      .wr_go_tag(wr_go_tag),
      .med_wr_tvalid(med_wr_tvalid),
      .med_wr_tready(med_wr_tready),
      .med_wr_tdata(med_wr_tdata),
      .med_wr_tmeta(med_wr_tmeta),
      .med_wr_tid(med_wr_tid),
      .med_wr_tlast(med_wr_tlast),
      .med_wr_tuser_abort(med_wr_tuser_abort),
      .pi_set_valid(dmov_pi_valid),
      .pi_set_tag(dmov_pi_tag),
      .pi_set_ctl(dmov_pi_ctl),
      .verify_slot_request(verify_slot_request),
      .cmp_media_valid(cmp_media_valid),
      .cmp_media_ready(cmp_media_ready),
      .cmp_media_evt(cmp_media_evt),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(list_landed_ready),
      .list_landed(list_landed),
      .list_req_valid(list_req_valid),
      .list_req_ready(list_req_ready),
      .list_req(list_req),
      .list_data_valid(list_data_valid),
      .list_data_ready(list_data_ready),
      .list_data(list_data),
      .copy_piece_valid(copy_piece_valid),
      .copy_piece(copy_piece),
      .copy_piece_room(copy_piece_room),
      .copy_stage_valid(copy_stage_valid),
      .copy_stage_ready(copy_stage_ready),
      .copy_stage(copy_stage)
  );

  // Copy engine
  fxn_cvs #(
      .CFG(CFG)
  ) u_cvs (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .list_landed_valid(copy_landed_valid),
      .list_landed_ready(copy_landed_ready),
      .list_landed(copy_landed),
      .list_req_valid(copy_req_valid),
      .list_req_ready(copy_req_ready),
      .list_req(copy_req),
      .list_data_valid(copy_data_valid),
      .list_data_ready(copy_data_ready),
      .list_data(copy_data),
      .piece_valid(copy_piece_valid),
      .piece(copy_piece),
      .piece_room(copy_piece_room),
      .stage_valid(copy_stage_valid),
      .stage_ready(copy_stage_ready),
      .stage(copy_stage),
      .pi_set_valid(copy_pi_valid),
      .pi_set_ready(copy_pi_ready),
      .pi_set(copy_pi),
      .go_valid(copy_go_valid),
      .go(copy_go),
      .acq_valid(copy_acq_valid),
      .acq_ready(copy_acq_ready),
      .acq(copy_acq),
      .rel_valid(copy_rel_valid),
      .rel_ready(copy_rel_ready),
      .rel(copy_rel),
      .cmd_valid(copy_cmd_valid),
      .cmd_ready(copy_cmd_ready),
      .cmd(copy_cmd),
      .note_valid(copy_note_valid),
      .note_ready(copy_note_ready),
      .note(copy_note),
      .step_valid(copy_step_valid),
      .step_ready(copy_step_ready),
      .step(copy_step),
      .done_valid(trk_cpl_valid && trk_cpl_ready),
      .done_slot(trk_cpl.slot)
  );

  // The Copy engine sets the checks of its source reads in cycles that the data mover and Verify
  // leave free, as the space engine grants them
  assign media_pi_valid = pi_set_valid || copy_pi_valid;
  assign media_pi_tag = pi_set_valid ? pi_set_tag : copy_pi.tag;
  assign media_pi_ctl = pi_set_valid ? pi_set_ctl : copy_pi.ctl;
  assign media_pi_check_ctl = pi_set_valid ? '0 : copy_pi.check_ctl;

  fxn_media #(
      .CFG(CFG)
  ) u_media (
      .clk(clk),
      .rst_n(sync_rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd),
      .evt_valid(media_evt_valid),
      .evt_ready(media_evt_ready),
      .evt(media_evt),
      .pi_set_valid(media_pi_valid),
      .pi_set_tag(media_pi_tag),
      .pi_set_ctl(media_pi_ctl),
      .pi_set_check_ctl(media_pi_check_ctl),
      .cmp_evt_valid(cmp_media_valid),
      .cmp_evt_ready(cmp_media_ready),
      .cmp_evt(cmp_media_evt),
      .wr_go_valid(wr_go_valid),
      .wr_go_ready(wr_go_ready),
      .wr_go_tag(wr_go_tag),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .med_req_valid(med_req_valid),
      .med_req_ready(med_req_ready),
      .med_req_tag(med_req_tag),
      .med_req_op(med_req_op_enum),
      .med_req_ns(med_req_ns),
      .med_req_slba(med_req_slba),
      .med_req_nlb(med_req_nlb),
      .med_req_fua(med_req_fua),
      .med_req_lr(med_req_lr),
      .med_req_deac(med_req_deac),
      .med_rsp_valid(med_rsp_valid),
      .med_rsp_ready(med_rsp_ready),
      .med_rsp_tag(med_rsp_tag),
      .med_rsp_status(med_rsp_status_enum),
      .med_rd_tvalid(med_rd_tvalid),
      .med_rd_tready(med_rd_tready),
      .med_rd_tdata(med_rd_tdata),
      .med_rd_tmeta(med_rd_tmeta),
      .med_rd_tid(med_rd_tid),
      .med_rd_tlast(med_rd_tlast),
      .med_rd_tuser_blk(med_rd_tuser_blk),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr),
      .med_drain_req(med_drain_req),
      .med_drain_ack(med_drain_ack),
      .drain_busy(media_drain_busy)
  );

  fxn_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk(clk),
      .rst_n(sync_rst_n),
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
      .msix_enable(msix_enable),
      .msix_function_mask(msix_function_mask),
      .msix_mask(msix_mask),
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
      .msix_idle(msix_idle),
      .cq_parked(cq_parked),
      .evt_valid(cpl_evt_valid),
      .evt_ready(cpl_evt_ready),
      .evt(cpl_evt)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!sync_rst_n) media_drain_busy |-> !med_wr_tvalid)
  else $error("fxn_top: media write stream active during the drain");
`endif

endmodule
