# Admission with m24 (namespace count loop bound) against the original

[gold]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_rate rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/rate/fxn_rate_recip.sv rtl/rate/fxn_rate_cost.sv rtl/rate/fxn_rate.sv
blackbox fxn_rate_recip* fxn_rate_cost* fxn_lib_fifo* fxn_lib_ram_1r1w*
prep -top fxn_rate

[gate]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_rate rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/rate/fxn_rate_recip.sv rtl/rate/fxn_rate_cost.sv mutant/rtl/rate/fxn_rate.sv
blackbox fxn_rate_recip* fxn_rate_cost* fxn_lib_fifo* fxn_lib_ram_1r1w*
prep -top fxn_rate

[strategy sat]
use sat
depth 5
