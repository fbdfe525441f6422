rtl/media/fxn_media.sv
