[tasks]
exclusive
order
bound

[options]
exclusive: mode prove
exclusive: depth 4
order: mode prove
order: depth 4
bound: mode bmc
bound: depth 26

[engines]
order: smtbmc bitwuzla
bound: abc bmc3
exclusive: smtbmc bitwuzla

[script]
exclusive: read_slang -D SYNTHESIS -D CHECK_EXCLUSIVE -D CHECK_INDUCTION --top fxn_formal_lock fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_track_lock_pipe.sv fxn_formal_lock.sv
order: read_slang -D SYNTHESIS -D CHECK_ORDER -D CHECK_INDUCTION -D CHECK_ORDER_INDUCTION --top fxn_formal_lock fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_track_lock_pipe.sv fxn_formal_lock.sv
bound: read_slang -D SYNTHESIS -D CHECK_BOUND --top fxn_formal_lock fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_track_lock_pipe.sv fxn_formal_lock.sv
prep -top fxn_formal_lock

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/track/fxn_track_lock_pipe.sv
fxn_formal_lock.sv
