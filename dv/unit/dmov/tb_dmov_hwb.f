rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
-f rtl/lib/macro/macro_models.f
rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_hwb.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/dmov/tb_dmov_hwb.sv
