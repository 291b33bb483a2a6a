# Hierarchical cell count of one unit

# Run from the repository root:
#   KH_TOP=kh_cmdctx KH_DEFINES="-D KH_SMALL_BUILD" KH_OUT=stat.txt yosys -c syn/hier_stat.tcl
# then python3 syn/hier_stat.py stat.txt kh_cmdctx
yosys -import

set files [split [exec bash syn/flist.sh rtl/kh_nvme.f] "\n"]
set defines {}
if {[info exists ::env(KH_DEFINES)]} {
  set defines $::env(KH_DEFINES)
}

# Read the unit with its hierarchy and the macro stubs
yosys read_slang -D SYNTHESIS {*}$defines --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $::env(KH_TOP) {*}$files syn/asap7_stubs.sv
yosys setattr -unset init

# Map to generic gates without flattening, and count per module
yosys synth -top $::env(KH_TOP)
yosys tee -o $::env(KH_OUT) stat
