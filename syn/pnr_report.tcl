# Routed timing at both corners

set results $::env(KH_RESULTS)

# Read both corners, the routed design and its parasitics
define_corners WC BC
foreach lib $::env(KH_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(KH_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Collect the delays that the final constraints set on each port
set port_delays [dict create]
set sdc_file [open $results/6_final.sdc r]
foreach line [split [read $sdc_file] "\n"] {
  if {[regexp {^set_(input|output)_delay .*-(min|max) .*\[get_ports \{([^\}]+)\}\]} $line -> dir kind ports]} {
    foreach port $ports {
      dict lappend port_delays $port $kind
    }
  }
}
close $sdc_file

# Find the signal ports without a minimum or a maximum delay
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set port_count 0
set bare_ports {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name in $clock_ports} {
    continue
  }
  incr port_count
  set kinds [expr {[dict exists $port_delays $name] ? [dict get $port_delays $name] : {}}]
  if {"min" ni $kinds || "max" ni $kinds} {
    lappend bare_ports $name
  }
}

# Write the worst slack of each check and corner
set slack_file [open $::env(KH_OUT)/slack.txt w]
foreach corner {WC BC} {
  puts $slack_file [format "setup %s       %.1f ps" $corner [worst_slack -corner $corner -max]]
  puts $slack_file [format "hold %s        %.1f ps" $corner [worst_slack -corner $corner -min]]
}
puts $slack_file [format "ports          %d" $port_count]
puts $slack_file [format "ports bare     %d %s" [llength $bare_ports] [lrange $bare_ports 0 9]]
close $slack_file

# Keep the worst paths for the designers
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -corner WC > $::env(KH_OUT)/timing_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -corner BC >> $::env(KH_OUT)/timing_paths.txt
