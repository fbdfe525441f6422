[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_formal_admit fxn_pkg.sv fxn_lib_fifo.sv fxn_lib_skid.sv fxn_lib_rr_arb.sv fxn_rate_recip.sv fxn_rate_cost.sv fxn_rate_bucket.sv fxn_rate.sv fxn_formal_admit.sv
prep -top fxn_formal_admit

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/lib/fxn_lib_skid.sv
../../rtl/lib/fxn_lib_rr_arb.sv
../../rtl/rate/fxn_rate_recip.sv
../../rtl/rate/fxn_rate_cost.sv
../../rtl/rate/fxn_rate_bucket.sv
../../rtl/rate/fxn_rate.sv
fxn_formal_admit.sv
