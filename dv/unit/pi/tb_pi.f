rtl/pkg/fxn_pkg.sv
dv/tb/fxn_tb_pi_ref.sv
-f rtl/pi/fxn_pi.f
dv/tb/fxn_tb_watchdog.sv
dv/unit/pi/tb_pi.sv
