rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_xlate.sv
rtl/dmov/fxn_dmov_min.sv
