#!/usr/bin/env bash
# Synthesis and timing
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${KH_BUILD:-default}
cores=${NUM_CORES:-2}
out_root=$(mkdir -p "${BUILD_DIR:-build}/synth" && cd "${BUILD_DIR:-build}/synth" && pwd)
tops=("$@")
if [ ${#tops[@]} -eq 0 ]; then
  tops=(kh_nvme)
fi

fail() {
  echo "synth: error: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point to the OpenROAD flow"
command -v sta >/dev/null || fail "sta is not on PATH"
case "$build" in
  default | lean) ;;
  *) fail "KH_BUILD must be default or lean, not '$build'" ;;
esac

# Copy the RTL once, so that edits made during the run do not reach it
snapshot=$(mktemp -d "$out_root/rtl.XXXXXX")
trap 'rm -rf "$snapshot"' EXIT
cp -r "$root/rtl/." "$snapshot"
rtl_digest=$(cd "$snapshot" && find . -type f \( -name '*.sv' -o -name '*.f' \) -print0 | sort -z |
  xargs -0 sha256sum | sha256sum | cut -c1-12)
echo "synth: RTL copied (digest $rtl_digest)"

status=0
for top in "${tops[@]}"; do
  work="$out_root/${top}_$build"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$snapshot" "$work/rtl"
  nick="${top}_$build"
  log="$work/flow.log"
  echo "synth: $top, $build build, in $work"

  # Run the flow's synthesis step
  start=$(date +%s)
  if ! make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" \
    WORK_HOME="$work" NUM_CORES="$cores" synth >"$log" 2>&1; then
    tail -n 30 "$log" >&2
    echo "synth: error: the flow failed for $top, see $log" >&2
    status=1
    continue
  fi
  seconds=$(($(date +%s) - start))
  echo "synth: $top synthesized in $seconds s"

  # Time the netlist and gather the figures
  results="$work/results/asap7/$nick/base"
  reports="$work/reports/asap7/$nick/base"
  [ -f "$results/1_2_yosys.v" ] || fail "no netlist in $results"
  [ -f "$reports/synth_stat.txt" ] || fail "no synth_stat.txt in $reports"
  if ! KH_TOP="$top" KH_NETLIST="$results/1_2_yosys.v" KH_SDC="$root/syn/kh_nvme.sdc" \
    KH_STAT="$reports/synth_stat.txt" KH_OUT="$work" KH_RTL_DIGEST="$rtl_digest" \
    KH_BUILD="$build" KH_SECONDS="$seconds" \
    KH_LIBS="$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" WORK_HOME="$work" \
      print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
    sta -no_init -no_splash -exit "$root/syn/synth_report.tcl" >"$work/sta.log" 2>&1; then
    tail -n 30 "$work/sta.log" >&2
    echo "synth: error: timing report failed for $top, see $work/sta.log" >&2
    status=1
    continue
  fi
  # Check every section of the summary
  for key in cells flops "clock gates" macros area "setup wns" "setup tns" "failing ends" "worst paths"; do
    grep -q "^$key " "$work/summary.txt" || fail "summary of $top has no '$key' line"
  done
  cat "$work/summary.txt"
done

exit $status
