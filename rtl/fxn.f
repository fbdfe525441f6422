-f rtl/lib/macro/macro_models.f
-f rtl/fxn_synth.f
rtl/top/fxn_top_reduced.sv
