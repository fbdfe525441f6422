# Register block with m25 (namespace word loop bound) against the original

[gold]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_regs rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/regs/fxn_regs_events.sv rtl/regs/fxn_regs_mailbox.sv rtl/regs/fxn_regs_msix.sv rtl/regs/fxn_regs_ctrl.sv rtl/regs/fxn_regs.sv
blackbox fxn_regs_events* fxn_regs_mailbox* fxn_regs_msix* fxn_regs_ctrl*
prep -top fxn_regs

[gate]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_regs rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/regs/fxn_regs_events.sv rtl/regs/fxn_regs_mailbox.sv rtl/regs/fxn_regs_msix.sv rtl/regs/fxn_regs_ctrl.sv mutant/rtl/regs/fxn_regs.sv
blackbox fxn_regs_events* fxn_regs_mailbox* fxn_regs_msix* fxn_regs_ctrl*
prep -top fxn_regs

[strategy sat]
use sat
depth 5
