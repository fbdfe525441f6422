[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS --top fxn_formal_cpl fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_lib_rr_arb.sv fxn_cpl_pick.sv fxn_cpl_wcount.sv fxn_cpl_park.sv fxn_cpl_msix.sv fxn_cpl.sv fxn_formal_cpl.sv
cover: read_slang -D SYNTHESIS -D COVER --top fxn_formal_cpl fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_lib_rr_arb.sv fxn_cpl_pick.sv fxn_cpl_wcount.sv fxn_cpl_park.sv fxn_cpl_msix.sv fxn_cpl.sv fxn_formal_cpl.sv
prep -top fxn_formal_cpl

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/lib/fxn_lib_rr_arb.sv
../../rtl/cpl/fxn_cpl_pick.sv
../../rtl/cpl/fxn_cpl_wcount.sv
../../rtl/cpl/fxn_cpl_park.sv
../../rtl/cpl/fxn_cpl_msix.sv
../../rtl/cpl/fxn_cpl.sv
fxn_formal_cpl.sv
