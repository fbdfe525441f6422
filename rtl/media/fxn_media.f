-f rtl/pi/fxn_pi.f
rtl/media/fxn_media_pkg.sv
rtl/media/fxn_media_land.sv
rtl/media/fxn_media_record.sv
rtl/media/fxn_media_queue.sv
rtl/media/fxn_media.sv
