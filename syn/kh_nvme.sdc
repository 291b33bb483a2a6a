# Khanka-NVMe timing constraints

# The ASAP7 libraries are in picoseconds and femtofarads.
set clk_period 2083
set clk_port clk_i

# Clock at 480 MHz
create_clock -name clk -period $clk_period [get_ports $clk_port]

# Port budget as a fraction of the period
set io_max_fraction 0.40
set io_min 0
set io_max [expr {$io_max_fraction * $clk_period}]

# Reference the port delays to a clock pin of the design
# The flops that drive and take these ports sit on the same clock tree, so
# once the clock is propagated the port delays start from the clock's arrival
# at a flop of this design, not from the clock port. Before clock tree
# synthesis the arrival is zero and nothing changes. Without it a unit laid
# out alone sees its inputs arrive one tree insertion delay early and its
# hold repair buffers every input path.
set io_ref_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend io_ref_pins [get_full_name $pin]
}
set io_ref_pins [lsort $io_ref_pins]
set io_ref {}
if {[llength $io_ref_pins] > 0} {
  set io_ref [list -reference_pin [get_pins [lindex $io_ref_pins 0]]]
}

# Input delays on every port but the clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk {*}$io_ref -max $io_max $data_inputs
set_input_delay -clock clk {*}$io_ref -min $io_min $data_inputs

# Output delays on every port
set_output_delay -clock clk {*}$io_ref -max $io_max [all_outputs]
set_output_delay -clock clk {*}$io_ref -min $io_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# At the top, rst_ni clears the reset synchronizer at once and is released
# through it, and in scan mode the tester holds it steady, so no path from
# the port is timed. A unit on its own gets its reset from that synchronizer
# as a timed input.
if {[current_design] eq "kh_nvme"} {
  set_false_path -from [get_ports rst_ni]
}

# Keep the cells of the reset bypass in kh_rst_sync as they are
# Resizing or restructuring could bring back the hazard of a multiplexer.
# OpenSTA alone only times and has no set_dont_touch.
if {[llength [info commands set_dont_touch]] > 0} {
  set bypass_cells [get_cells -quiet -hierarchical *u_rst_sync*u_bypass_*]
  if {[llength $bypass_cells] == 0} {
    set bypass_cells [get_cells -quiet u_bypass_*]
  }
  if {[llength $bypass_cells] > 0} {
    set_dont_touch $bypass_cells
  }
}
