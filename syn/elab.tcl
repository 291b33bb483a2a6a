# Elaboration checks

set top $::env(KH_ELAB_TOP)
set sources $::env(KH_ELAB_SOURCES)
set json $::env(KH_ELAB_JSON)
set stubs [file join [file dirname [info script]] asap7_stubs.sv]

# Read the design with the cell and macro blackboxes
yosys log "KH_ELAB read $top"
yosys read_slang -DSYNTHESIS {*}$sources $stubs --top $top
yosys hierarchy -top $top
yosys proc

# Flatten so that loops through instances show up
yosys flatten
yosys opt_clean

# Write the netlist for the latch, undriven and driver checks
yosys write_json $json

# Find combinational loops
yosys log "KH_ELAB scc"
yosys scc

# Find loops, undriven and multiply driven nets
yosys log "KH_ELAB check"
yosys check -assert
yosys log "KH_ELAB done"
