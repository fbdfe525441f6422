rtl/walk/fxn_walk_iter.sv
rtl/walk/fxn_walk_emit.sv
rtl/walk/fxn_walk_sgl_ctx.sv
rtl/walk/fxn_walk_sgl_store.sv
rtl/walk/fxn_walk_sgl.sv
rtl/walk/fxn_walk.sv
