# Media record: the m71 mutant splits from the original nowhere while each block of a request is recorded once

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top fxn_media_record_m71_check fxn_pkg.sv fxn_media_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_media_record.sv fxn_media_record_mutant.sv fxn_media_record_m71_check.sv
prep -top fxn_media_record_m71_check

[files]
rtl/pkg/fxn_pkg.sv
rtl/media/fxn_media_pkg.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_fifo.sv
rtl/media/fxn_media_record.sv
fxn_media_record_mutant.sv
fxn_media_record_m71_check.sv
