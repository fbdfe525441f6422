# Copy engine: range_out is not read before the first list lookup, which clears it

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_cvs_m46_check fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_lib_skid.sv fxn_lib_rr_arb.sv fakeregfile_128x64.sv fxn_cvs_pkg.sv fxn_cvs_desc.sv fxn_cvs_seq.sv fxn_cvs_walk.sv fxn_cvs.sv fxn_cvs_m46_check.sv
prep -top fxn_cvs_m46_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/cvs/fxn_cvs_pkg.sv
rtl/cvs/fxn_cvs_desc.sv
rtl/cvs/fxn_cvs_seq.sv
rtl/cvs/fxn_cvs_walk.sv
rtl/cvs/fxn_cvs.sv
fxn_cvs_m46_check.sv
