# Host write read-out: the m81 mutant adds a third end queue whose every connection is past the two sources

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -Wno-index-oob --top fxn_dmov_hwr --top fxn_dmov_hwr_mutant fxn_pkg.sv fxn_dmov_pkg.sv fxn_lib_fifo.sv fxn_lib_ram_1r1w.sv fxn_lib_rr_arb.sv fakeregfile_128x64.sv fxn_dmov_hwr.sv fxn_dmov_hwr_mutant.sv
proc
memory -nomap
memory_map
opt_clean -purge
async2sync
equiv_make fxn_dmov_hwr fxn_dmov_hwr_mutant fxn_dmov_hwr_equiv
hierarchy -top fxn_dmov_hwr_equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
equiv_remove
hierarchy -top fxn_dmov_hwr_equiv

[files]
rtl/pkg/fxn_pkg.sv
rtl/dmov/fxn_dmov_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/dmov/fxn_dmov_hwr.sv
fxn_dmov_hwr_mutant.sv
