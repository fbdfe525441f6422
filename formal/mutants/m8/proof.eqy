# Queue context with m8 (CQ full update guard) against the original

[gold]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_qctx rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/qctx/fxn_qctx_sq.sv rtl/qctx/fxn_qctx_cq.sv rtl/qctx/fxn_qctx.sv
blackbox fxn_qctx_sq* fxn_qctx_cq* fxn_lib_fifo* fxn_lib_ram_1r1w*
prep -top fxn_qctx

[gate]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_qctx rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/qctx/fxn_qctx_sq.sv rtl/qctx/fxn_qctx_cq.sv mutant/rtl/qctx/fxn_qctx.sv
blackbox fxn_qctx_sq* fxn_qctx_cq* fxn_lib_fifo* fxn_lib_ram_1r1w*
prep -top fxn_qctx

[strategy sat]
use sat
depth 5
