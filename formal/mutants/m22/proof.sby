# Reciprocal stage: the m22 mutant differs only in phase_iops while the sequencer is idle

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_rate_recip_m22_check fxn_pkg.sv fxn_rate_recip.sv fxn_rate_recip_mutant.sv fxn_rate_recip_m22_check.sv
prep -top fxn_rate_recip_m22_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/rate/fxn_rate_recip.sv
fxn_rate_recip_mutant.sv
fxn_rate_recip_m22_check.sv
