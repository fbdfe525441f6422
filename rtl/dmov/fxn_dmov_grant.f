rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_pictl.sv
rtl/dmov/fxn_dmov_credit.sv
rtl/dmov/fxn_dmov_alloc.sv
rtl/dmov/fxn_dmov_zero.sv
rtl/dmov/fxn_dmov_grant.sv
