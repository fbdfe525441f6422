-f rtl/fxn.f
+incdir+dv/tb
+define+FXN_MEDIA_DRAIN
dv/tb/fxn_tb_pi_ref.sv
dv/tb/fxn_tb_sgl_pkg.sv
dv/tb/fxn_tb_pkg.sv
dv/tb/fxn_tb_host_mem.sv
dv/tb/fxn_tb_media.sv
dv/tb/fxn_tb_media_shared.sv
dv/tb/fxn_tb_msix.sv
dv/tb/fxn_tb_quad_port.sv
dv/tb/fxn_tb_quad.sv
