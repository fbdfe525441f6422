rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_rr_arb.sv
-f rtl/lib/macro/macro_models.f
rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_credit.sv
dv/unit/dmov/tb_dmov_credit.sv
