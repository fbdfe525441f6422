# Flaxen-NVMe timing constraints

# Liberty time unit is 1 ps
set clock_period 2222
set input_delay_max 650
set input_delay_min 40
set output_delay_max 650
set output_delay_min -40

# The block's rst_n falls from a flop of the integrator near the block, so it keeps
# room in the units' budget below for the synchronizer and the top-level reset net
set block_reset_delay_max 250

# Budget of the synchronized reset at a unit's rst_n. It comes from one flop through
# buffers alone, so its arrival moves only with the corner, and a wire that arrives
# at 650 ps at the slow corner arrives at about 300 ps at the fast one
set unit_reset_delay_max 650
set unit_reset_delay_min 300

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

# Time reset assertion through the flops' clear and set pins. rst_n drives nothing
# but those pins, so its paths on into flop and RAM inputs only carry the reset, and
# they are not timed: every flop with a reset is held at its reset value at the next
# edge, and flops without one and RAM words start unknown at power-up, so nothing
# relies on their values across a reset. The release of a set pin also has an arc to
# the flop's output in the cell library, which holds only while the clear pin is low
# and is never used here
set sta_preset_clear_arcs_enabled 1
set async_pin_names {}
foreach pin [all_registers -async_pins] {
  dict set async_pin_names [get_full_name $pin] 1
}
set flop_inputs {}
foreach pin [all_registers -data_pins] {
  if { ![dict exists $async_pin_names [get_full_name $pin]] } {
    lappend flop_inputs $pin
  }
}
set_false_path -from $reset_port -to $flop_inputs

# Only the whole block holds the reset synchronizer. There the release of rst_n may
# come at any time and reaches only the synchronizer's own flops, the synchronized
# release takes recovery and removal checks alone, and the assertion is timed to
# every output
set reset_sync_cells [get_cells -quiet -hierarchical *u_rst_sync*]
if { [llength $reset_sync_cells] > 0 } {
  set_input_delay -max $block_reset_delay_max -clock clk $reset_port
  set_false_path -rise_from $reset_port
  set outer_flop_inputs {}
  foreach pin $flop_inputs {
    if { ![string match *u_rst_sync* [get_full_name $pin]] } {
      lappend outer_flop_inputs $pin
    }
  }
  set_false_path -from $reset_sync_cells -to [all_outputs]
  set_false_path -from $reset_sync_cells -to $outer_flop_inputs
} else {
  # A unit's rst_n is the synchronized reset, so its release takes recovery and
  # removal checks alone
  set_input_delay -max $unit_reset_delay_max -clock clk $reset_port
  set_input_delay -min $unit_reset_delay_min -clock clk $reset_port
  set_false_path -rise_from $reset_port -to [all_outputs]

  # Time its assertion only to the outputs whose receivers keep running through the
  # reset, the media handshakes and the firmware interrupt. Every other unit output
  # goes to a unit, or to a peer of the block, that is cleared at the same edge
  set running_peer_outputs {med_req_valid med_wr_tvalid med_rd_tready med_rsp_ready med_drain_req fw_irq}
  set inner_outputs {}
  foreach port [all_outputs] {
    if { [lsearch -exact $running_peer_outputs [get_full_name $port]] < 0 } {
      lappend inner_outputs $port
    }
  }
  if { [llength $inner_outputs] > 0 } {
    set_false_path -fall_from $reset_port -to $inner_outputs
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
