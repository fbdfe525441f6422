# Credit and chunk allocation: the m86 mutant matches the original, since push_detach is read only behind release_push

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_dmov_alloc_m86_check fxn_pkg.sv fxn_dmov_pkg.sv fxn_lib_rr_arb.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_dmov_credit.sv fxn_dmov_alloc.sv fxn_dmov_alloc_mutant.sv fxn_dmov_alloc_m86_check.sv
prep -top fxn_dmov_alloc_m86_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/dmov/fxn_dmov_pkg.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_fifo.sv
rtl/dmov/fxn_dmov_credit.sv
rtl/dmov/fxn_dmov_alloc.sv
fxn_dmov_alloc_mutant.sv
fxn_dmov_alloc_m86_check.sv
