// Command table miter for m83

module fxn_track_table_m83_check
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_REDUCED
) (
    input logic           clk,
    input logic           rst_n,
    input logic           adm_valid,
    input adm_cmd_t       adm,
    input logic           split_end_valid,
    input trk_split_end_t split_end,
    input logic           done_valid,
    input trk_done_t      done,
    input logic           cpl_ready
);

  localparam int unsigned NUM_SLOT = CFG.num_slot;
  localparam int unsigned CPL_DEPTH = 4;

  // Outputs of one design
  typedef struct packed {
    logic     adm_ready;
    logic     enq_valid;
    slot_t    enq_slot;
    slot_t    enq_second_slot;
    ns_t      enq_ns;
    logic     split_end_ready;
    logic     done_ready;
    logic     cpl_valid;
    cpl_req_t cpl;
  } outs_t;

  outs_t orig_out;
  outs_t mut_out;
  logic powered;
  logic reset_seen;
  logic settled;
  logic [NUM_SLOT-1:0] entry_equal;
  logic [CPL_DEPTH-1:0] finish_equal;
  logic unreset_equal;
  logic state_equal;

  fxn_track_table #(
      .NUM_SLOT(NUM_SLOT)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
      .adm_ready(orig_out.adm_ready),
      .adm(adm),
      .enq_valid(orig_out.enq_valid),
      .enq_slot(orig_out.enq_slot),
      .enq_second_slot(orig_out.enq_second_slot),
      .enq_ns(orig_out.enq_ns),
      .split_end_valid(split_end_valid),
      .split_end_ready(orig_out.split_end_ready),
      .split_end(split_end),
      .done_valid(done_valid),
      .done_ready(orig_out.done_ready),
      .done(done),
      .cpl_valid(orig_out.cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(orig_out.cpl)
  );

  fxn_track_table_mutant #(
      .NUM_SLOT(NUM_SLOT)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
      .adm_ready(mut_out.adm_ready),
      .adm(adm),
      .enq_valid(mut_out.enq_valid),
      .enq_slot(mut_out.enq_slot),
      .enq_second_slot(mut_out.enq_second_slot),
      .enq_ns(mut_out.enq_ns),
      .split_end_valid(split_end_valid),
      .split_end_ready(mut_out.split_end_ready),
      .split_end(split_end),
      .done_valid(done_valid),
      .done_ready(mut_out.done_ready),
      .done(done),
      .cpl_valid(mut_out.cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(mut_out.cpl)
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

  // Registers without a reset
  for (genvar e = 0; e < NUM_SLOT; e++) begin : g_entry
    assign entry_equal[e] = (u_orig.u_entry.g_flops.storage[e] == u_mut.u_entry.g_flops.storage[e]);
  end

  for (genvar e = 0; e < CPL_DEPTH; e++) begin : g_finish
    assign finish_equal[e] = (u_orig.u_finish.g_flops.storage[e] ==
        u_mut.u_finish.g_flops.storage[e]);
  end

  assign unreset_equal = (&entry_equal) && (&finish_equal)
      && (u_orig.stored == u_mut.stored)
      && (u_orig.read_req == u_mut.read_req)
      && (u_orig.work_req == u_mut.work_req)
      && (u_orig.forward_slot == u_mut.forward_slot);

  // Every register but forward_valid and forward_entry
  assign state_equal = unreset_equal
      && (u_orig.u_arb.mask == u_mut.u_arb.mask)
      && (u_orig.read_valid == u_mut.read_valid)
      && (u_orig.work_valid == u_mut.work_valid)
      && (u_orig.u_finish.accepting == u_mut.u_finish.accepting)
      && (u_orig.u_finish.count == u_mut.u_finish.count)
      && (u_orig.u_finish.g_flops.write_ptr == u_mut.u_finish.g_flops.write_ptr)
      && (u_orig.u_finish.g_flops.read_ptr == u_mut.u_finish.g_flops.read_ptr)
      && (u_orig.cpl_second == u_mut.cpl_second);

  // Both designs power up in the same state
  assume property (@(posedge clk) powered || (unreset_equal &&
      (u_orig.forward_entry == u_mut.forward_entry)));

  // The two designs hold the same registers, and forward_valid as well once settled
  assert property (@(posedge clk) state_equal);
  assert property (@(posedge clk) !settled || (u_orig.forward_valid == u_mut.forward_valid));

  // forward_entry is loaded in every cycle and matters only behind forward_valid
  assert property (@(posedge clk) !(settled && u_orig.forward_valid) ||
      (u_orig.forward_entry == u_mut.forward_entry));

  // The outputs match in every cycle
  assert property (@(posedge clk) orig_out == mut_out);

endmodule
