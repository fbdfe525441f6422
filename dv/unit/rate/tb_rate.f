-f rtl/lib/macro/macro_models.f
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_rr_arb.sv
-f rtl/rate/fxn_rate.f
dv/tb/fxn_tb_watchdog.sv
dv/unit/rate/tb_rate.sv
