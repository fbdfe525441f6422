// Fetch burst delivery

module fxn_fetch_deliver
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type SQE_T = sqe_t
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Fetch buffer state
    input  logic    [                        CFG.fetch_slots-1:0] buf_busy,
    input  logic    [                        CFG.fetch_slots-1:0] buf_granted,
    input  logic    [                        CFG.fetch_slots-1:0] buf_landed,
    input  logic    [                        CFG.fetch_slots-1:0] buf_err,
    input  logic    [                        CFG.fetch_slots-1:0] buf_drop,
    input  logic    [                        CFG.fetch_slots-1:0] buf_after     [CFG.fetch_slots],
    input  logic    [                        CFG.fetch_slots-1:0] buf_to_tail,
    input  qid_t                                                  buf_qid       [CFG.fetch_slots],
    input  logic    [                                BURST_W-1:0] buf_count     [CFG.fetch_slots],
    input  qidx_t                                                 buf_first     [CFG.fetch_slots],
    input  tenant_t                                               buf_tenant    [CFG.fetch_slots],
    input  qid_t                                                  buf_cqid      [CFG.fetch_slots],
    // Burst chosen next, delivered or dropped
    output logic    [                $clog2(CFG.fetch_slots)-1:0] select_buffer,
    output logic                                                  event_needed,
    input  logic                                                  event_ready,
    output logic                                                  drop_fire,
    output logic                                                  drop_error,
    output logic                                                  load_fire,
    output logic    [                        CFG.fetch_slots-1:0] free_mask,
    // Entry reads from the buffer RAM
    output logic                                                  issue,
    output logic                                                  issue_last,
    output logic    [                $clog2(CFG.fetch_slots)-1:0] deliver_buffer,
    output logic    [$clog2(CFG.fetch_slots * CFG.max_burst)-1:0] read_addr,
    input  logic    [                                  SQE_W-1:0] read_data,
    // Slots
    output slot_t                                                 slot_pick,
    input  logic                                                  free_valid,
    input  slot_t                                                 free_slot,
    // Entries toward decode
    output logic                                                  sqe_valid,
    input  logic                                                  sqe_ready,
    output SQE_T                                                  sqe
);

  localparam int unsigned NB = CFG.fetch_slots;
  localparam int unsigned NS = CFG.num_slot;
  localparam int unsigned BUF_W = $clog2(NB);
  localparam int unsigned ENTRY_W = $clog2(CFG.max_burst);
  localparam int unsigned OUT_DEPTH = 4;

  typedef logic [BURST_W-1:0] burst_t;

  typedef struct packed {
    qid_t qid;
    qidx_t index;
    slot_t slot;
    tenant_t tenant;
    qid_t cqid;
    logic at_tail;
  } entry_info_t;

  logic deliver_active;
  logic [ENTRY_W-1:0] deliver_index;
  logic [BUF_W-1:0] deliver_last;
  logic [NB-1:0] ready_vector;
  logic select_any;
  logic select_drop;
  logic out_space;
  logic slot_valid;

  logic read_pending;
  entry_info_t read_info;
  SQE_T out_entry;
  logic out_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // Select the next burst for delivery
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      ready_vector[b] = buf_busy[b] && buf_granted[b] && buf_landed[b] && buf_after[b] == '0 &&
          !(deliver_active && deliver_buffer == BUF_W'(b));
    end
    select_any = |ready_vector;
    select_buffer = '0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (ready_vector[b]) begin
        select_buffer = BUF_W'(b);
      end
    end
    for (int b = NB - 1; b >= 0; b--) begin
      if (ready_vector[b] && BUF_W'(b) > deliver_last) begin
        select_buffer = BUF_W'(b);
      end
    end
    select_drop  = buf_err[select_buffer] || buf_drop[select_buffer];
    event_needed = buf_err[select_buffer] && !buf_drop[select_buffer];
  end

  assign out_space = 32'(out_count) + 32'(read_pending) < OUT_DEPTH;
  assign issue = deliver_active && out_space && slot_valid;
  assign issue_last = issue && (burst_t'(deliver_index) == buf_count[deliver_buffer] - 1'b1);
  assign drop_fire = !deliver_active && select_any && select_drop && (!event_needed || event_ready);
  assign drop_error = drop_fire && buf_err[select_buffer];
  assign load_fire = (!deliver_active || issue_last) && select_any && !select_drop;
  assign read_addr = {deliver_buffer, deliver_index};

  always_comb begin
    free_mask = '0;
    if (issue_last) begin
      free_mask[deliver_buffer] = 1'b1;
    end
    if (drop_fire) begin
      free_mask[select_buffer] = 1'b1;
    end
  end

  // Step through the entries of the current burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_active <= 1'b0;
      deliver_buffer <= '0;
      deliver_index  <= '0;
      deliver_last   <= '1;
    end else begin
      if (load_fire) begin
        deliver_active <= 1'b1;
        deliver_buffer <= select_buffer;
        deliver_index  <= '0;
        deliver_last   <= select_buffer;
      end else if (issue_last) begin
        deliver_active <= 1'b0;
      end else if (issue) begin
        deliver_index <= deliver_index + 1'b1;
      end
      if (drop_fire) begin
        deliver_last <= select_buffer;
      end
    end
  end

  // Take a slot for every delivered entry
  fxn_fetch_slot_pool #(
      .NUM_SLOT(NS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(slot_valid),
      .alloc_take(issue),
      .alloc_slot(slot_pick),
      .free_valid(free_valid),
      .free_slot(free_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_info <= '0;
    end else begin
      read_pending <= issue;
      if (issue) begin
        read_info.qid <= buf_qid[deliver_buffer];
        read_info.index <= buf_first[deliver_buffer] + qidx_t'(deliver_index);
        read_info.slot <= slot_pick;
        read_info.tenant <= buf_tenant[deliver_buffer];
        read_info.cqid <= buf_cqid[deliver_buffer];
        read_info.at_tail <= buf_to_tail[deliver_buffer] &&
            (burst_t'(deliver_index) == buf_count[deliver_buffer] - 1'b1);
      end
    end
  end

  // Queue entries toward decode
  always_comb begin
    out_entry = '0;
    out_entry.sqe = read_data;
    out_entry.qid = read_info.qid;
    out_entry.index = read_info.index;
    out_entry.slot = read_info.slot;
    out_entry.tenant = read_info.tenant;
    out_entry.cqid = read_info.cqid;
    out_entry.at_tail = read_info.at_tail;
  end

  fxn_lib_fifo #(
      .T(SQE_T),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(out_in_ready),
      .in_data(out_entry),
      .out_valid(sqe_valid),
      .out_ready(sqe_ready),
      .out_data(sqe),
      .count(out_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_in_ready)
  else $error("fxn_fetch_deliver: entry queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) sqe_valid && !sqe_ready |=>
                   sqe_valid && $stable(
      sqe
  ))
  else $error("fxn_fetch_deliver: entry changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) !(load_fire && drop_fire))
  else $error("fxn_fetch_deliver: delivery and drop in one cycle");
`endif

endmodule
