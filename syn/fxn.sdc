# Flaxen-NVMe timing constraints

# Liberty time unit is 1 ps
set clock_period 2222
set input_delay_min 40
set output_delay_min -40

# Budget between units. A unit's output may take 2222 - 1611 - 50 = 561 ps from the clock and
# the next unit's input 2222 - 711 - 50 = 1461 ps to its flop, which leaves 150 ps of the
# 2172 ps that the whole block allows for the wire and at most one gate of glue between them.
# The output share is small because every unit output leaves from a flop.
set input_delay_max 711
set output_delay_max 1611

# The block's own ports face the PCIe controller, host memory and the media backend rather than
# another unit, and keep the budget that the block had before the split, because at the top the
# flops see the clock after a tree of about 300 ps while the port delays count from the port.
set edge_delay_max 650
set edge_patterns {s_axil_* m_axi_* s_aw* s_w* s_b* s_ar* s_r* m_a* m_w* m_b* m_r* msix_aw* \
  msix_wvalid msix_wready msix_wdata msix_wstrb msix_b* msix_enable msix_function_mask med_req_* \
  med_rsp_* med_rd_t* med_wr_t* med_drain_* fw_irq}

create_clock -name clk -period $clock_period [get_ports clk]
# Hold takes a smaller uncertainty than setup because it is checked on one clock
# edge, so the period jitter that setup allows for does not apply
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

# Input and output delays
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Block edge ports
set edge_inputs {}
set edge_outputs {}
set input_ports [all_inputs]
foreach edge_port [get_ports -quiet $edge_patterns] {
  if {[lsearch -exact $input_ports $edge_port] >= 0} {
    lappend edge_inputs $edge_port
  } else {
    lappend edge_outputs $edge_port
  }
}
if {[llength $edge_inputs] > 0} {
  set_input_delay -max $edge_delay_max -clock clk $edge_inputs
}
if {[llength $edge_outputs] > 0} {
  set_output_delay -max $edge_delay_max -clock clk $edge_outputs
}

# The reset is asserted asynchronously and released through the reset
# synchronizer, so only the synchronizer's own flops see the port. Its delays
# are given for completeness and the path from the port is not timed.
set_input_delay -max $input_delay_max -clock clk $reset_port
set_input_delay -min $input_delay_min -clock clk $reset_port
set_false_path -from $reset_port

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
