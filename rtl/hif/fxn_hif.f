rtl/hif/fxn_hif_bfifo.sv
rtl/hif/fxn_hif_rd.sv
rtl/hif/fxn_hif_wr.sv
rtl/hif/fxn_hif.sv
