[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_formal_slots fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_fetch_slot_pool.sv fxn_formal_slots.sv
prep -top fxn_formal_slots

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/fetch/fxn_fetch_slot_pool.sv
fxn_formal_slots.sv
