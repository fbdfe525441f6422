rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_xlate.sv
rtl/dmov/fxn_dmov_hwb.sv
rtl/dmov/fxn_dmov_hwr.sv
rtl/dmov/fxn_dmov_sring.sv
rtl/dmov/fxn_dmov_hsched.sv
rtl/dmov/fxn_dmov_hout.sv
rtl/dmov/fxn_dmov_rshare.sv
rtl/dmov/fxn_dmov_cmp.sv
rtl/dmov/fxn_dmov_list.sv
rtl/dmov/fxn_dmov_evt.sv
rtl/dmov/fxn_dmov_drain.sv
