# Piece control: the m79 mutant matches the original while no piece is offered in reset or the cycle after

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_dmov_pictl_m79_check fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_dmov_pictl.sv fxn_dmov_pictl_mutant.sv fxn_dmov_pictl_m79_check.sv
prep -top fxn_dmov_pictl_m79_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/dmov/fxn_dmov_pictl.sv
fxn_dmov_pictl_mutant.sv
fxn_dmov_pictl_m79_check.sv
