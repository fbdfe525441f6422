rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_xlate.sv
rtl/dmov/fxn_dmov_hpack.sv
rtl/dmov/fxn_dmov_hrdq.sv
rtl/dmov/fxn_dmov_hin.sv
