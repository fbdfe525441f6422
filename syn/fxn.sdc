# Flaxen-NVMe timing constraints

# Liberty time unit is 1 ps
set clock_period 2222
set input_delay_max 650
set input_delay_min 40
set output_delay_max 650
set output_delay_min -40

create_clock -name clk -period $clock_period [get_ports clk]
# Hold takes a smaller uncertainty than setup because it is checked on one clock
# edge, so the period jitter that setup allows for does not apply
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

# Input and output delays, rst_n included because its assertion comes from a flop on clk
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Time reset assertion through the flops' clear pins. Its paths on into flop and
# RAM inputs are not timed, because every flop with a reset is held cleared at the
# next edge, and flops without one and RAM words start unknown at power-up, so
# nothing relies on their values across a reset
set sta_preset_clear_arcs_enabled 1
set_false_path -fall_from $reset_port -to [all_registers -data_pins]

# Only the whole block holds the reset synchronizer. There the release of rst_n may
# come at any time and reaches only the synchronizer's own flops, and the assertion
# is timed to every output
set reset_sync_cells [get_cells -quiet -hierarchical *u_rst_sync*]
if { [llength $reset_sync_cells] > 0 } {
  set_false_path -rise_from $reset_port
} else {
  # A unit's rst_n is the synchronized reset, so its release is timed as recovery
  # and removal. Its assertion is timed only to the handshake outputs of the media
  # port, whose backend keeps running through the reset. Every other unit output
  # goes to a unit that is held in reset at the next edge
  set media_handshakes {med_req_valid med_wr_tvalid med_rd_tready med_rsp_ready med_drain_req}
  set inner_outputs {}
  foreach port [all_outputs] {
    if { [lsearch -exact $media_handshakes [get_full_name $port]] < 0 } {
      lappend inner_outputs $port
    }
  }
  if { [llength $inner_outputs] > 0 } {
    set_false_path -fall_from $reset_port -to $inner_outputs
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
