// Verify settings and locks

module fxn_cvs_space_verify
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  ns_cfg_t   ns_cfg       [CFG.num_ns],
    // Context broadcast
    input  logic      ctx_valid,
    input  CTX_T      ctx,
    // Verify pieces with the lock they take
    input  logic      piece_valid,
    output logic      piece_ready,
    input  PIECE_T    piece,
    input  lock_acq_t piece_acq,
    // Settings of the data mover's read pieces, passed on
    input  logic      dmov_pi_valid,
    input  tag_t      dmov_pi_tag,
    input  pi_ctl_t   dmov_pi_ctl,
    // Settings table of the media port
    output logic      pi_set_valid,
    output tag_t      pi_set_tag,
    output pi_ctl_t   pi_set_ctl,
    // The Copy engine's source read settings, which take the free cycles in turn with Verify
    input  logic      copy_valid,
    output logic      copy_ready,
    // Request for a cycle free of the data mover's settings
    output logic      slot_request,
    // Shared locks, each after its settings are written
    output logic      acq_valid,
    input  logic      acq_ready,
    output lock_acq_t acq
);

  localparam int unsigned WAIT_DEPTH = 4;
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  // Cycles from a slot request to the last cycle that can be the free one it makes
  localparam int unsigned SLOT_DELAY = 4;

  typedef struct packed {
    tag_t tag;
    pi_ctl_t ctl;
  } setting_t;

  logic lookup_ready;
  logic piece_take;
  logic unused_lookup_valid;
  logic unused_ctl_valid;
  logic unused_strip;
  logic ctl_valid;
  tag_t ctl_tag;
  pi_ctl_t ctl;

  logic wait_in_ready;
  logic wait_valid;
  lock_acq_t wait_acq;
  logic [WAIT_COUNT_W-1:0] wait_count;
  logic setting_in_ready;
  logic setting_valid;
  setting_t setting_in;
  setting_t setting;
  logic [WAIT_COUNT_W-1:0] setting_count;
  logic write_now;
  logic [2:0] slot_wait;
  logic [WAIT_COUNT_W-1:0] written;
  logic acq_take;
  logic table_free;
  logic copy_first;

  // Take a piece while its lock request has a place to wait
  assign lookup_ready = wait_in_ready;
  assign piece_take   = piece_valid && piece_ready;

  fxn_dmov_pictl #(
      .CFG(CFG),
      .CTX_T(CTX_T),
      .PIECE_T(PIECE_T)
  ) u_pictl (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_strip(unused_strip),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .alloc_piece_valid(unused_lookup_valid),
      .alloc_piece_ready(lookup_ready),
      .slot_request(1'b0),
      .ctl_valid(unused_ctl_valid),
      .read_ctl_valid(ctl_valid),
      .ctl_tag(ctl_tag),
      .ctl(ctl)
  );

  // Hold lock requests in piece order while their settings are looked up
  fxn_lib_fifo #(
      .T(lock_acq_t),
      .DEPTH(WAIT_DEPTH)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_take),
      .in_ready(wait_in_ready),
      .in_data(piece_acq),
      .out_valid(wait_valid),
      .out_ready(acq_take),
      .out_data(wait_acq),
      .count(wait_count)
  );

  // Every looked-up setting belongs to a waiting request, so this FIFO never fills first
  assign setting_in.tag = ctl_tag;
  assign setting_in.ctl = ctl;

  fxn_lib_fifo #(
      .T(setting_t),
      .DEPTH(WAIT_DEPTH)
  ) u_setting (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ctl_valid),
      .in_ready(setting_in_ready),
      .in_data(setting_in),
      .out_valid(setting_valid),
      .out_ready(write_now),
      .out_data(setting),
      .count(setting_count)
  );

  // Write the setting in a cycle the data mover leaves free, taking turns with the Copy engine
  assign table_free = !dmov_pi_valid;
  assign write_now  = setting_valid && table_free && !(copy_valid && copy_first);
  assign copy_ready = table_free && (!setting_valid || copy_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_first <= 1'b0;
    end else if (write_now && copy_valid) begin
      copy_first <= 1'b1;
    end else if (copy_valid && copy_ready) begin
      copy_first <= 1'b0;
    end
  end

  assign pi_set_valid = dmov_pi_valid || write_now;
  assign pi_set_tag   = dmov_pi_valid ? dmov_pi_tag : setting.tag;
  assign pi_set_ctl   = dmov_pi_valid ? dmov_pi_ctl : setting.ctl;

  // Ask the data mover for a free cycle when the setting finds none, and wait for it before asking
  // again, so every request makes exactly one free cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_request <= 1'b0;
      slot_wait <= '0;
    end else if (slot_request) begin
      slot_request <= 1'b0;
      slot_wait <= 3'(SLOT_DELAY);
    end else if (slot_wait != '0) begin
      slot_wait <= slot_wait - 1'b1;
    end else begin
      slot_request <= (setting_valid || copy_valid) && dmov_pi_valid;
    end
  end

  // Send each lock request once its setting is in the table
  assign acq_valid = wait_valid && (written != '0);
  assign acq = wait_acq;
  assign acq_take = acq_valid && acq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write_now != acq_take) begin
      written <= write_now ? written + 1'b1 : written - 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid |-> setting_in_ready)
  else $error("fxn_cvs_space_verify: setting FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      (WAIT_COUNT_W + 1)'(setting_count) + (WAIT_COUNT_W + 1)'(written)
      <= (WAIT_COUNT_W + 1)'(wait_count))
  else $error("fxn_cvs_space_verify: setting without a waiting lock request");
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now && (written == '0) |-> wait_valid && (wait_acq.tag == setting.tag))
  else $error("fxn_cvs_space_verify: setting and lock request out of step");
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_wait == 3'd1 |-> !dmov_pi_valid || $past(
      !dmov_pi_valid
  ))
  else $error("fxn_cvs_space_verify: requested table cycle taken by the data mover");
  assert property (@(posedge clk) disable iff (!rst_n) setting_valid |-> ##[0:16] write_now)
  else $error("fxn_cvs_space_verify: Verify setting waited more than 16 cycles for the table");
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> ##[0:16] (copy_valid && copy_ready))
  else $error("fxn_cvs_space_verify: Copy setting waited more than 16 cycles for the table");
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !(copy_valid && copy_ready))
  else $error("fxn_cvs_space_verify: Verify and Copy settings in one table cycle");
  assert property (@(posedge clk) disable iff (!rst_n) piece_take |-> piece.op == POP_VERIFY)
  else $error("fxn_cvs_space_verify: piece that does not verify");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_take |-> piece_acq.tag == piece.tag && piece_acq.mode == LOCK_SHARED)
  else $error("fxn_cvs_space_verify: lock request of another piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq
  ))
  else $error("fxn_cvs_space_verify: lock request changed while waiting");
`endif

endmodule
