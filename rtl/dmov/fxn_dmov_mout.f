-f rtl/pi/fxn_pi.f
rtl/dmov/fxn_dmov_pkg.sv
rtl/dmov/fxn_dmov_xlate.sv
rtl/dmov/fxn_dmov_malign.sv
rtl/dmov/fxn_dmov_mpi.sv
rtl/dmov/fxn_dmov_mout.sv
