rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_ram_1r1w.sv
-f rtl/lib/macro/macro_models.f
-f rtl/media/fxn_media.f
dv/tb/fxn_tb_watchdog.sv
dv/unit/media/tb_media.sv
