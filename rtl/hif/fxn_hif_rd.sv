// Host read channels

module fxn_hif_rd
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type AR_T = axi_ar_t,
    parameter type R_T = axi_r_t,
    parameter type HRD_REQ_T = hrd_req_t,
    parameter type HRD_BEAT_T = hrd_beat_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [         19:0] read_cap,
    input  tenant_cfg_t                 tenant_cfg    [CFG.num_tenant],
    // Host read address and data
    output logic        [ AXI_ID_W-1:0] m_arid,
    output addr_t                       m_araddr,
    output logic        [AXI_LEN_W-1:0] m_arlen,
    output logic        [          2:0] m_arsize,
    output logic        [          1:0] m_arburst,
    output logic                        m_arvalid,
    input  logic                        m_arready,
    input  logic        [ AXI_ID_W-1:0] m_rid,
    input  logic        [  HDATA_W-1:0] m_rdata,
    input  logic        [          1:0] m_rresp,
    input  logic                        m_rlast,
    input  logic                        m_rvalid,
    output logic                        m_rready,
    // Clients
    input  logic                        fetch_ar_valid,
    output logic                        fetch_ar_ready,
    input  AR_T                         fetch_ar,
    output logic                        fetch_r_valid,
    input  logic                        fetch_r_ready,
    output R_T                          fetch_r,
    input  logic                        walk_ar_valid,
    output logic                        walk_ar_ready,
    input  AR_T                         walk_ar,
    output logic                        walk_r_valid,
    input  logic                        walk_r_ready,
    output R_T                          walk_r,
    input  logic                        hrd_valid,
    output logic                        hrd_ready,
    input  HRD_REQ_T                    hrd,
    output logic                        hrd_beat_valid,
    input  logic                        hrd_beat_ready,
    output HRD_BEAT_T                   hrd_beat,
    input  logic                        mbx_rd_valid,
    output logic                        mbx_rd_ready,
    input  HRD_REQ_T                    mbx_rd,
    output logic                        mbx_beat_valid,
    input  logic                        mbx_beat_ready,
    output HRD_BEAT_T                   mbx_beat
);

  localparam int unsigned NT = CFG.num_tenant;
  localparam int unsigned TIDX_W = (NT > 1) ? $clog2(NT) : 1;
  localparam int unsigned NUM_ID = AXI_ID_DATA_NUM;
  localparam int unsigned IDX_W = $clog2(NUM_ID);
  localparam int unsigned ID_SPAN = 2 ** IDX_W;
  localparam int unsigned FLIGHT_W = 21;
  localparam int unsigned BURST_BYTES_W = 15;

  typedef logic [FLIGHT_W-1:0] flight_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
  } ar_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [HDATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  // Data read ID pool and byte caps
  logic [NUM_ID-1:0] id_busy;
  logic [NUM_ID-1:0] id_mbx;
  tenant_t id_tenant[NUM_ID];
  logic [CTAG_W-1:0] id_ctag[NUM_ID];
  logic [BURST_BYTES_W-1:0] id_bytes[NUM_ID];
  logic [AXI_LEN_W-1:0] id_beat[NUM_ID];

  // ID state padded to every index value, read as zero past the last data ID
  logic [ID_SPAN-1:0] id_busy_span;
  logic [ID_SPAN-1:0] id_mbx_span;
  tenant_t id_tenant_span[ID_SPAN];
  logic [CTAG_W-1:0] id_ctag_span[ID_SPAN];
  logic [BURST_BYTES_W-1:0] id_bytes_span[ID_SPAN];
  logic [AXI_LEN_W-1:0] id_beat_span[ID_SPAN];
  flight_t global_flight;
  flight_t tenant_flight[NT];

  // Data request stage
  logic data_valid;
  logic data_ready;
  HRD_REQ_T data_req;
  logic [TIDX_W-1:0] data_tenant;
  logic [BURST_BYTES_W-1:0] data_bytes;
  logic global_ok;
  logic tenant_ok;
  logic id_any;
  logic [IDX_W-1:0] id_pick;
  logic data_issue;

  // Mailbox request stage
  logic mbx_valid;
  logic mbx_ready;
  HRD_REQ_T mbx_req;
  logic [BURST_BYTES_W-1:0] mbx_bytes;
  logic mbx_global_ok;
  logic dmov_ok;
  logic mbx_ok;
  logic mbx_turn;
  logic pick_mbx;
  logic [BURST_BYTES_W-1:0] issue_bytes;

  // Read address mux
  logic ar_in_ready;
  logic ar_in_valid;
  ar_beat_t ar_in;
  logic ar_out_valid;
  ar_beat_t ar_out;

  // Read data routing
  logic r_in_ready;
  r_beat_t r_in;
  logic r_out_valid;
  logic r_out_ready;
  r_beat_t r_out;
  logic route_fetch;
  logic route_walk;
  logic route_data;
  logic route_mbx;
  logic [IDX_W-1:0] r_index;
  logic data_beat_fire;
  logic data_release;
  logic release_mbx;
  logic [TIDX_W-1:0] release_tenant;
  logic [BURST_BYTES_W-1:0] release_bytes;

  // Register data requests
  fxn_lib_skid #(
      .T(HRD_REQ_T)
  ) u_hrd_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hrd_valid),
      .in_ready(hrd_ready),
      .in_data(hrd),
      .out_valid(data_valid),
      .out_ready(data_ready),
      .out_data(data_req)
  );

  fxn_lib_skid #(
      .T(HRD_REQ_T)
  ) u_mbx_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mbx_rd_valid),
      .in_ready(mbx_rd_ready),
      .in_data(mbx_rd),
      .out_valid(mbx_valid),
      .out_ready(mbx_ready),
      .out_data(mbx_req)
  );

  // Leave the tenant of mailbox reads unused
  logic unused_mbx_tenant;
  assign unused_mbx_tenant = ^mbx_req.tenant;

  // Check caps and find a free ID
  // A request is let through whenever nothing is in flight, so a cap below one burst can't hang the port.
  // Mailbox reads count against the global cap only.
  always_comb begin
    data_tenant = data_req.tenant[TIDX_W-1:0];
    data_bytes = (BURST_BYTES_W'(data_req.len) + 1'b1) << 6;
    mbx_bytes = (BURST_BYTES_W'(mbx_req.len) + 1'b1) << 6;
    global_ok = (global_flight == '0) ||
        (global_flight + flight_t'(data_bytes) <= flight_t'(read_cap));
    mbx_global_ok = (global_flight == '0) ||
        (global_flight + flight_t'(mbx_bytes) <= flight_t'(read_cap));
    tenant_ok = (tenant_flight[data_tenant] == '0) ||
        (tenant_flight[data_tenant] + flight_t'(data_bytes) <=
         flight_t'(tenant_cfg[data_tenant].read_cap));
    dmov_ok = data_valid && global_ok && tenant_ok;
    mbx_ok = mbx_valid && mbx_global_ok;
    pick_mbx = mbx_ok && (!dmov_ok || mbx_turn);
    issue_bytes = pick_mbx ? mbx_bytes : data_bytes;
    id_any = !(&id_busy);
    id_pick = '0;
    for (int i = NUM_ID - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_pick = IDX_W'(i);
      end
    end
  end

  // Pick fetch, then walker, then data
  always_comb begin
    ar_in = '0;
    ar_in_valid = 1'b0;
    data_issue = 1'b0;
    if (fetch_ar_valid) begin
      ar_in_valid = 1'b1;
      ar_in.id = fetch_ar.id;
      ar_in.addr = fetch_ar.addr;
      ar_in.len = fetch_ar.len;
    end else if (walk_ar_valid) begin
      ar_in_valid = 1'b1;
      ar_in.id = walk_ar.id;
      ar_in.addr = walk_ar.addr;
      ar_in.len = walk_ar.len;
    end else if ((dmov_ok || mbx_ok) && id_any) begin
      ar_in_valid = 1'b1;
      data_issue = ar_in_ready;
      ar_in.id = AXI_ID_W'(AXI_ID_DATA_BASE) + AXI_ID_W'(id_pick);
      ar_in.addr = pick_mbx ? mbx_req.addr : data_req.addr;
      ar_in.len = pick_mbx ? mbx_req.len : data_req.len;
    end
  end

  assign fetch_ar_ready = ar_in_ready;
  assign walk_ar_ready = ar_in_ready && !fetch_ar_valid;
  assign data_ready = data_issue && !pick_mbx;
  assign mbx_ready = data_issue && pick_mbx;

  // Alternate data and mailbox reads when both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbx_turn <= 1'b0;
    end else if (data_issue) begin
      mbx_turn <= !pick_mbx;
    end
  end

  fxn_lib_skid #(
      .T(ar_beat_t)
  ) u_ar_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_in_valid),
      .in_ready(ar_in_ready),
      .in_data(ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_arready),
      .out_data(ar_out)
  );

  assign m_arvalid = ar_out_valid;
  assign m_arid = ar_out.id;
  assign m_araddr = ar_out.addr;
  assign m_arlen = ar_out.len;
  assign m_arsize = 3'd6;
  assign m_arburst = 2'b01;

  // Register read data
  assign r_in.id = m_rid;
  assign r_in.data = m_rdata;
  assign r_in.resp = m_rresp;
  assign r_in.last = m_rlast;
  assign m_rready = r_in_ready;

  fxn_lib_skid #(
      .T(r_beat_t)
  ) u_r_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_rvalid),
      .in_ready(r_in_ready),
      .in_data(r_in),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data(r_out)
  );

  // Pad the ID state
  // Read data carries the ID that the host returns, so an ID past the last data ID must read
  // as a defined value rather than past the end of the arrays.
  assign id_busy_span = ID_SPAN'(id_busy);
  assign id_mbx_span  = ID_SPAN'(id_mbx);

  for (genvar i = 0; i < ID_SPAN; i++) begin : g_id_span
    if (i < NUM_ID) begin : g_id
      assign id_tenant_span[i] = id_tenant[i];
      assign id_ctag_span[i]   = id_ctag[i];
      assign id_bytes_span[i]  = id_bytes[i];
      assign id_beat_span[i]   = id_beat[i];
    end else begin : g_pad
      assign id_tenant_span[i] = '0;
      assign id_ctag_span[i]   = '0;
      assign id_bytes_span[i]  = '0;
      assign id_beat_span[i]   = '0;
    end
  end

  // Route read data by ID
  always_comb begin
    route_fetch = r_out.id < AXI_ID_W'(AXI_ID_WALK_BASE);
    route_walk = !route_fetch && r_out.id < AXI_ID_W'(AXI_ID_DATA_BASE);
    route_data = !route_fetch && !route_walk;
    r_index = IDX_W'(r_out.id - AXI_ID_W'(AXI_ID_DATA_BASE));
    route_mbx = route_data && id_mbx_span[r_index];
    r_out_ready = route_fetch ? fetch_r_ready : route_walk ? walk_r_ready :
        route_mbx ? mbx_beat_ready : hrd_beat_ready;

    fetch_r_valid = r_out_valid && route_fetch;
    fetch_r = '0;
    fetch_r.id = r_out.id;
    fetch_r.data = r_out.data;
    fetch_r.resp = r_out.resp;
    fetch_r.last = r_out.last;

    walk_r_valid = r_out_valid && route_walk;
    walk_r = '0;
    walk_r.id = r_out.id;
    walk_r.data = r_out.data;
    walk_r.resp = r_out.resp;
    walk_r.last = r_out.last;

    hrd_beat_valid = r_out_valid && route_data && !route_mbx;
    hrd_beat = '0;
    hrd_beat.ctag = id_ctag_span[r_index];
    hrd_beat.beat = id_beat_span[r_index];
    hrd_beat.data = r_out.data;
    hrd_beat.resp = r_out.resp;
    hrd_beat.last = r_out.last;

    mbx_beat_valid = r_out_valid && route_mbx;
    mbx_beat = hrd_beat;

    data_beat_fire = (hrd_beat_valid && hrd_beat_ready) || (mbx_beat_valid && mbx_beat_ready);
    data_release = data_beat_fire && r_out.last;
    release_mbx = route_mbx;
    release_tenant = id_tenant_span[r_index][TIDX_W-1:0];
    release_bytes = id_bytes_span[r_index];
  end

  // Track data read IDs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= '0;
      id_mbx  <= '0;
      for (int i = 0; i < NUM_ID; i++) begin
        id_tenant[i] <= '0;
        id_ctag[i]   <= '0;
        id_bytes[i]  <= '0;
        id_beat[i]   <= '0;
      end
    end else begin
      if (data_beat_fire) begin
        id_beat[r_index] <= id_beat_span[r_index] + 1'b1;
      end
      if (data_release) begin
        id_busy[r_index] <= 1'b0;
      end
      if (data_issue) begin
        id_busy[id_pick]   <= 1'b1;
        id_mbx[id_pick]    <= pick_mbx;
        id_tenant[id_pick] <= data_req.tenant;
        id_ctag[id_pick]   <= pick_mbx ? mbx_req.ctag : data_req.ctag;
        id_bytes[id_pick]  <= issue_bytes;
        id_beat[id_pick]   <= '0;
      end
    end
  end

  // Count data-read bytes in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_flight <= '0;
      for (int t = 0; t < NT; t++) begin
        tenant_flight[t] <= '0;
      end
    end else begin
      global_flight <= global_flight + (data_issue ? flight_t'(issue_bytes) : '0) -
          (data_release ? flight_t'(release_bytes) : '0);
      for (int t = 0; t < NT; t++) begin
        tenant_flight[t] <= tenant_flight[t] +
            ((data_issue && !pick_mbx && data_tenant == TIDX_W'(t)) ? flight_t'(data_bytes) : '0) -
            ((data_release && !release_mbx && release_tenant == TIDX_W'(t)) ?
             flight_t'(release_bytes) : '0);
      end
    end
  end

`ifndef SYNTHESIS
  logic [63:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (m_rvalid && m_rready && m_rlast) begin
        outstanding[m_rid] <= 1'b0;
      end
      if (m_arvalid && m_arready) begin
        outstanding[m_arid] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid |-> m_arlen <= AXI_LEN_W'(63))
  else $error("fxn_hif_rd: read burst longer than 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid |->
                   7'(m_araddr[11:6]) + 7'(m_arlen) < 7'd64)
  else $error("fxn_hif_rd: read burst crosses 4 KiB");
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid && !m_arready |=>
                   m_arvalid && $stable(
      m_arid
  ) && $stable(
      m_araddr
  ) && $stable(
      m_arlen
  ))
  else $error("fxn_hif_rd: read address changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid && m_arready |->
                   !outstanding[m_arid])
  else $error("fxn_hif_rd: second read on an outstanding ID");
  assert property (@(posedge clk) disable iff (!rst_n) m_rvalid |-> outstanding[m_rid])
  else $error("fxn_hif_rd: read data on an ID with no outstanding read");
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid |-> hrd.len <= AXI_LEN_W'(63))
  else $error("fxn_hif_rd: data read request longer than 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) mbx_rd_valid |-> mbx_rd.len <= AXI_LEN_W'(63))
  else $error("fxn_hif_rd: mailbox read request longer than 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) mbx_rd_valid && !mbx_rd_ready |=>
                   mbx_rd_valid && $stable(
      mbx_rd
  ))
  else $error("fxn_hif_rd: mailbox read request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) hrd_beat_valid |-> 32'(r_index) < NUM_ID)
  else $error("fxn_hif_rd: data beat on an ID past the last data ID");
  assert property (@(posedge clk) disable iff (!rst_n) data_beat_fire |-> id_busy_span[r_index])
  else $error("fxn_hif_rd: data beat on a free ID");
  assert property (@(posedge clk) disable iff (!rst_n) data_release |->
                   global_flight >= flight_t'(release_bytes))
  else $error("fxn_hif_rd: byte count underflow");
`endif

endmodule
