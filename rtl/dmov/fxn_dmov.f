-f rtl/pi/fxn_pi.f
-f rtl/dmov/fxn_dmov_grant.f
-f rtl/dmov/fxn_dmov_land.f
-f rtl/dmov/fxn_dmov_buf.f
-f rtl/dmov/fxn_dmov_mout.f
-f rtl/dmov/fxn_dmov_drain.f
rtl/dmov/fxn_dmov.sv
