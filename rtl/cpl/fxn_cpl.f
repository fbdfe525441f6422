rtl/cpl/fxn_cpl_pick.sv
rtl/cpl/fxn_cpl_wcount.sv
rtl/cpl/fxn_cpl_park.sv
rtl/cpl/fxn_cpl_msix.sv
rtl/cpl/fxn_cpl.sv
