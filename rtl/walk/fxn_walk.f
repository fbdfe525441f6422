rtl/walk/fxn_walk_iter.sv
rtl/walk/fxn_walk_emit.sv
rtl/walk/fxn_walk.sv
