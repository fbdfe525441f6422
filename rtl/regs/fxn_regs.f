rtl/regs/fxn_regs_events.sv
rtl/regs/fxn_regs_mailbox.sv
rtl/regs/fxn_regs_msix.sv
rtl/regs/fxn_regs_ctrl.sv
rtl/regs/fxn_regs.sv
