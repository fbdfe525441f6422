-f rtl/lib/macro/macro_models.f
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_sp.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/dmov/fxn_dmov_bank.sv
rtl/dmov/fxn_dmov_buf.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/dmov/tb_dmov_buf.sv
