# Reset bypass structure check

# Find the one pin or input port that drives a net
proc kh_net_driver {net} {
  set drivers {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    lappend drivers [list pin $pin]
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "input"} {
      lappend drivers [list port $port]
    }
  }
  if {[llength $drivers] != 1} {
    error "reset bypass: net [get_full_name $net] has [llength $drivers] drivers"
  }
  return [lindex $drivers 0]
}

# Follow an input pin back through cells that only pass their one input
# Returns {port name} or {pin output_pin cell ref_name}.
proc kh_trace_back {pin pass_pattern} {
  for {set step 0} {$step < 64} {incr step} {
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] != 1} {
      error "reset bypass: pin [get_full_name $pin] is not connected"
    }
    lassign [kh_net_driver $net] kind object
    if {$kind eq "port"} {
      return [list port [get_full_name $object]]
    }
    set cell [get_cells -of_objects $object]
    set ref [get_property $cell ref_name]
    if {![regexp $pass_pattern $ref]} {
      return [list pin $object $cell $ref]
    }
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] != 1} {
      error "reset bypass: $ref [get_full_name $cell] has [llength $inputs] inputs"
    }
    set pin [lindex $inputs 0]
  }
  error "reset bypass: more than 64 buffers in a row"
}

# Check that the asynchronous pins of a flop take the reset port or a tie
proc kh_check_async {cell rst_port} {
  set on_reset 0
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    set name [get_property $pin lib_pin_name]
    if {$name ni {RESETN SETN RESET SET}} {
      continue
    }
    set root [kh_trace_back $pin {^(BUF|INV|HB)}]
    if {[lindex $root 0] eq "port" && [lindex $root 1] eq $rst_port} {
      incr on_reset
    } elseif {[lindex $root 0] ne "pin" || ![string match TIE* [lindex $root 3]]} {
      error "reset bypass: $name of [get_full_name $cell] is not driven by $rst_port or a tie cell"
    }
  }
  if {$on_reset == 0} {
    error "reset bypass: flop [get_full_name $cell] is not reset by $rst_port"
  }
}

# Check that a net is driven by OR(second synchronizer flop, AND(reset, test enable))
# Returns a one-line description of what was found.
proc kh_check_rst_bypass {net_name rst_port test_port} {
  set net [get_nets -quiet $net_name]
  if {[llength $net] != 1} {
    error "reset bypass: no net $net_name"
  }

  # Find the OR that drives the net through buffers only
  lassign [kh_net_driver $net] kind object
  if {$kind ne "pin"} {
    error "reset bypass: net $net_name is driven by port [get_full_name $object]"
  }
  set or_cell [get_cells -of_objects $object]
  set or_ref [get_property $or_cell ref_name]
  if {[regexp {^(BUF|HB)} $or_ref]} {
    set root [kh_trace_back [get_pins -of_objects $or_cell -filter "direction == input"] {^(BUF|HB)}]
    if {[lindex $root 0] ne "pin"} {
      error "reset bypass: net $net_name is buffered from port [lindex $root 1]"
    }
    set or_cell [lindex $root 2]
    set or_ref [lindex $root 3]
  }
  if {![string match OR2x* $or_ref]} {
    error "reset bypass: net $net_name is driven by $or_ref [get_full_name $or_cell], not by an OR2"
  }

  # Sort the two OR inputs into the flop and the AND
  set flop {}
  set and_cell {}
  foreach pin [get_pins -of_objects $or_cell -filter "direction == input"] {
    set root [kh_trace_back $pin {^(BUF|INV|HB)}]
    lassign $root kind object cell ref
    if {$kind eq "pin" && [regexp {^(DFF|ASYNC_DFF)} $ref] && $flop eq ""} {
      set flop $cell
    } elseif {$kind eq "pin" && [string match AND2x* $ref] && $and_cell eq ""} {
      set and_cell $cell
    } elseif {$kind eq "port"} {
      error "reset bypass: an input of the OR is port $object"
    } else {
      error "reset bypass: an input of the OR is $ref [get_full_name $cell]"
    }
  }
  if {$flop eq "" || $and_cell eq ""} {
    error "reset bypass: the OR does not take one flop and one AND2"
  }

  # The AND takes the reset and the test enable ports through buffers only
  set and_ports {}
  foreach pin [get_pins -of_objects $and_cell -filter "direction == input"] {
    set root [kh_trace_back $pin {^(BUF|HB)}]
    if {[lindex $root 0] ne "port"} {
      error "reset bypass: an input of the AND is [lindex $root 3] [get_full_name [lindex $root 2]]"
    }
    lappend and_ports [lindex $root 1]
  }
  if {[lsort $and_ports] ne [lsort [list $rst_port $test_port]]} {
    error "reset bypass: the AND takes [join $and_ports {, }], not $rst_port and $test_port"
  }

  # The flop is the second stage: reset by the port and loaded from a first
  # stage that is reset by the port too
  kh_check_async $flop $rst_port
  set data [get_pins -of_objects $flop -filter "lib_pin_name == D"]
  if {[llength $data] != 1} {
    error "reset bypass: flop [get_full_name $flop] has no single D pin"
  }
  set root [kh_trace_back $data {^(BUF|INV|HB)}]
  lassign $root kind object first ref
  if {$kind ne "pin" || ![regexp {^(DFF|ASYNC_DFF)} $ref]} {
    error "reset bypass: flop [get_full_name $flop] is not loaded from a first flop"
  }
  kh_check_async $first $rst_port

  return [format "%s %s of flop %s and %s %s of %s and %s" $or_ref [get_full_name $or_cell] \
    [get_full_name $flop] [get_property $and_cell ref_name] [get_full_name $and_cell] $rst_port $test_port]
}
