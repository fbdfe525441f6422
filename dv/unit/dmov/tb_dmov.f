rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_ram_sp.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_skid.sv
-f rtl/lib/macro/macro_models.f
-f rtl/dmov/fxn_dmov.f
dv/tb/fxn_tb_pi_ref.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/dmov/tb_dmov.sv
