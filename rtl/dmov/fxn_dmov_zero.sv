// Zero-block write intake

module fxn_dmov_zero
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type PIECE_T = piece_t,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ns_cfg_t                   ns_cfg        [CFG.num_ns],
    // Pieces after the settings lookup
    input  logic                      piece_valid,
    output logic                      piece_ready,
    input  PIECE_T                    piece,
    // Records toward the media write stream's table
    output logic                      record_valid,
    input  logic                      record_ready,
    output logic         [TAG_AW-1:0] record_tag,
    output dmov_landed_t              record,
    // Sent events of the media write stream, merged with landing events
    input  logic                      sent_valid,
    output logic                      sent_ready,
    input  piece_evt_t                sent,
    output logic                      evt_valid,
    input  logic                      evt_ready,
    output piece_evt_t                evt
);

  localparam int unsigned NS_AW = (CFG.num_ns > 1) ? $clog2(CFG.num_ns) : 1;
  localparam int unsigned DELAY = 3;
  localparam int unsigned ENTRY_DEPTH = 8;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int unsigned LANDED_DEPTH = 2;

  typedef struct packed {
    tag_t tag;
    logic [DMOV_NBLK_W-1:0] blocks;
    logic lba_4k;
    tenant_t tenant;
  } entry_t;

  entry_t take_entry;
  logic [DELAY-1:0] delay_valid;
  entry_t delay_entry[DELAY];
  logic entry_valid;
  logic entry_pop;
  entry_t entry;
  logic [ENTRY_COUNT_W-1:0] entry_count;
  logic unused_entry_ready;
  logic landed_in_ready;
  logic landed_valid;
  logic landed_pop;
  piece_evt_t landed_in;
  piece_evt_t landed;
  logic [$clog2(LANDED_DEPTH+1)-1:0] unused_landed_count;
  logic unused_piece_fields;
  logic pick_landed;
  logic landed_hold;

  // Take a piece while the queue has room for it and every piece in the delay line
  assign piece_ready = (entry_count <= ENTRY_COUNT_W'(ENTRY_DEPTH - DELAY - 1));

  assign take_entry.tag = piece.tag;
  assign take_entry.blocks = DMOV_NBLK_W'(piece.nblk);
  assign take_entry.lba_4k = ns_cfg[NS_AW'(piece.ns)].lba_4k;
  assign take_entry.tenant = piece.tenant;

  // Delay each piece by the settings lookup, which writes the piece's protection settings three
  // cycles after the take. The landing event must not overtake them, although the lock grant
  // that follows it takes far longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY-2:0], piece_valid && piece_ready};
    end
  end

  always_ff @(posedge clk) begin
    delay_entry[0] <= take_entry;
    for (int stage = 1; stage < DELAY; stage++) begin
      delay_entry[stage] <= delay_entry[stage-1];
    end
  end

  fxn_lib_fifo #(
      .T(entry_t),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(delay_valid[DELAY-1]),
      .in_ready(unused_entry_ready),
      .in_data(delay_entry[DELAY-1]),
      .out_valid(entry_valid),
      .out_ready(entry_pop),
      .out_data(entry),
      .count(entry_count)
  );

  // Write the record of zero blocks, then report the piece as landed
  assign record_valid = entry_valid && landed_in_ready;
  assign entry_pop = record_valid && record_ready;
  assign record_tag = entry.tag[TAG_AW-1:0];

  always_comb begin
    record = '0;
    record.blocks = entry.blocks;
    record.lba_4k = entry.lba_4k;
    record.tenant = entry.tenant;
    record.zero = 1'b1;
  end

  always_comb begin
    landed_in = '0;
    landed_in.tag = entry.tag;
    landed_in.kind = PEV_WR_LANDED;
    landed_in.status = STATUS_SUCCESS;
  end

  fxn_lib_fifo #(
      .T(piece_evt_t),
      .DEPTH(LANDED_DEPTH)
  ) u_landed (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(entry_pop),
      .in_ready(landed_in_ready),
      .in_data(landed_in),
      .out_valid(landed_valid),
      .out_ready(landed_pop),
      .out_data(landed),
      .count(unused_landed_count)
  );

  // Merge, sent events first unless a landing event is already waiting at the output
  assign pick_landed = landed_hold || (landed_valid && !sent_valid);
  assign evt_valid = sent_valid || landed_valid;
  assign evt = pick_landed ? landed : sent;
  assign sent_ready = evt_ready && !pick_landed;
  assign landed_pop = evt_ready && pick_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_hold <= 1'b0;
    end else begin
      landed_hold <= pick_landed && landed_valid && !evt_ready;
    end
  end

  assign unused_piece_fields = ^piece;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) delay_valid[DELAY-1] |-> unused_entry_ready)
  else $error("fxn_dmov_zero: piece queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && piece_ready |-> piece.op == POP_ZEROES_PI)
  else $error("fxn_dmov_zero: piece of op %0d taken as zero blocks", piece.op);
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && piece_ready |-> (piece.nblk != '0) &&
      (piece.nblk <= (ns_cfg[NS_AW'(piece.ns)].lba_4k ? BLKCNT_W'(16) : BLKCNT_W'(128))))
  else $error("fxn_dmov_zero: zero piece of %0d blocks", piece.nblk);
  assert property (@(posedge clk) disable iff (!rst_n) record_valid && !record_ready |=>
      record_valid && $stable(
      record_tag
  ))
  else $error("fxn_dmov_zero: record changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else $error("fxn_dmov_zero: event changed under backpressure");
`endif

endmodule
