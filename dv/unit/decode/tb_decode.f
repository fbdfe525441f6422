-f rtl/lib/macro/macro_models.f
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
-f rtl/decode/fxn_decode.f
dv/tb/fxn_tb_watchdog.sv
dv/unit/decode/tb_decode.sv
