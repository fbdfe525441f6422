[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 13
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS --top fxn_formal_decode fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_decode_route.sv fxn_decode.sv fxn_formal_decode.sv
cover: read_slang -D SYNTHESIS -D COVER --top fxn_formal_decode fxn_pkg.sv fxn_lib_ram_1r1w.sv fxn_lib_fifo.sv fxn_decode_route.sv fxn_decode.sv fxn_formal_decode.sv
prep -top fxn_formal_decode

[files]
../../rtl/pkg/fxn_pkg.sv
../../rtl/lib/fxn_lib_ram_1r1w.sv
../../rtl/lib/fxn_lib_fifo.sv
../../rtl/decode/fxn_decode_route.sv
../../rtl/decode/fxn_decode.sv
fxn_formal_decode.sv
