# Whole-design timing of the stitched netlist

set top $::env(KH_TOP)
set out $::env(KH_OUT)

# Read the slow corner, every unit netlist and the glue
foreach lib $::env(KH_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(KH_NETLISTS) {
  puts "stitch: reading $netlist"
  read_verilog $netlist
}
link_design $top
read_sdc $::env(KH_SDC)
puts "stitch: linked $top"

# Check the structure of the reset bypass
source [file join [file dirname [info script]] rst_bypass.tcl]
set bypass_line [kh_check_rst_bypass rst_n rst_ni dft_test_en_i]
puts "stitch: reset bypass is $bypass_line"

# Time data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Take the synchronized reset as ideal, with no delay and a short slew at its
# driver. It reaches about 45,000 pins and is buffered as a tree at
# placement, so its unbuffered load before placement would only hide the
# logic on the paths it starts.
set reset_nets [get_nets -quiet rst_n]
if {[llength $reset_nets] != 1} {
  error "no net rst_n at the top of $top"
}
set reset_driver [get_pins -quiet -of_objects $reset_nets -filter "direction == output"]
if {[llength $reset_driver] != 1} {
  error "net rst_n of $top has no single driver"
}
set reset_inputs [get_pins -of_objects [get_cells -of_objects $reset_driver] -filter "direction == input"]
set_assigned_delay -cell -from $reset_inputs -to $reset_driver 0
set_assigned_transition 20 $reset_driver

# Count cells, flops, clock gates and macros
set cell_count 0
set flop_count 0
set gate_count 0
set macro_count 0
foreach cell [get_cells -hierarchical *] {
  set master [get_property $cell ref_name]
  if {[string match kh_* $master]} {
    continue
  }
  incr cell_count
  if {[string match fakeram* $master] || [string match fakeregfile* $master]} {
    incr macro_count
  } elseif {[string match ICG* $master]} {
    incr gate_count
  } elseif {[string match DFF* $master] || [string match ASYNC_DFF* $master]} {
    incr flop_count
  }
}

# Every register must be clocked by clk through its clock gate
set unclocked [expr {[llength [all_registers]] - [llength [all_registers -clock clk]]}]

# Setup at the slow corner
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]

# Worst paths between flops, which no port budget affects
set reg_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -endpoint_path_count 1]
if {[llength $reg_paths] == 0} {
  error "no path between flops in $top"
}
set reg_end [lindex $reg_paths 0]
set reg_line [format "%.1f ps, %s -> %s" [get_property $reg_end slack] \
  [get_full_name [get_property $reg_end startpoint]] \
  [get_full_name [get_property $reg_end endpoint]]]

# Write the full reports
set report_file $out/timing_paths.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew input_pins} -digits 1 > $report_file
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -digits 1 >> $report_file
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> $report_file

# List the worst paths
# A later search frees the path objects, so read them out at once.
proc path_lines {paths} {
  set lines {}
  foreach path_end $paths {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    lappend lines [format "  %8.1f  %s -> %s" $slack $start $end]
  }
  return $lines
}
set worst_lines [path_lines [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count 10 -endpoint_path_count 1]]
if {[llength $worst_lines] == 0} {
  error "no timed paths in $top"
}
set reg_lines [path_lines [find_timing_paths -path_delay max -sort_by_slack \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1]]

# Write the summary
set summary [open $out/summary.txt w]
puts $summary "top            $top (units stitched)"
puts $summary "build          $::env(KH_BUILD)"
puts $summary "rtl digest     $::env(KH_RTL_DIGEST)"
puts $summary "synthesis      $::env(KH_SECONDS) s"
if {[info exists ::env(KH_MAPPING)]} {
  puts $summary "mapping        $::env(KH_MAPPING)"
} else {
  puts $summary "mapping        not given, see the unit summaries"
}
puts $summary "cells          $cell_count"
puts $summary "flops          $flop_count"
puts $summary "clock gates    $gate_count"
puts $summary "macros         $macro_count"
puts $summary "area           $::env(KH_AREA) um2 (macros $::env(KH_MACRO_AREA) um2)"
puts $summary "unclocked      $unclocked"
puts $summary "reset bypass   $bypass_line"
puts $summary [format "setup wns      %.1f ps at WC" $wns]
puts $summary [format "setup tns      %.1f ps at WC" $tns]
puts $summary "failing ends   $failing"
puts $summary "flop to flop   $reg_line"
puts $summary "worst paths    slack ps, start, end"
foreach line $worst_lines {
  puts $summary $line
}
puts $summary "worst flop to flop paths"
foreach line $reg_lines {
  puts $summary $line
}
close $summary
puts "stitch: done"
