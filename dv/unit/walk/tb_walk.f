rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/walk/fxn_walk_iter.sv
rtl/walk/fxn_walk_emit.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/walk/fxn_walk_sgl_ctx.sv
rtl/walk/fxn_walk_sgl_store.sv
rtl/walk/fxn_walk_sgl.sv
rtl/walk/fxn_walk.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/walk/tb_walk.sv
