rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_skid.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_ram_sp.sv
rtl/lib/fxn_lib_rst_sync.sv
-f rtl/regs/fxn_regs.f
-f rtl/qctx/fxn_qctx.f
-f rtl/fetch/fxn_fetch.f
-f rtl/hif/fxn_hif.f
-f rtl/decode/fxn_decode.f
-f rtl/rate/fxn_rate.f
-f rtl/track/fxn_track.f
-f rtl/walk/fxn_walk.f
-f rtl/dmov/fxn_dmov.f
-f rtl/media/fxn_media.f
-f rtl/cvs/fxn_cvs.f
-f rtl/cpl/fxn_cpl.f
rtl/top/fxn_top.sv
