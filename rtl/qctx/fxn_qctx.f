rtl/qctx/fxn_qctx_sq.sv
rtl/qctx/fxn_qctx_cq.sv
rtl/qctx/fxn_qctx.sv
