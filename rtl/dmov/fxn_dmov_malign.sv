// Media write aligner and de-interleaver

module fxn_dmov_malign
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Steps from the generator
    input  logic                            step_valid,
    output logic                            step_ready,
    input  dmov_mstep_t                     step,
    // Landed host lines
    input  logic                            rd_data_valid,
    output logic                            rd_data_ready,
    input  logic        [      HDATA_W-1:0] rd_data,
    input  logic        [       META_W-1:0] rd_meta,
    // Media write stream
    output logic                            med_wr_tvalid,
    input  logic                            med_wr_tready,
    output logic        [      HDATA_W-1:0] med_wr_tdata,
    output logic        [       META_W-1:0] med_wr_tmeta,
    output tag_t                            med_wr_tid,
    output logic                            med_wr_tlast,
    // Chunks handed back
    output logic                            free_valid,
    input  logic                            free_ready,
    output logic        [DMOV_VCHUNK_W-1:0] free_start,
    output logic        [DMOV_NCHUNK_W-1:0] free_count,
    output tenant_t                         free_tenant
);

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0]  meta;
    tag_t               tag;
    logic               last;
  } beat_t;

  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } free_entry_t;

  logic [HDATA_W-1:0] data_prev;
  logic [HDATA_W-1:0] data_cur;
  logic [HDATA_W-1:0] meta_prev;
  logic [HDATA_W-1:0] meta_cur;
  logic [HDATA_W-1:0] meta_window;
  logic [HDATA_W-1:0] source_line;
  logic [HDATA_W-1:0] next_data_prev;
  logic [HDATA_W-1:0] next_data_cur;
  logic [HDATA_W-1:0] next_meta_prev;
  logic [HDATA_W-1:0] next_meta_cur;
  logic [HDATA_W-1:0] extracted;
  logic [HDATA_W-1:0] lanes;
  logic needs_read;
  logic out_ready;
  logic free_in_ready;
  logic fire;
  beat_t beat;
  beat_t beat_out;
  free_entry_t free_in;
  free_entry_t free_out;
  logic [1:0] free_fifo_count;

  // Pick bytes starting at a byte offset across two lines
  function automatic logic [HDATA_W-1:0] window(
      input logic [HDATA_W-1:0] low, input logic [HDATA_W-1:0] high, input logic [5:0] shift);
    return HDATA_W'({high, low} >> {shift, 3'b000});
  endfunction

  assign needs_read = (step.load != LOAD_NONE) && (step.source == SOURCE_BUFFER);
  assign fire = step_valid && (!needs_read || rd_data_valid) && (!step.emit || out_ready) &&
      (!step.free_valid || free_in_ready);
  assign step_ready = fire;
  assign rd_data_ready = step_valid && needs_read && fire;

  // Apply the step's load
  always_comb begin
    case (step.source)
      SOURCE_META_PREV: source_line = meta_prev;
      SOURCE_META_CUR: source_line = meta_cur;
      default: source_line = rd_data;
    endcase
    next_data_prev = data_prev;
    next_data_cur  = data_cur;
    next_meta_prev = meta_prev;
    next_meta_cur  = meta_cur;
    if (step.load == LOAD_DATA) begin
      next_data_prev = data_cur;
      next_data_cur  = source_line;
    end
    if (step.load == LOAD_META) begin
      next_meta_prev = meta_cur;
      next_meta_cur  = source_line;
    end
    extracted = window(
      step.meta_low_cur ? next_meta_cur : next_meta_prev,
      step.meta_high_cur ? next_meta_cur : next_meta_prev,
      step.meta_shift
    );
    lanes = step.extract ? extracted : meta_window;
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      data_prev <= next_data_prev;
      data_cur  <= next_data_cur;
      meta_prev <= next_meta_prev;
      meta_cur  <= next_meta_cur;
      if (step.extract) begin
        meta_window <= extracted;
      end
    end
  end

  // Build the media beat, all zero for a piece of zero blocks whose PI is inserted later
  assign beat.data = step.zero ? '0 : window(
      step.data_low_cur ? next_data_cur : next_data_prev,
      step.data_high_cur ? next_data_cur : next_data_prev,
      step.data_shift
  );
  // A staged Copy piece is already in media format, so its lines carry their own metadata lanes
  always_comb begin
    beat.meta = '0;
    if (step.raw) begin
      beat.meta = rd_meta;
    end else if (step.lane_valid) begin
      beat.meta = step.side_valid ? step.side_meta : lanes[{step.lane, 6'b000}+:META_W];
    end
  end
  assign beat.tag  = step.tag;
  assign beat.last = step.last;

  fxn_lib_skid #(
      .T(beat_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire && step.emit),
      .in_ready(out_ready),
      .in_data(beat),
      .out_valid(med_wr_tvalid),
      .out_ready(med_wr_tready),
      .out_data(beat_out)
  );

  assign med_wr_tdata = beat_out.data;
  assign med_wr_tmeta = beat_out.meta;
  assign med_wr_tid = beat_out.tag;
  assign med_wr_tlast = beat_out.last;

  // Pass released chunk ranges on
  assign free_in.start = step.free_start;
  assign free_in.count = step.free_count;
  assign free_in.tenant = step.tenant;

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(2)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire && step.free_valid),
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
  assign unused_status = ^{free_fifo_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) med_wr_tvalid && !med_wr_tready |=> med_wr_tvalid)
  else $error("fxn_dmov_malign: media write beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && step.raw && step.emit |->
      needs_read && step.data_shift == '0)
  else $error("fxn_dmov_malign: media-format line sent without its own read");
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_ready |-> rd_data_valid)
  else $error("fxn_dmov_malign: read result taken without data");
`endif

endmodule
