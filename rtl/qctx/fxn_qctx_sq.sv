// SQ context pipeline

module fxn_qctx_sq
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_QP = 129,
    parameter type FETCH_GNT_T = fetch_gnt_t,
    parameter type EVENT_T = event_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // One operation a cycle
    input  logic                     op_valid,
    input  logic                     op_fetch,
    input  logic                     op_doorbell,
    input  logic                     op_create,
    input  qid_t                     op_qid,
    input  logic       [BURST_W-1:0] op_max_count,
    input  qidx_t                    op_value,
    input  logic       [ADDR_W-1:12] op_page,
    input  qid_t                     op_cqid,
    // Queue state
    input  logic                     ctrl_en,
    input  logic       [ NUM_QP-1:0] sq_exists,
    input  logic       [ NUM_QP-1:0] sq_deleting,
    input  logic       [ NUM_QP-1:0] sq_stopped,
    input  tenant_t                  sq_tenant          [NUM_QP],
    // Results
    output logic                     fetch_gnt_valid,
    output FETCH_GNT_T               fetch_gnt,
    output logic                     pointer_valid,
    output qid_t                     pointer_qid,
    output logic                     pointer_nonempty,
    output logic                     taken_valid,
    output qid_t                     taken_qid,
    output logic       [BURST_W-1:0] taken_count,
    output logic                     event_valid,
    output EVENT_T                   event_data,
    output logic       [        1:0] doorbells_in_flight,
    output logic                     busy
);

  localparam int unsigned QSEL_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned QSEL_SPAN = 2 ** QSEL_W;
  localparam int unsigned BASE_W = ADDR_W - 12;
  localparam int unsigned SPAN_W = QIDX_W + 1;
  localparam int unsigned BOUNDARY_ENTRIES = HOST_PAGE_BYTES / SQE_BYTES;
  localparam int unsigned BOUNDARY_W = $clog2(BOUNDARY_ENTRIES);
  localparam logic [BURST_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [BASE_W-1:0] base;
    qidx_t size;
    qid_t cqid;
    qidx_t head;
    qidx_t tail;
  } context_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);

  // Stage B
  logic b_valid;
  logic b_fetch;
  logic b_doorbell;
  logic b_create;
  logic b_forward;
  logic b_qid_ok;
  qid_t b_qid;
  logic [BURST_W-1:0] b_max_count;
  qidx_t b_value;
  logic [BASE_W-1:0] b_base;
  qid_t b_cqid;
  context_t read_word;
  context_t forward_word;
  context_t current;
  context_t updated;
  logic [QSEL_W-1:0] b_qsel;
  logic open_queue;
  logic eligible;
  logic [SPAN_W-1:0] entries;
  logic [SPAN_W-1:0] to_end;
  logic [SPAN_W-1:0] avail;
  logic [BOUNDARY_W:0] to_boundary;
  logic [BURST_W-1:0] avail_limit;
  logic [BURST_W-1:0] boundary_limit;
  logic [BURST_W-1:0] count;
  logic wrap;
  qidx_t next_head;
  logic value_ok;
  logic write_en;

  // Stage C
  logic c_fetch;
  qid_t c_qid;
  logic [BURST_W-1:0] c_count;
  qidx_t c_head;
  logic [BASE_W-1:0] c_base;
  qid_t c_cqid;
  tenant_t c_tenant;
  logic c_at_tail;
  logic c_pointer;
  qidx_t c_head_next;
  logic c_nonempty;
  logic c_doorbell;
  logic c_event;
  EVENT_T c_event_data;

  logic [QSEL_W-1:0] a_qsel;
  logic a_qid_ok;

  // Queue state padded to every index value, read as absent past the last queue
  logic [QSEL_SPAN-1:0] sq_exists_span;
  logic [QSEL_SPAN-1:0] sq_deleting_span;
  logic [QSEL_SPAN-1:0] sq_stopped_span;
  tenant_t sq_tenant_span[QSEL_SPAN];

  assign a_qsel = op_qid[QSEL_W-1:0];
  assign a_qid_ok = (op_qid < QID_W'(NUM_QP));
  assign b_qsel = b_qid[QSEL_W-1:0];

  // Pad the queue state
  assign sq_exists_span = QSEL_SPAN'(sq_exists);
  assign sq_deleting_span = QSEL_SPAN'(sq_deleting);
  assign sq_stopped_span = QSEL_SPAN'(sq_stopped);

  for (genvar q = 0; q < QSEL_SPAN; q++) begin : g_tenant_span
    if (q < NUM_QP) begin : g_queue
      assign sq_tenant_span[q] = sq_tenant[q];
    end else begin : g_pad
      assign sq_tenant_span[q] = '0;
    end
  end

  // Context RAM, read only for queue numbers that exist
  // Queue numbers past the last queue reach this pipeline and are dropped in stage B, so their
  // read is skipped to keep the RAM from reading past its end.
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(CONTEXT_W)
  ) u_context_ram (
      .clk(clk),
      .write_en(write_en),
      .write_addr(b_qsel),
      .write_data(updated),
      .read_en(op_valid && a_qid_ok),
      .read_addr(a_qsel),
      .read_data(read_word)
  );

  // Register the operation into stage B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_fetch <= 1'b0;
      b_doorbell <= 1'b0;
      b_create <= 1'b0;
      b_forward <= 1'b0;
      b_qid_ok <= 1'b0;
    end else begin
      b_valid <= op_valid;
      b_fetch <= op_valid && op_fetch;
      b_doorbell <= op_valid && op_doorbell;
      b_create <= op_valid && op_create;
      b_forward <= op_valid && write_en && (b_qsel == a_qsel);
      b_qid_ok <= a_qid_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      b_qid <= op_qid;
      b_max_count <= op_max_count;
      b_value <= op_value;
      b_base <= op_page;
      b_cqid <= op_cqid;
    end
    if (write_en) begin
      forward_word <= updated;
    end
  end

  // Take the word written last cycle, which the RAM does not return yet
  assign current = b_forward ? forward_word : read_word;

  // Size the grant
  always_comb begin
    open_queue = b_qid_ok && sq_exists_span[b_qsel] && !sq_deleting_span[b_qsel];
    eligible = open_queue && !sq_stopped_span[b_qsel] && ctrl_en;
    entries = {1'b0, current.size} + 1'b1;
    to_end = entries - {1'b0, current.head};
    avail = (current.tail >= current.head) ? {1'b0, current.tail - current.head} : to_end;
    to_boundary = (BOUNDARY_W + 1)'(BOUNDARY_ENTRIES) - {1'b0, current.head[BOUNDARY_W-1:0]};
    avail_limit = (avail > SPAN_W'(COUNT_MAX)) ? COUNT_MAX : avail[BURST_W-1:0];
    boundary_limit = (to_boundary > (BOUNDARY_W + 1)'(COUNT_MAX)) ?
        COUNT_MAX : to_boundary[BURST_W-1:0];
    count = b_max_count;
    if (avail_limit < count) begin
      count = avail_limit;
    end
    if (boundary_limit < count) begin
      count = boundary_limit;
    end
    if (!eligible) begin
      count = '0;
    end
    wrap = (SPAN_W'(count) == to_end);
    next_head = wrap ? '0 : current.head + QIDX_W'(count);
    value_ok = (b_value <= current.size);
  end

  // Apply the operation
  always_comb begin
    updated = current;
    if (b_fetch) begin
      updated.head = next_head;
    end
    if (b_doorbell && open_queue && value_ok) begin
      updated.tail = b_value;
    end
    if (b_create) begin
      updated.base = b_base;
      updated.size = b_value;
      updated.cqid = b_cqid;
      updated.head = '0;
      updated.tail = '0;
    end
  end

  assign write_en = b_valid && b_qid_ok;

  // Register results into stage C
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_fetch <= 1'b0;
      c_pointer <= 1'b0;
      c_doorbell <= 1'b0;
      c_event <= 1'b0;
    end else begin
      c_fetch <= b_fetch;
      c_pointer <= write_en;
      c_doorbell <= b_doorbell;
      c_event <= b_doorbell && !(open_queue && value_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_qid <= b_qid;
      c_count <= count;
      c_head <= current.head;
      c_base <= current.base;
      c_cqid <= current.cqid;
      c_tenant <= b_qid_ok ? sq_tenant_span[b_qsel] : '0;
      c_at_tail <= (next_head == current.tail);
      c_head_next <= updated.head;
      c_nonempty <= (updated.head != updated.tail);
      c_event_data.code <= open_queue ? EVT_DB_INVALID_VALUE : EVT_DB_INVALID_REG;
      c_event_data.arg <= {{(EVT_ARG_W - QID_W - 1) {1'b0}}, b_qid, 1'b0};
    end
  end

  // Form the grant address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_gnt_valid <= 1'b0;
    end else begin
      fetch_gnt_valid <= c_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (c_fetch) begin
      fetch_gnt.qid <= c_qid;
      fetch_gnt.addr <= {
        c_base + BASE_W'(c_head[QIDX_W-1:BOUNDARY_W]), c_head[BOUNDARY_W-1:0], 6'b0
      };
      fetch_gnt.count <= c_count;
      fetch_gnt.first_index <= c_head;
      fetch_gnt.to_tail <= c_at_tail;
      fetch_gnt.tenant <= c_tenant;
      fetch_gnt.cqid <= c_cqid;
      fetch_gnt.next_index <= c_head_next;
    end
  end

  assign pointer_valid = c_pointer;
  assign pointer_qid = c_qid;
  assign pointer_nonempty = c_nonempty;
  assign taken_valid = c_fetch && (c_count != '0);
  assign taken_qid = c_qid;
  assign taken_count = c_count;
  assign event_valid = c_event;
  assign event_data = c_event_data;
  assign doorbells_in_flight = 2'(b_doorbell) + 2'(c_doorbell);
  assign busy = b_valid || c_pointer || c_fetch || c_doorbell || fetch_gnt_valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> $onehot(
      {op_fetch, op_doorbell, op_create}
  ))
  else $error("fxn_qctx_sq: operation kind not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) b_fetch |-> count <= b_max_count)
  else $error("fxn_qctx_sq: grant above the requested count");
  assert property (@(posedge clk) disable iff (!rst_n) b_fetch && !eligible |-> count == '0)
  else $error("fxn_qctx_sq: grant on a closed queue");
  assert property (@(posedge clk) disable iff (!rst_n) b_fetch && eligible |-> SPAN_W'(count) <= avail)
  else $error("fxn_qctx_sq: grant past the tail");
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fetch && eligible |-> current.head <= current.size && current.tail <= current.size)
  else $error("fxn_qctx_sq: pointer past the queue size");
  assert property (@(posedge clk) disable iff (!rst_n) b_create |-> b_qid_ok)
  else $error("fxn_qctx_sq: create of a queue past the last");
`endif

endmodule
