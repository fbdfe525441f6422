rtl/track/fxn_track_pkg.sv
rtl/track/fxn_track_tagpool.sv
rtl/track/fxn_track_queue.sv
rtl/track/fxn_track_split_request.sv
rtl/track/fxn_track_split_step.sv
rtl/track/fxn_track_split.sv
rtl/track/fxn_track_issue.sv
rtl/track/fxn_track_event_take.sv
rtl/track/fxn_track_event_out.sv
rtl/track/fxn_track_event.sv
rtl/track/fxn_track_table.sv
rtl/track/fxn_track_lock_pipe.sv
rtl/track/fxn_track_lock_gate.sv
rtl/track/fxn_track_lock.sv
rtl/track/fxn_track.sv
