// Piece control miter for m79

module fxn_dmov_pictl_m79_check
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
) (
    input logic     clk,
    input logic     rst_n,
    input ns_cfg_t  ns_cfg           [CFG.num_ns],
    input logic     ctx_valid,
    input cmd_ctx_t ctx,
    input logic     piece_valid,
    input piece_t   piece,
    input logic     alloc_piece_ready,
    input logic     slot_request
);

  localparam int unsigned NUM_SLOT = CFG.num_slot;

  // Outputs of one design, piece_ready apart
  typedef struct packed {
    logic    ctx_strip;
    logic    alloc_piece_valid;
    logic    ctl_valid;
    logic    read_ctl_valid;
    tag_t    ctl_tag;
    pi_ctl_t ctl;
  } outs_t;

  outs_t orig_out;
  outs_t mut_out;
  logic orig_piece_ready;
  logic mut_piece_ready;
  logic powered;
  logic reset_seen;
  logic settled;
  logic [NUM_SLOT-1:0] entry_equal;
  logic state_equal;

  fxn_dmov_pictl #(
      .CFG(CFG)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(orig_out.ctx_strip),
      .piece_valid(piece_valid),
      .piece_ready(orig_piece_ready),
      .piece(piece),
      .alloc_piece_valid(orig_out.alloc_piece_valid),
      .alloc_piece_ready(alloc_piece_ready),
      .slot_request(slot_request),
      .ctl_valid(orig_out.ctl_valid),
      .read_ctl_valid(orig_out.read_ctl_valid),
      .ctl_tag(orig_out.ctl_tag),
      .ctl(orig_out.ctl)
  );

  fxn_dmov_pictl_mutant #(
      .CFG(CFG)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(mut_out.ctx_strip),
      .piece_valid(piece_valid),
      .piece_ready(mut_piece_ready),
      .piece(piece),
      .alloc_piece_valid(mut_out.alloc_piece_valid),
      .alloc_piece_ready(alloc_piece_ready),
      .slot_request(slot_request),
      .ctl_valid(mut_out.ctl_valid),
      .read_ctl_valid(mut_out.read_ctl_valid),
      .ctl_tag(mut_out.ctl_tag),
      .ctl(mut_out.ctl)
  );

  // Mark power-up, and the settled cycles from the second after reset on
  initial powered = 1'b0;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
    reset_seen <= !rst_n;
  end

  assign settled = rst_n && !reset_seen;

  // Reset is asserted at power-up and may be asserted again at any time
  assume property (@(posedge clk) powered || !rst_n);

  // The tracker's piece register is low in reset and in the first cycle after it
  assume property (@(posedge clk) settled || !piece_valid);

  // Every register but slot_pending
  for (genvar e = 0; e < NUM_SLOT; e++) begin : g_entry
    assign entry_equal[e] = (u_orig.u_pi_cmds.g_flops.storage[e] ==
        u_mut.u_pi_cmds.g_flops.storage[e]);
  end

  assign state_equal = (&entry_equal)
      && (u_orig.pi_cmd == u_mut.pi_cmd)
      && (u_orig.presented == u_mut.presented)
      && (u_orig.caw_lookup == u_mut.caw_lookup)
      && (u_orig.caw_write_slot == u_mut.caw_write_slot)
      && (u_orig.pi_lookup_valid == u_mut.pi_lookup_valid)
      && (u_orig.pi_sum_valid == u_mut.pi_sum_valid)
      && (u_orig.pi_ctl_valid == u_mut.pi_ctl_valid)
      && (u_orig.pi_lookup_write_only == u_mut.pi_lookup_write_only)
      && (u_orig.pi_sum_write_only == u_mut.pi_sum_write_only)
      && (u_orig.pi_ctl_write_only == u_mut.pi_ctl_write_only)
      && (u_orig.pi_lookup_copy == u_mut.pi_lookup_copy)
      && (u_orig.pi_sum_copy == u_mut.pi_sum_copy)
      && (u_orig.pi_ctl_copy == u_mut.pi_ctl_copy)
      && (u_orig.pi_lookup_tag == u_mut.pi_lookup_tag)
      && (u_orig.pi_lookup_ns == u_mut.pi_lookup_ns)
      && (u_orig.pi_lookup_slba == u_mut.pi_lookup_slba)
      && (u_orig.pi_lookup_offset == u_mut.pi_lookup_offset)
      && (u_orig.pi_lookup_write == u_mut.pi_lookup_write)
      && (u_orig.pi_sum_tag == u_mut.pi_sum_tag)
      && (u_orig.pi_sum_ctl == u_mut.pi_sum_ctl)
      && (u_orig.pi_sum_carry == u_mut.pi_sum_carry)
      && (u_orig.ctl_tag == u_mut.ctl_tag)
      && (u_orig.ctl == u_mut.ctl);

  // Both designs power up in the same state
  assume property (@(posedge clk) powered || state_equal);

  // The two designs hold the same registers, and slot_pending as well once settled
  assert property (@(posedge clk) state_equal);
  assert property (@(posedge clk) !settled || (u_orig.slot_pending == u_mut.slot_pending));

  // The outputs match, and piece_ready whenever a piece is offered or the designs have settled
  assert property (@(posedge clk) orig_out == mut_out);
  assert property (@(posedge clk) !(piece_valid || settled) ||
      (orig_piece_ready == mut_piece_ready));

endmodule
