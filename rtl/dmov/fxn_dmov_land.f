-f rtl/dmov/fxn_dmov_wreq.f
-f rtl/dmov/fxn_dmov_hseg.f
-f rtl/dmov/fxn_dmov_hin.f
-f rtl/dmov/fxn_dmov_min.f
rtl/dmov/fxn_dmov_land.sv
