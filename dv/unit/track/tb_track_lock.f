rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_ram_sp.sv
-f rtl/lib/macro/macro_models.f
-f rtl/track/fxn_track.f
+incdir+dv/unit/track
dv/unit/track/tb_track_lock_model.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/track/tb_track_lock.sv
