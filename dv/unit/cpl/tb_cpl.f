rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/lib/fxn_lib_rr_arb.sv
rtl/cpl/fxn_cpl_pick.sv
rtl/cpl/fxn_cpl_wcount.sv
rtl/cpl/fxn_cpl_park.sv
rtl/cpl/fxn_cpl_msix.sv
rtl/cpl/fxn_cpl.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/cpl/tb_cpl.sv
