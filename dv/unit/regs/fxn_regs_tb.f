-f rtl/lib/macro/macro_models.f
+incdir+dv/unit/regs
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/regs/fxn_regs_pkg.sv
rtl/regs/fxn_regs_decode.sv
rtl/regs/fxn_regs_lite.sv
rtl/regs/fxn_regs_tables.sv
rtl/regs/fxn_regs_events.sv
rtl/regs/fxn_regs_mailbox.sv
rtl/regs/fxn_regs_move_out.sv
rtl/regs/fxn_regs_move.sv
rtl/regs/fxn_regs_msix.sv
rtl/regs/fxn_regs_ctrl.sv
rtl/regs/fxn_regs_write.sv
rtl/regs/fxn_regs_read.sv
rtl/regs/fxn_regs.sv
rtl/qctx/fxn_qctx_sq.sv
rtl/qctx/fxn_qctx_cq.sv
rtl/qctx/fxn_qctx.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/regs/fxn_regs_tb.sv
