// Host-in retire by tenant

module fxn_dmov_hin_retire
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag),
    localparam int unsigned RING_W = DMOV_SLOT_W,
    localparam int unsigned RING_N = 2 ** RING_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Segment taken into the slot at the ring head
    input  logic                           take_seg,
    input  logic       [       RING_W-1:0] take_slot,
    output logic                           take_slot_busy,
    input  tenant_t                        take_tenant,
    input  tag_t                           take_tag,
    input  status_t                        take_status,
    input  logic       [     VCHUNK_W-1:0] take_vbase,
    input  logic       [DMOV_NCHUNK_W-1:0] take_chunks,
    input  logic                           take_seg_err,
    input  logic                           take_final_seg,
    input  logic                           take_compare,
    input  logic                           take_list,
    // Landing state of every slot
    input  logic       [       RING_N-1:0] slot_landed,
    input  logic       [       RING_N-1:0] slot_resp_err,
    // Landed pieces
    output logic                           cmp_landed_en,
    output logic       [       TAG_AW-1:0] cmp_landed_tag,
    output status_t                        cmp_landed_status,
    input  logic                           list_landed_room,
    output logic                           list_landed_en,
    output logic       [       TAG_AW-1:0] list_landed_tag,
    output status_t                        list_landed_status,
    output logic                           evt_valid,
    input  logic                           evt_ready,
    output piece_evt_t                     evt,
    output logic                           free_valid,
    input  logic                           free_ready,
    output logic       [     VCHUNK_W-1:0] free_start,
    output logic       [DMOV_NCHUNK_W-1:0] free_count,
    output logic       [     TENANT_W-1:0] free_tenant
);

  localparam int unsigned NT = CFG.num_tenant;
  localparam int unsigned TIDX_W = (NT > 1) ? $clog2(NT) : 1;

  typedef struct packed {
    tag_t tag;
    piece_event_e kind;
    status_t status;
  } evt_entry_t;

  typedef struct packed {
    logic [VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } free_entry_t;

  // Fields of a slot read only as it retires
  typedef struct packed {
    status_t status;
    logic [VCHUNK_W-1:0] vbase;
    logic [DMOV_NCHUNK_W-1:0] chunks;
    tag_t tag;
    tenant_t tenant;
    logic seg_err;
    logic final_seg;
    logic compare;
    logic list;
  } retire_rec_t;

  retire_rec_t retire_write;
  retire_rec_t retire_rec;

  logic [RING_N-1:0] slot_busy;
  logic [RING_N-1:0] slot_done;
  logic [TIDX_W-1:0] take_index;

  // Retire lists by tenant
  logic [NT-1:0] retire_valid;
  logic [RING_W-1:0] retire_head[NT];
  logic [RING_W-1:0] retire_tail[NT];
  logic link_write_en;
  logic [RING_W-1:0] link_write_slot;
  logic [RING_W-1:0] link_read;
  logic late_link_valid;
  logic [RING_W-1:0] late_link;
  logic [RING_W-1:0] retire_next;
  logic [NT-1:0] head_done_q;
  logic [NT-1:0] retired_q;
  logic [NT-1:0] retire_request;
  logic [TIDX_W-1:0] pick_tenant;
  logic pick_any;
  logic pick;
  logic stage_valid;
  logic [TIDX_W-1:0] stage_tenant;
  logic [RING_W-1:0] stage_slot;
  logic [NT-1:0] retire_grant;
  logic [TIDX_W-1:0] retire_tenant;
  logic retire_room;
  logic [RING_W-1:0] retire_slot;
  logic retire_last;
  status_t piece_status[NT];

  logic retire;
  logic retire_final;
  status_t final_status;
  logic evt_in_ready;
  logic free_in_ready;
  evt_entry_t evt_in;
  evt_entry_t evt_out;
  free_entry_t free_in;
  free_entry_t free_out;
  logic [1:0] evt_count;
  logic [1:0] free_fifo_count;

  assign take_slot_busy = slot_busy[take_slot];
  assign take_index = take_tenant[TIDX_W-1:0];

  // Fill the slot's record
  assign retire_write.status = take_status;
  assign retire_write.vbase = take_vbase;
  assign retire_write.chunks = take_chunks;
  assign retire_write.tag = take_tag;
  assign retire_write.tenant = take_tenant;
  assign retire_write.seg_err = take_seg_err;
  assign retire_write.final_seg = take_final_seg;
  assign retire_write.compare = take_compare;
  assign retire_write.list = take_list;

  // Read the retire record as the slot enters the retire stage
  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH($bits(retire_rec_t))
  ) u_retire_rec (
      .clk(clk),
      .write_en(take_seg),
      .write_addr(take_slot),
      .write_data(retire_write),
      .read_en(pick),
      .read_addr(retire_head[pick_tenant]),
      .read_data(retire_rec)
  );

  // Retire slots by tenant and report landed pieces
  for (genvar slot = 0; slot < RING_N; slot++) begin : g_done
    assign slot_done[slot] = slot_busy[slot] && slot_landed[slot];
  end

  // Register each tenant's head state
  // A tenant sits out while its head waits in the retire stage and in the cycle after it
  // retires, because its done bit still describes the slot it just retired.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q <= '0;
      retired_q   <= '0;
    end else begin
      for (int t = 0; t < NT; t++) begin
        head_done_q[t] <= retire_valid[t] && slot_done[retire_head[t]];
        retired_q[t]   <= retire && retire_tenant == TIDX_W'(t);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      retire_request[t] = head_done_q[t] && !retired_q[t] && retire_valid[t] &&
          !(stage_valid && stage_tenant == TIDX_W'(t));
    end
  end

  fxn_lib_rr_arb #(
      .N(NT)
  ) u_retire_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(retire_request),
      .advance(pick),
      .grant(retire_grant),
      .grant_index(pick_tenant),
      .grant_valid(pick_any)
  );

  // Hold the picked head for a cycle, so the landing outputs start at a register
  assign pick = pick_any && (!stage_valid || retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_tenant <= '0;
      stage_slot   <= '0;
    end else if (pick) begin
      stage_valid  <= 1'b1;
      stage_tenant <= pick_tenant;
      stage_slot   <= retire_head[pick_tenant];
    end else if (retire) begin
      stage_valid <= 1'b0;
    end
  end

  // Retire the staged slot once a final slot has room for its event and free range
  assign retire_tenant = stage_tenant;
  assign retire_slot = stage_slot;
  assign retire_room = !retire_rec.final_seg ||
      (evt_in_ready && free_in_ready && (!retire_rec.list || list_landed_room));
  assign retire = stage_valid && retire_room;
  assign retire_last = retire_slot == retire_tail[retire_tenant];
  assign retire_final = retire && retire_rec.final_seg;

  always_comb begin
    final_status = piece_status[retire_tenant];
    if (piece_status[retire_tenant] == STATUS_SUCCESS) begin
      if (retire_rec.seg_err) begin
        final_status = retire_rec.status;
      end else if (slot_resp_err[retire_slot]) begin
        final_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
      end
    end
  end

  // Link each taken slot behind its tenant's last and unlink retired heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= '0;
      slot_busy <= '0;
      for (int t = 0; t < NT; t++) begin
        retire_head[t]  <= '0;
        retire_tail[t]  <= '0;
        piece_status[t] <= STATUS_SUCCESS;
      end
    end else begin
      if (retire) begin
        slot_busy[retire_slot] <= 1'b0;
        piece_status[retire_tenant] <= retire_final ? STATUS_SUCCESS : final_status;
      end
      if (take_seg) begin
        slot_busy[take_slot] <= 1'b1;
      end
      for (int t = 0; t < NT; t++) begin
        logic popped;
        logic pushed;
        popped = retire && retire_tenant == TIDX_W'(t);
        pushed = take_seg && take_index == TIDX_W'(t);
        if (popped && retire_last) begin
          retire_valid[t] <= pushed;
        end else if (pushed) begin
          retire_valid[t] <= 1'b1;
        end
        if (pushed && !(retire_valid[t] && !(popped && retire_last))) begin
          retire_head[t] <= take_slot;
        end else if (popped && !retire_last) begin
          retire_head[t] <= retire_next;
        end
        if (pushed) begin
          retire_tail[t] <= take_slot;
        end
      end
    end
  end

  // Keep the links in RAM, read with the retire record
  assign link_write_en = take_seg && retire_valid[take_index] &&
      !(retire && retire_last && retire_tenant == take_index);
  assign link_write_slot = retire_tail[take_index];

  fxn_lib_ram_1r1w #(
      .DEPTH(RING_N),
      .WIDTH(RING_W)
  ) u_retire_link (
      .clk(clk),
      .write_en(link_write_en),
      .write_addr(link_write_slot),
      .write_data(take_slot),
      .read_en(pick),
      .read_addr(retire_head[pick_tenant]),
      .read_data(link_read)
  );

  // Catch a link written to the staged slot at or after its read, since the slot was its
  // tenant's last when picked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_link_valid <= 1'b0;
      late_link <= '0;
    end else if (pick) begin
      late_link_valid <= link_write_en && (link_write_slot == retire_head[pick_tenant]);
      late_link <= take_slot;
    end else if (stage_valid && link_write_en && (link_write_slot == stage_slot)) begin
      late_link_valid <= 1'b1;
      late_link <= take_slot;
    end
  end

  assign retire_next = late_link_valid ? late_link : link_read;

  assign evt_in.tag = retire_rec.tag;
  assign evt_in.kind = PEV_WR_LANDED;
  assign evt_in.status = final_status;

  fxn_lib_fifo #(
      .T(evt_entry_t),
      .DEPTH(2)
  ) u_evt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retire_final),
      .in_ready(evt_in_ready),
      .in_data(evt_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt_out),
      .count(evt_count)
  );

  assign evt.tag = evt_out.tag;
  assign evt.kind = evt_out.kind;
  assign evt.status = evt_out.status;
  assign evt.blk = '0;

  // Tell the Compare engine that the host regions are in
  assign cmp_landed_en = retire_final && retire_rec.compare;
  assign cmp_landed_tag = retire_rec.tag[TAG_AW-1:0];
  assign cmp_landed_status = final_status;

  // Tell the list's engine that its lines are in, or that the list failed
  assign list_landed_en = retire_final && retire_rec.list;
  assign list_landed_tag = retire_rec.tag[TAG_AW-1:0];
  assign list_landed_status = final_status;

  // Hand back the chunks of a failed piece at once, except a compare piece whose media blocks may
  // still be landing, and a list, which its engine ends
  assign free_in.start = retire_rec.vbase;
  assign free_in.count = retire_rec.chunks;
  assign free_in.tenant = retire_rec.tenant;

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(2)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retire_final && (final_status != STATUS_SUCCESS) && !retire_rec.compare &&
                !retire_rec.list),
      .in_ready(free_in_ready),
      .in_data(free_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data(free_out),
      .count(free_fifo_count)
  );

  assign free_start  = free_out.start;
  assign free_count  = free_out.count;
  assign free_tenant = free_out.tenant;

  logic unused_status;
  assign unused_status = ^{evt_count, free_fifo_count, retire_grant};

`ifndef SYNTHESIS
  // Count the cycles in which a tenant's retirable head waits
  int unsigned retire_wait[NT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        retire_wait[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        if (!retire_request[t] || (pick && pick_tenant == TIDX_W'(t))) begin
          retire_wait[t] <= 0;
        end else if (evt_in_ready && free_in_ready && list_landed_room) begin
          retire_wait[t] <= retire_wait[t] + 1;
        end
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_retire_progress
    assert property (@(posedge clk) disable iff (!rst_n) retire_wait[t] < 2 * NT)
    else
      $error("fxn_dmov_hin_retire: tenant %0d ready to retire and passed over %0d times", t,
             2 * NT);
  end

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |->
                   retire_valid[stage_tenant] && retire_head[stage_tenant] == stage_slot)
  else $error("fxn_dmov_hin_retire: staged slot is not its tenant's head");
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> slot_done[retire_slot])
  else $error("fxn_dmov_hin_retire: slot retired before its lines landed");
  assert property (@(posedge clk) disable iff (!rst_n) take_seg |-> !slot_busy[take_slot])
  else $error("fxn_dmov_hin_retire: segment taken into a busy slot");
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick |-> !(take_seg && (take_slot == retire_head[pick_tenant])))
  else $error("fxn_dmov_hin_retire: retire record read in the cycle its slot is written");
  assert property (@(posedge clk) disable iff (!rst_n) retire |->
                   retire_rec.tenant[TIDX_W-1:0] == retire_tenant)
  else $error("fxn_dmov_hin_retire: slot retired from another tenant's list");
`endif

endmodule
