// PRP walker segment emitter

module fxn_walk_emit
  import fxn_pkg::*;
#(
    parameter type OP_T = logic,
    parameter type SEG_T = seg_t,
    parameter int unsigned RING_N = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Work items in request order
    input  logic                      op_valid,
    output logic                      op_ready,
    input  OP_T                       op,
    // Returned list beats
    input  logic [        RING_N-1:0] beat_valid,
    input  logic [        RING_N-1:0] beat_err,
    input  logic [       HDATA_W-1:0] beat_data      [RING_N],
    output logic                      beat_release,
    output logic [$clog2(RING_N)-1:0] beat_release_id,
    // Segments
    output logic                      seg_valid,
    input  logic                      seg_ready,
    output SEG_T                      seg
);

  localparam status_t STATUS_PRP_OFFSET = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_PRP_OFFSET
  };
  localparam status_t STATUS_XFER_ERROR = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_DATA_XFER_ERROR
  };

  logic  skip;
  logic  skip_now;
  logic  beat_ready;
  addr_t entry;
  logic  entry_bad;
  logic  produce;
  logic  produce_error;
  logic  take;

  // Pick the list entry of this item. Only an item that reads its beat waits for it, because a
  // line read early may still be in flight when it is released, and the walker frees its ID once
  // the beat has arrived.
  assign entry = beat_data[op.ring_id][op.entry*ADDR_W+:ADDR_W];
  assign entry_bad = (entry[11:0] != '0);
  assign beat_ready = !(op.from_list || op.chain_only) || beat_valid[op.ring_id];

  // Items of a request that already failed produce nothing
  assign skip_now = skip && !op.first;

  always_comb begin
    seg = '0;
    seg.tag = op.tag;
    seg.last = op.last;
    seg.length = op.length;
    seg.addr = op.addr;
    produce_error = 1'b0;

    if (op.release_only) begin
      produce_error = 1'b0;
    end else if (op.error) begin
      produce_error = 1'b1;
      seg.status = op.status;
    end else if ((op.from_list || op.chain_only) && beat_err[op.ring_id]) begin
      produce_error = 1'b1;
      seg.status = STATUS_XFER_ERROR;
    end else if ((op.from_list || op.chain_only) && entry_bad) begin
      produce_error = 1'b1;
      seg.status = STATUS_PRP_OFFSET;
    end else if (op.from_list) begin
      seg.addr = {entry[ADDR_W-1:12], op.addr[11:0]};
    end

    if (produce_error) begin
      seg.err = 1'b1;
      seg.last = 1'b1;
      seg.addr = '0;
      seg.length = '0;
    end
  end

  assign produce = !skip_now && !op.release_only && (produce_error || !op.chain_only);
  assign seg_valid = op_valid && beat_ready && produce;
  assign op_ready = beat_ready && (!produce || seg_ready);
  assign take = op_valid && op_ready;
  assign beat_release = take && op.release_beat;
  assign beat_release_id = op.ring_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip <= 1'b0;
    end else if (take) begin
      skip <= skip_now || produce_error;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op_ready |=> op_valid && $stable(
      op
  ))
  else $error("fxn_walk_emit: work item changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) take && op.release_beat |-> op.use_beat)
  else $error("fxn_walk_emit: release without a beat");
`endif

endmodule
