# Synthesis area and timing report

set top $::env(KH_TOP)
set out $::env(KH_OUT)

# Read the slow corner and the netlist
foreach lib $::env(KH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KH_NETLIST)
link_design $top
read_sdc $::env(KH_SDC)

# Check the structure of the reset bypass in the tops that hold it
source [file join [file dirname [info script]] rst_bypass.tcl]
set bypass_line {}
if {$top eq "kh_rst_sync"} {
  set bypass_line [kh_check_rst_bypass rst_no rst_ni test_en_i]
} elseif {$top eq "kh_nvme"} {
  set bypass_line [kh_check_rst_bypass rst_n rst_ni dft_test_en_i]
}

# Time data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Count cells, macros and clock gates
set cells [get_cells -hierarchical *]
set cell_count [llength $cells]
set macro_count 0
set gate_count 0
set flop_count 0
set macro_types {}
foreach cell $cells {
  set master [get_property $cell ref_name]
  if {[string match fakeram* $master] || [string match fakeregfile* $master]} {
    incr macro_count
    dict incr macro_types $master
  } elseif {[string match ICG* $master]} {
    incr gate_count
  } elseif {[string match DFF* $master] || [string match ASYNC_DFF* $master]} {
    incr flop_count
  }
}

# Take the areas from the Yosys statistics
set stat_file [open $::env(KH_STAT) r]
set stat [read $stat_file]
close $stat_file
if {![regexp {Chip area for (?:top )?module '[^']*': ([0-9.]+)} $stat -> chip_area]} {
  error "no chip area in $::env(KH_STAT)"
}
set macro_area 0.0
dict for {master count} $macro_types {
  set lib_cell [get_lib_cells */$master]
  set macro_area [expr {$macro_area + $count * [get_property $lib_cell area]}]
}

# Setup at the slow corner
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]

# Worst path between flops, which the port budget does not affect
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
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> $report_file

# List the worst paths
# A later search frees the path objects, so read them out at once.
set worst_lines {}
foreach path_end [find_timing_paths -path_delay max -sort_by_slack \
                    -group_path_count 10 -endpoint_path_count 1] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  lappend worst_lines [format "  %8.1f  %s -> %s" $slack $start $end]
}
if {[llength $worst_lines] == 0} {
  error "no timed paths in $top"
}

# Write the summary
set summary [open $out/summary.txt w]
puts $summary "top            $top"
puts $summary "build          $::env(KH_BUILD)"
puts $summary "rtl digest     $::env(KH_RTL_DIGEST)"
puts $summary "synthesis      $::env(KH_SECONDS) s"
if {[info exists ::env(ABC_AREA)] && $::env(ABC_AREA) ne "0"} {
  puts $summary "mapping        ABC area script"
} else {
  puts $summary "mapping        ABC speed script"
}
puts $summary "cells          $cell_count"
puts $summary "flops          $flop_count"
puts $summary "clock gates    $gate_count"
puts $summary "macros         $macro_count"
if {$bypass_line ne ""} {
  puts $summary "reset bypass   $bypass_line"
}
dict for {master count} $macro_types {
  puts $summary [format "  %-22s %d" $master $count]
}
puts $summary [format "area           %.1f um2 (macros %.1f um2)" $chip_area $macro_area]
puts $summary [format "setup wns      %.1f ps at WC" $wns]
puts $summary [format "setup tns      %.1f ps at WC" $tns]
puts $summary "failing ends   $failing"
puts $summary "flop to flop   $reg_line"
puts $summary "worst paths    slack ps, start, end"
foreach line $worst_lines {
  puts $summary $line
}
close $summary
puts "synth_report: done"
