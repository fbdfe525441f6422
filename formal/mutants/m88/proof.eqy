# SGL walker with m88 (context pick loop started past the last context) against the original

[gold]
read_slang -D SYNTHESIS -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_walk rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/fxn_lib_skid.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/lib/macro/fakeram7_256x256.sv rtl/lib/macro/fakeram_256x64.sv rtl/walk/fxn_walk.sv rtl/walk/fxn_walk_emit.sv rtl/walk/fxn_walk_iter.sv rtl/walk/fxn_walk_sgl_ctx.sv rtl/walk/fxn_walk_sgl_store.sv rtl/walk/fxn_walk_sgl.sv
prep -top fxn_walk
setundef -zero

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -G CFG=fxn_pkg::FXN_CFG_REDUCED --top fxn_walk rtl/pkg/fxn_pkg.sv rtl/lib/fxn_lib_fifo.sv rtl/lib/fxn_lib_ram_1r1w.sv rtl/lib/fxn_lib_rr_arb.sv rtl/lib/fxn_lib_skid.sv rtl/lib/macro/fakeregfile_128x64.sv rtl/lib/macro/fakeram7_256x256.sv rtl/lib/macro/fakeram_256x64.sv rtl/walk/fxn_walk.sv rtl/walk/fxn_walk_emit.sv rtl/walk/fxn_walk_iter.sv rtl/walk/fxn_walk_sgl_ctx.sv rtl/walk/fxn_walk_sgl_store.sv mutant/rtl/walk/fxn_walk_sgl.sv
prep -top fxn_walk
setundef -zero

[strategy sat]
use sat
depth 5
