#!/usr/bin/env bash
# Place and route

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-kh_irq}
build=${KH_BUILD:-default}
cores=${NUM_CORES:-2}
out_root=$(mkdir -p "${BUILD_DIR:-build}/synth" && cd "${BUILD_DIR:-build}/synth" && pwd)
work="$out_root/pnr_${top}_$build"
nick="${top}_$build"

fail() {
  echo "pnr: error: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point to the OpenROAD flow"
command -v openroad >/dev/null || fail "openroad is not on PATH"
case "$build" in
  default | lean | small) ;;
  *) fail "KH_BUILD must be default, lean or small, not '$build'" ;;
esac

# Check that every timing exception has a comment above it
sdc="$root/syn/kh_nvme.sdc"
exceptions='^[ \t]*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|set_clock_groups)'
bare=$(awk -v pattern="$exceptions" '
  /^[ \t]*#/ { reason = 1; next }
  /^[ \t]*(if|foreach) .*\{[ \t]*$/ { next }
  $0 ~ pattern { if (!reason) print FNR; next }
  { reason = 0 }' "$sdc")
[ -z "$bare" ] || fail "timing exceptions without a reason above them, lines $(echo $bare) of $sdc"

# Copy the RTL, so that edits made during the run do not reach it
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" WORK_HOME="$work")
source_line="RTL through the flow's own synthesis"

# Start from the stitched netlist of make synth when asked, because a flat
# synthesis of kh_nvme in the flow's Yosys step does not finish in hours
if [ "${PNR_FROM_SYNTH:-0}" != 0 ]; then
  [ "$top" = kh_nvme ] || fail "PNR_FROM_SYNTH takes the stitched netlist of kh_nvme only"
  stitched="$out_root/kh_nvme_$build"
  [ -f "$stitched/glue.v" ] || fail "no stitched netlist $stitched/glue.v, run make synth KH_BUILD=$build first"
  [ -f "$stitched/summary.txt" ] || fail "no summary of the stitched netlist in $stitched"
  netlists=("$stitched/glue.v")
  for unit in kh_regs kh_buf kh_dmard kh_cmdctx kh_ptrwalk kh_media kh_cpl kh_sqarb kh_irq kh_dmawr kh_pi kh_pm; do
    file="$out_root/${unit}_$build/results/asap7/${unit}_$build/base/1_2_yosys.v"
    [ -f "$file" ] || fail "no netlist of $unit at $file"
    netlists+=("$file")
  done
  mkdir -p "$work/netlist"
  cat "${netlists[@]}" >"$work/netlist/kh_nvme_stitched.v"
  digest=$(sed -n 's/^rtl digest *//p' "$stitched/summary.txt")
  source_line="stitched netlist of make synth, RTL digest $digest"
  echo "pnr: starting from the $source_line"
  flow+=(SYNTH_NETLIST_FILES="$work/netlist/kh_nvme_stitched.v")
fi

# Run the flow to the final database
echo "pnr: $top, $build build, in $work"
start=$(date +%s)
if ! "${flow[@]}" NUM_CORES="$cores" finish >"$work/flow.log" 2>&1; then
  tail -n 30 "$work/flow.log" >&2
  fail "the flow failed for $top, see $work/flow.log"
fi
echo "pnr: $top finished in $(($(date +%s) - start)) s"

# Count the router's violations
results="$work/results/asap7/$nick/base"
reports="$work/reports/asap7/$nick/base"
drc_report="$reports/5_route_drc.rpt"
[ -f "$drc_report" ] || fail "no router DRC report in $reports"
drc_count=$(grep -c "violation type" "$drc_report" || true)
route_log="$work/logs/asap7/$nick/base/5_2_route.log"
[ -f "$route_log" ] || fail "no router log $route_log"
route_count=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$route_log" | tail -n 1)
[ -n "$route_count" ] || fail "no final violation count in $route_log"
[ "$route_count" = "$drc_count" ] ||
  fail "the router log counts $route_count violations, $drc_report has $drc_count"

# Read the flow's own figures of the final design
metrics="$work/logs/asap7/$nick/base/6_report.json"
[ -f "$metrics" ] || fail "no final metrics $metrics"
figures=$(python3 - "$metrics" <<'PY'
import json, sys
data = json.load(open(sys.argv[1]))
keys = [("cells", "finish__design__instance__count__stdcell", "{:.0f}"),
        ("macros", "finish__design__instance__count__macros", "{:.0f}"),
        ("cell area", "finish__design__instance__area__stdcell", "{:.1f} um2"),
        ("macro area", "finish__design__instance__area__macros", "{:.1f} um2"),
        ("core area", "finish__design__core__area", "{:.1f} um2"),
        ("utilization", "finish__design__instance__utilization", "{:.3f}")]
for label, key, form in keys:
    if key not in data:
        sys.exit(f"no {key} in {sys.argv[1]}")
    print(f"{label:<15}" + form.format(float(data[key])))
PY
) || fail "the final metrics lack a figure"

# Time both corners on the extracted parasitics
libs() {
  "${flow[@]}" -s "print-$1_LIB_FILES" | sed -n "s/^$1_LIB_FILES: //p"
}
[ -f "$results/6_final.spef" ] || fail "no parasitics in $results"
KH_WC_LIBS="$(libs WC)" KH_BC_LIBS="$(libs BC)" KH_RESULTS="$results" KH_OUT="$work" \
  openroad -no_init -no_splash -exit "$root/syn/pnr_report.tcl" >"$work/sta.log" 2>&1 ||
  fail "timing report failed, see $work/sta.log"
[ -s "$work/slack.txt" ] || fail "no slack figures in $work/slack.txt"

# Judge the result
{
  echo "top            $top"
  echo "build          $build"
  echo "netlist        $source_line"
  echo "$figures"
  echo "router drc     $drc_count"
  cat "$work/slack.txt"
} | tee "$work/summary.txt"
status=0
[ "$drc_count" -eq 0 ] || {
  echo "pnr: $drc_count router DRC violations"
  status=1
}
ports=$(sed -n 's/^ports  *\([0-9]*\)$/\1/p' "$work/slack.txt")
bare=$(sed -n 's/^ports bare *\([0-9]*\).*/\1/p' "$work/slack.txt")
[ -n "$ports" ] && [ -n "$bare" ] || fail "no port delay count in $work/slack.txt"
[ "$ports" -gt 0 ] || fail "no signal ports found in the final design"
[ "$bare" -eq 0 ] || {
  echo "pnr: $bare ports without a minimum and a maximum delay"
  status=1
}
for key in "setup WC" "setup BC" "hold WC" "hold BC"; do
  slack=$(sed -n "s/^$key *\(-\?[0-9.]*\).*/\1/p" "$work/slack.txt")
  [ -n "$slack" ] || fail "no '$key' slack in $work/slack.txt"
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    echo "pnr: negative $key slack ($slack ps)"
    status=1
  fi
done
exit $status
