rtl/decode/fxn_decode_route.sv
rtl/decode/fxn_decode.sv
