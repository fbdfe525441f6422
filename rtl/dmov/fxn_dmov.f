-f rtl/pi/fxn_pi.f
rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_bank.sv
rtl/dmov/fxn_dmov_buf.sv
rtl/dmov/fxn_dmov_xlate.sv
rtl/dmov/fxn_dmov_pictl.sv
rtl/dmov/fxn_dmov_credit.sv
rtl/dmov/fxn_dmov_alloc.sv
rtl/dmov/fxn_dmov_wreq.sv
rtl/dmov/fxn_dmov_hseg.sv
rtl/dmov/fxn_dmov_hpack.sv
rtl/dmov/fxn_dmov_hrdq.sv
rtl/dmov/fxn_dmov_hin.sv
rtl/dmov/fxn_dmov_min.sv
rtl/dmov/fxn_dmov_malign.sv
rtl/dmov/fxn_dmov_mpi.sv
rtl/dmov/fxn_dmov_mout.sv
rtl/dmov/fxn_dmov_zero.sv
rtl/dmov/fxn_dmov_hwb.sv
rtl/dmov/fxn_dmov_hwr.sv
rtl/dmov/fxn_dmov_sring.sv
rtl/dmov/fxn_dmov_hsched.sv
rtl/dmov/fxn_dmov_hout.sv
rtl/dmov/fxn_dmov_rshare.sv
rtl/dmov/fxn_dmov_cmp.sv
rtl/dmov/fxn_dmov_list.sv
rtl/dmov/fxn_dmov_grant.sv
rtl/dmov/fxn_dmov_land.sv
rtl/dmov/fxn_dmov_drain.sv
rtl/dmov/fxn_dmov_evt.sv
rtl/dmov/fxn_dmov.sv
