rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_wreq.sv
