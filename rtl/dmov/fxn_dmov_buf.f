rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_bank.sv
rtl/dmov/fxn_dmov_buf.sv
