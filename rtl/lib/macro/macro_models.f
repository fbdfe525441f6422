rtl/lib/macro/fakeregfile_128x64.sv
rtl/lib/macro/fakeram7_256x256.sv
rtl/lib/macro/fakeram_256x64.sv
