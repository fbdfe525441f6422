-f rtl/lib/macro/macro_models.f
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_fifo.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/lib/tb_fifo.sv
