-f rtl/lib/macro/macro_models.f
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/qctx/fxn_qctx_sq.sv
rtl/qctx/fxn_qctx_cq.sv
rtl/qctx/fxn_qctx.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/qctx/fxn_qctx_tb.sv
