# Top-level glue synthesis

# Map kh_nvme with every unit left as a black box, so that the unit netlists
# from the flow can be linked under it. Mapping follows the flow's synth step:
# the same libraries, dont_use list, flop mapping and ABC script.
yosys -import

set top $::env(KH_TOP)
set units $::env(KH_UNITS)
set out $::env(KH_OUT)

# Read the cell libraries as black boxes
foreach lib $::env(KH_LIBS) {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# Read the design with its hierarchy
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top]
foreach define $::env(KH_DEFINES) {
  lappend slang_args $define
}
yosys read_slang {*}$slang_args {*}$::env(KH_FILES)
yosys setattr -unset init

# Turn each unit into a black box under its own name
foreach unit $units {
  set found {}
  foreach name [split [tee -q -s result.string select -list "$unit\$$top.*"] "\n"] {
    set module [lindex [split [string trim $name] /] 0]
    if {$module ne "" && [lsearch -exact $found $module] < 0} {
      lappend found $module
    }
  }
  if {[llength $found] != 1} {
    error "glue: expected one instance of $unit under $top, found '$found'"
  }
  set elaborated [lindex $found 0]
  yosys blackbox $elaborated
  yosys chtype -set $unit "t:$elaborated"
  yosys rename $elaborated $unit
}
yosys hierarchy -check -top $top

# Map the glue as the flow does
yosys synth -top $top -flatten -noabc
yosys rename -wire
yosys opt -purge
set dont_use {}
foreach cell $::env(KH_DONT_USE) {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $::env(KH_LIBS) {
  lappend lib_args -liberty $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt
yosys setundef -zero
yosys abc -script $::env(KH_ABC_SCRIPT) {*}$lib_args {*}$dont_use \
  -constr $::env(KH_ABC_CONSTR) -D $::env(KH_PERIOD)
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell {*}$::env(KH_TIEHI) -locell {*}$::env(KH_TIELO)

# Report and write the netlist
yosys tee -o $out/glue_stat.txt stat {*}$lib_args
yosys check -assert -mapped
yosys write_verilog -noattr -nohex -nodec $out/glue.v
