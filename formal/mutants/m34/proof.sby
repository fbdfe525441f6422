# Protection engine: the first PI lane as m34 would capture it matches wherever the check reads it

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fxn_pi_m34_check fxn_pkg.sv fxn_pi_pkg.sv fxn_pi.sv fxn_pi_m34_check.sv
prep -top fxn_pi_m34_check
flatten
opt_clean

[files]
rtl/pkg/fxn_pkg.sv
rtl/pi/fxn_pi_pkg.sv
rtl/pi/fxn_pi.sv
fxn_pi_m34_check.sv
