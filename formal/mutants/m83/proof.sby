# Command table: the m83 mutant matches the original, since forward_valid is read only behind work_valid

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_track_table_m83_check fxn_pkg.sv fxn_track_pkg.sv fxn_lib_rr_arb.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_track_table.sv fxn_track_table_mutant.sv fxn_track_table_m83_check.sv
prep -top fxn_track_table_m83_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/track/fxn_track_pkg.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_fifo.sv
rtl/track/fxn_track_table.sv
fxn_track_table_mutant.sv
fxn_track_table_m83_check.sv
