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
