[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_formal_barrier fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_rr_arb.sv fxn_track_lock_gate.sv fxn_formal_barrier.sv
prep -top fxn_formal_barrier

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_rr_arb.sv
../../rtl/track/fxn_track_lock_gate.sv
fxn_formal_barrier.sv
