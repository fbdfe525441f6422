[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_formal_table fxn_pkg.sv fxn_track_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_lib_rr_arb.sv fxn_track_table.sv fxn_formal_table.sv
prep -top fxn_formal_table

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/track/fxn_track_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/lib/fxn_lib_rr_arb.sv
../../rtl/track/fxn_track_table.sv
fxn_formal_table.sv
