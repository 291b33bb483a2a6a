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

# Copy the RTL, so that edits made during the run do not reach it
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" WORK_HOME="$work")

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
  echo "router drc     $drc_count"
  cat "$work/slack.txt"
} | tee "$work/summary.txt"
status=0
[ "$drc_count" -eq 0 ] || {
  echo "pnr: $drc_count router DRC violations"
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
