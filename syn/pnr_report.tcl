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

# Write the worst slack of each check and corner
set slack_file [open $::env(KH_OUT)/slack.txt w]
foreach corner {WC BC} {
  puts $slack_file [format "setup %s       %.1f ps" $corner [worst_slack -corner $corner -max]]
  puts $slack_file [format "hold %s        %.1f ps" $corner [worst_slack -corner $corner -min]]
}
close $slack_file

# Keep the worst paths for the designers
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -corner WC > $::env(KH_OUT)/timing_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -corner BC >> $::env(KH_OUT)/timing_paths.txt
