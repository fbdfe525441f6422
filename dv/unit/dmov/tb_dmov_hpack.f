rtl/pkg/fxn_pkg.sv
rtl/dmov/fxn_dmov_hpack.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/dmov/tb_dmov_hpack.sv
