// SGL walker

module fxn_walk_sgl
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type REQ_T = logic,
    parameter type SEG_T = seg_t,
    parameter type AR_T = axi_ar_t,
    parameter int unsigned NUM_CTX = AXI_ID_SGL_NUM,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // New command in a slot
    input  logic                     ctx_valid,
    input  slot_t                    ctx_slot,
    // Requests
    input  logic                     in_valid,
    output logic                     in_ready,
    input  REQ_T                     in_req,
    output logic [        CTX_W-1:0] in_index,
    // Answers per context
    output logic [      NUM_CTX-1:0] out_valid,
    input  logic [      NUM_CTX-1:0] out_ready,
    output SEG_T                     out_seg        [NUM_CTX],
    // Descriptor line reads
    output logic                     ar_valid,
    input  logic                     ar_ready,
    output AR_T                      ar,
    input  logic                     r_valid,
    input  logic [     AXI_ID_W-1:0] r_id,
    input  logic [      HDATA_W-1:0] r_data,
    input  logic [              1:0] r_resp
);

  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned KEY_W = SLOT_AW + 1;
  localparam int unsigned NUM_KEY = 2 * CFG.num_slot;

  // Place in a list, kept per slot and list between requests
  typedef struct packed {
    bytes_t      pos;
    logic        have_desc;
    logic [3:0]  desc_type;
    addr_t       desc_addr;
    bytes_t      desc_left;
    addr_t       next_addr;
    logic [27:0] seg_left;
    logic [1:0]  level;
    logic        in_sqe;
  } cursor_t;

  typedef logic [KEY_W-1:0] key_t;

  // Context state seen by the dispatcher
  logic [NUM_CTX-1:0] busy;
  logic [NUM_CTX-1:0] next_full;
  logic [NUM_CTX-1:0] held;
  key_t ctx_key[NUM_CTX];
  key_t in_key;
  logic [NUM_CTX-1:0] drop;
  logic [NUM_CTX-1:0] own;
  logic [NUM_CTX-1:0] open;
  logic [NUM_CTX-1:0] parked;
  logic [NUM_CTX-1:0] start;
  logic [NUM_CTX-1:0] queue;
  logic own_any;
  logic [CTX_W-1:0] own_index;
  logic [CTX_W-1:0] free_index;
  logic take;
  logic [NUM_CTX-1:0] older[NUM_CTX];
  logic [NUM_CTX-1:0] oldest;

  assign in_key = {SLOT_AW'(in_req.slot), in_req.is_meta};

  // Find the context that holds the list, and a free one, empty ones first, then the parked one
  // used least recently
  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      drop[index] = ctx_valid && (ctx_key[index][KEY_W-1:1] == SLOT_AW'(ctx_slot));
      own[index] = held[index] && !drop[index] && (ctx_key[index] == in_key);
      open[index] = !busy[index] && !held[index];
      parked[index] = !busy[index] && held[index];
    end
    for (int index = 0; index < NUM_CTX; index++) begin
      oldest[index] = parked[index] && ((older[index] | ~parked | (NUM_CTX'(1) << index)) == '1);
    end
    own_any = (own != '0);
    own_index = '0;
    free_index = '0;
    for (int index = NUM_CTX - 1; index >= 0; index--) begin
      if (own[index]) begin
        own_index = CTX_W'(index);
      end
      if (oldest[index]) begin
        free_index = CTX_W'(index);
      end
    end
    for (int index = NUM_CTX - 1; index >= 0; index--) begin
      if (open[index]) begin
        free_index = CTX_W'(index);
      end
    end
  end

  // A request of a list held by a busy context waits for its next register, so that a list
  // lives in one context and keeps its lines. Taking a second context would read them again.
  always_comb begin
    if (own_any) begin
      in_index = own_index;
      in_ready = !busy[own_index] || !next_full[own_index];
    end else begin
      in_index = free_index;
      in_ready = (busy != '1);
    end
  end

  assign take = in_valid && in_ready;

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      start[index] = take && (in_index == CTX_W'(index)) && !busy[index];
      queue[index] = take && (in_index == CTX_W'(index)) && busy[index];
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_CTX; index++) begin
      if (start[index]) begin
        ctx_key[index] <= in_key;
      end
    end
  end

  // Order the contexts by their last request, older[a][b] set while a was used before b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CTX; index++) begin
        older[index] <= '0;
      end
    end else if (take) begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (in_index == CTX_W'(index)) begin
          older[index] <= '0;
        end else begin
          older[index][in_index] <= 1'b1;
        end
      end
    end
  end

  // Cursor table
  logic [NUM_CTX-1:0] read_req;
  logic [NUM_CTX-1:0] read_grant;
  logic [CTX_W-1:0] read_index;
  logic read_any;
  logic [NUM_CTX-1:0] write_req;
  logic [NUM_CTX-1:0] write_grant;
  logic [CTX_W-1:0] write_index;
  logic write_any;
  logic [NUM_CTX-1:0] write_keep;
  cursor_t write_data[NUM_CTX];
  cursor_t read_data;
  logic [NUM_KEY-1:0] cursor_ok;
  logic read_hit;

  fxn_lib_rr_arb #(
      .N(NUM_CTX)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_req),
      .advance(read_any),
      .grant(read_grant),
      .grant_index(read_index),
      .grant_valid(read_any)
  );

  fxn_lib_rr_arb #(
      .N(NUM_CTX)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_req),
      .advance(write_any),
      .grant(write_grant),
      .grant_index(write_index),
      .grant_valid(write_any)
  );

  // Bind each context to the list of its last request. Drop a slot's lists on a new command, and
  // the list of a failed request unless its next request is queued.
  logic [NUM_CTX-1:0] failed;

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      failed[index] = write_grant[index] && !write_keep[index] && !next_full[index] && !queue[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (start[index]) begin
          held[index] <= 1'b1;
        end else if (drop[index] || failed[index]) begin
          held[index] <= 1'b0;
        end
      end
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_KEY),
      .WIDTH($bits(cursor_t))
  ) u_cursor_ram (
      .clk(clk),
      .write_en(write_any),
      .write_addr(ctx_key[write_index]),
      .write_data(write_data[write_index]),
      .read_en(read_any),
      .read_addr(ctx_key[read_index]),
      .read_data(read_data)
  );

  // Forget both lists of a slot when it takes a new command, which wins over a write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_ok <= '0;
      read_hit  <= 1'b0;
    end else begin
      if (write_any) begin
        cursor_ok[ctx_key[write_index]] <= write_keep[write_index];
      end
      if (ctx_valid) begin
        cursor_ok[{SLOT_AW'(ctx_slot), 1'b0}] <= 1'b0;
        cursor_ok[{SLOT_AW'(ctx_slot), 1'b1}] <= 1'b0;
      end
      if (read_any) begin
        read_hit <= cursor_ok[ctx_key[read_index]];
      end
    end
  end

  // Descriptor reads of 1 to 64 lines, one per context
  localparam int unsigned PAGE_LINE_W = $clog2(HOST_PAGE_BYTES / 64);

  logic [NUM_CTX-1:0] fetch_req;
  logic [NUM_CTX-1:0] fetch_grant;
  logic [CTX_W-1:0] fetch_index;
  logic fetch_any;
  addr_t fetch_addr[NUM_CTX];
  logic [PAGE_LINE_W-1:0] fetch_len[NUM_CTX];
  logic r_here;
  logic [CTX_W-1:0] r_index;

  logic fetch_ready;
  AR_T fetch_ar;

  fxn_lib_rr_arb #(
      .N(NUM_CTX)
  ) u_fetch_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(fetch_req),
      .advance(fetch_any && fetch_ready),
      .grant(fetch_grant),
      .grant_index(fetch_index),
      .grant_valid(fetch_any)
  );

  always_comb begin
    fetch_ar = '0;
    fetch_ar.id = AXI_ID_W'(AXI_ID_SGL_BASE) + AXI_ID_W'(fetch_index);
    fetch_ar.addr = fetch_addr[fetch_index];
    fetch_ar.len = AXI_LEN_W'(fetch_len[fetch_index]);
  end

  fxn_lib_skid #(
      .T(AR_T)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetch_any),
      .in_ready(fetch_ready),
      .in_data(fetch_ar),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data(ar)
  );
  assign r_here = r_valid && (r_id >= AXI_ID_W'(AXI_ID_SGL_BASE)) &&
      (r_id < AXI_ID_W'(AXI_ID_SGL_BASE + NUM_CTX));
  assign r_index = CTX_W'(r_id - AXI_ID_W'(AXI_ID_SGL_BASE));

  // Line store shared by the contexts
  logic [PAGE_LINE_W-1:0] beat_line[NUM_CTX];
  logic [NUM_CTX-1:0] beat_written;
  logic [NUM_CTX-1:0] view_req;
  logic [PAGE_LINE_W-1:0] view_line[NUM_CTX];
  logic [NUM_CTX-1:0] view_grant;
  logic [HDATA_W-1:0] store_data;
  logic store_err;

  fxn_walk_sgl_store #(
      .NUM_CTX(NUM_CTX)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(r_here),
      .beat_index(r_index),
      .beat_line(beat_line[r_index]),
      .beat_data(r_data),
      .beat_err(r_resp != AXI_RESP_OKAY),
      .beat_written(beat_written),
      .read_req(view_req),
      .read_line(view_line),
      .read_grant(view_grant),
      .read_data(store_data),
      .read_err(store_err)
  );

  // Contexts and their answer queues
  for (genvar index = 0; index < NUM_CTX; index++) begin : g_ctx
    logic seg_valid;
    logic seg_ready;
    SEG_T seg;
    logic [$clog2(OUT_DEPTH+1)-1:0] unused_count;

    fxn_walk_sgl_ctx #(
        .REQ_T(REQ_T),
        .CURSOR_T(cursor_t),
        .SEG_T(SEG_T)
    ) u_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .start(start[index]),
        .start_own(own[index]),
        .queue(queue[index]),
        .start_req(in_req),
        .busy(busy[index]),
        .next_full(next_full[index]),
        .cursor_read_req(read_req[index]),
        .cursor_read_grant(read_grant[index]),
        .cursor_hit(read_hit),
        .cursor_read_data(read_data),
        .cursor_write_req(write_req[index]),
        .cursor_write_grant(write_grant[index]),
        .cursor_write_keep(write_keep[index]),
        .cursor_write_data(write_data[index]),
        .ar_req(fetch_req[index]),
        .ar_grant(fetch_grant[index] && fetch_ready),
        .ar_addr(fetch_addr[index]),
        .ar_len(fetch_len[index]),
        .beat_valid(r_here && r_index == CTX_W'(index)),
        .beat_line(beat_line[index]),
        .beat_written(beat_written[index]),
        .view_req(view_req[index]),
        .view_line(view_line[index]),
        .view_grant(view_grant[index]),
        .store_data(store_data),
        .store_err(store_err),
        .seg_valid(seg_valid),
        .seg_ready(seg_ready),
        .seg(seg)
    );

    fxn_lib_fifo #(
        .T(SEG_T),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(seg_valid),
        .in_ready(seg_ready),
        .in_data(seg),
        .out_valid(out_valid[index]),
        .out_ready(out_ready[index]),
        .out_data(out_seg[index]),
        .count(unused_count)
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("fxn_walk_sgl: descriptor read changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_grant))
  else $error("fxn_walk_sgl: two cursor writes at once");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && busy[in_index] |->
      held[in_index] && ctx_key[in_index] == in_key && !next_full[in_index])
  else $error("fxn_walk_sgl: request queued behind another list or a full next register");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(own))
  else $error("fxn_walk_sgl: a list held by two contexts");
  assert property (@(posedge clk) disable iff (!rst_n) parked != '0 |-> $onehot(oldest))
  else $error("fxn_walk_sgl: no single parked context used least recently");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && !own_any |-> !busy[in_index])
  else $error("fxn_walk_sgl: new list given to a busy context");
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> (busy & drop) == '0)
  else $error("fxn_walk_sgl: new command in a slot whose requests are still walked");
  assert property (@(posedge clk) disable iff (!rst_n) r_here |-> fetch_req[r_index] == 1'b0)
  else $error("fxn_walk_sgl: descriptor line before its read");

  // Count the commands of each slot, so that a list held is seen to belong to the current one
  int unsigned slot_command[CFG.num_slot];
  int unsigned ctx_command[NUM_CTX];

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      slot_command[SLOT_AW'(ctx_slot)] <= slot_command[SLOT_AW'(ctx_slot)] + 1;
    end
    for (int index = 0; index < NUM_CTX; index++) begin
      if (start[index] && !own[index]) begin
        ctx_command[index] <= slot_command[SLOT_AW'(in_req.slot)];
      end
    end
  end

  // Keep the tags of the requests each context holds, in the order its answers must come
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  tag_t track_tag[NUM_CTX][TRACK_DEPTH];
  logic [TRACK_W-1:0] track_in[NUM_CTX];
  logic [TRACK_W-1:0] track_out[NUM_CTX];
  logic [TRACK_W:0] track_count[NUM_CTX];
  logic [NUM_CTX-1:0] answer_end;

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      answer_end[index] = out_valid[index] && out_ready[index] && out_seg[index].last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CTX; index++) begin
        track_in[index] <= '0;
        track_out[index] <= '0;
        track_count[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (start[index] || queue[index]) begin
          track_tag[index][track_in[index]] <= in_req.tag;
          track_in[index] <= track_in[index] + 1'b1;
        end
        if (answer_end[index]) begin
          track_out[index] <= track_out[index] + 1'b1;
        end
        track_count[index] <= track_count[index] + (start[index] || queue[index]) - answer_end[index];
      end
    end
  end

  for (genvar index = 0; index < NUM_CTX; index++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) (start[index] && own[index]) || queue[index] |->
        ctx_command[index] == slot_command[SLOT_AW'(in_req.slot)])
    else $error("fxn_walk_sgl: context %0d goes on with a list of an earlier command", index);
    assert property (@(posedge clk) disable iff (!rst_n) answer_end[index] |->
        track_count[index] != '0 && out_seg[index].tag == track_tag[index][track_out[index]])
    else $error("fxn_walk_sgl: context %0d answers other than the requests given to it", index);
    assert property (@(posedge clk) disable iff (!rst_n)
        track_count[index] <= (TRACK_W + 1)'(OUT_DEPTH + 2))
    else $error("fxn_walk_sgl: context %0d holds more requests than it can", index);
  end
`endif

endmodule
