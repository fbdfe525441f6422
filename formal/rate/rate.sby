[tasks]
debt
admission

[options]
debt: mode prove
debt: depth 2
admission: mode bmc
admission: depth 30

[engines]
debt: smtbmc bitwuzla
admission: abc bmc3

[script]
debt: read_slang -D SYNTHESIS -D CHECK_DEBT --top fxn_formal_rate fxn_pkg.sv fxn_lib_fifo.sv fxn_lib_skid.sv fxn_lib_rr_arb.sv fxn_rate_recip.sv fxn_rate_cost.sv fxn_rate_bucket.sv fxn_rate.sv fxn_formal_rate.sv
admission: read_slang -D SYNTHESIS -D CHECK_ADMISSION --top fxn_formal_rate fxn_pkg.sv fxn_lib_fifo.sv fxn_lib_skid.sv fxn_lib_rr_arb.sv fxn_rate_recip.sv fxn_rate_cost.sv fxn_rate_bucket.sv fxn_rate.sv fxn_formal_rate.sv
prep -top fxn_formal_rate

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/lib/fxn_lib_skid.sv
../../rtl/lib/fxn_lib_rr_arb.sv
../../rtl/rate/fxn_rate_recip.sv
../../rtl/rate/fxn_rate_cost.sv
../../rtl/rate/fxn_rate_bucket.sv
../../rtl/rate/fxn_rate.sv
fxn_formal_rate.sv
