#!/usr/bin/env bash
# Synthesis and timing
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${KH_BUILD:-default}
cores=${NUM_CORES:-2}
jobs=${SYNTH_JOBS:-1}
flat=${KH_FLAT:-0}
reuse=${SYNTH_REUSE:-0}
out_root=$(mkdir -p "${BUILD_DIR:-build}/synth" && cd "${BUILD_DIR:-build}/synth" && pwd)
units=(kh_regs kh_buf kh_dmard kh_cmdctx kh_ptrwalk kh_media kh_cpl kh_sqarb kh_irq kh_dmawr kh_pi kh_pm)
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
command -v yosys >/dev/null || fail "yosys is not on PATH"
case "$build" in
  default | lean | small) ;;
  *) fail "KH_BUILD must be default, lean or small, not '$build'" ;;
esac
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || fail "SYNTH_JOBS must be a positive number, not '$jobs'"

# Copy the RTL once, so that edits made during the run do not reach it
snapshot=$(mktemp -d "$out_root/rtl.XXXXXX")
trap 'rm -rf "$snapshot"' EXIT
cp -r "$root/rtl/." "$snapshot"
rtl_digest=$(cd "$snapshot" && find . -type f \( -name '*.sv' -o -name '*.f' \) -print0 | sort -z |
  xargs -0 sha256sum | sha256sum | cut -c1-12)
echo "synth: RTL copied (digest $rtl_digest)"

# Ask the flow for one of its variables
flow_var() {
  local top=$1 work=$2 name=$3
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" WORK_HOME="$work" \
    "print-$name" | sed -n "s/^$name: //p"
}

# Synthesize one top with the flow and time it alone
synth_one() {
  local top=$1
  local work="$out_root/${top}_$build"
  local nick="${top}_$build"
  local log="$work/flow.log"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$snapshot" "$work/rtl"
  echo "synth: $top, $build build, in $work"

  # Run the flow's synthesis step
  local start seconds
  start=$(date +%s)
  if ! make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_TOP="$top" KH_BUILD="$build" KH_RTL_DIR="$work/rtl" \
    WORK_HOME="$work" NUM_CORES="$cores" synth >"$log" 2>&1; then
    tail -n 30 "$log" >&2
    echo "synth: error: the flow failed for $top, see $log" >&2
    return 1
  fi
  seconds=$(($(date +%s) - start))
  echo "synth: $top synthesized in $seconds s"

  # Time the netlist and gather the figures
  local results="$work/results/asap7/$nick/base"
  local reports="$work/reports/asap7/$nick/base"
  [ -f "$results/1_2_yosys.v" ] || { echo "synth: error: no netlist in $results" >&2; return 1; }
  [ -f "$reports/synth_stat.txt" ] || { echo "synth: error: no synth_stat.txt in $reports" >&2; return 1; }
  if ! KH_TOP="$top" KH_NETLIST="$results/1_2_yosys.v" KH_SDC="$root/syn/kh_nvme.sdc" \
    KH_STAT="$reports/synth_stat.txt" KH_OUT="$work" KH_RTL_DIGEST="$rtl_digest" \
    KH_BUILD="$build" KH_SECONDS="$seconds" KH_LIBS="$(flow_var "$top" "$work" WC_LIB_FILES)" \
    sta -no_init -no_splash -exit "$root/syn/synth_report.tcl" >"$work/sta.log" 2>&1; then
    tail -n 30 "$work/sta.log" >&2
    echo "synth: error: timing report failed for $top, see $work/sta.log" >&2
    return 1
  fi
  # Check every section of the summary
  local key
  local -a keys=(cells flops "clock gates" macros area "setup wns" "setup tns" "failing ends" "worst paths")
  case "$top" in
    kh_rst_sync | kh_nvme) keys+=("reset bypass") ;;
  esac
  for key in "${keys[@]}"; do
    grep -q "^$key " "$work/summary.txt" || {
      echo "synth: error: summary of $top has no '$key' line" >&2
      return 1
    }
  done
  cat "$work/summary.txt"
}

# Run tops, SYNTH_JOBS at a time, and fail if any failed
run_tops() {
  local status=0 running=0 top
  local -a pids=()
  for top in "$@"; do
    synth_one "$top" &
    pids+=($!)
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n || status=1
      running=$((running - 1))
    fi
  done
  while [ "$running" -gt 0 ]; do
    wait -n || status=1
    running=$((running - 1))
  done
  return $status
}

# Synthesize the units apart, map the glue, and time the whole design at once
stitch() {
  local top=$1
  local work="$out_root/${top}_$build"
  local start seconds
  start=$(date +%s)
  if [ "$reuse" = 0 ]; then
    echo "synth: $top, $build build, units apart with $jobs at a time"
    run_tops "${units[@]}" || fail "a unit of $top failed"
  else
    echo "synth: $top, $build build, reusing the unit netlists in $out_root"
  fi

  # Map the glue with every unit as a black box
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$snapshot" "$work/rtl"
  local objects="$work/objects"
  mkdir -p "$objects"
  printf 'set_driving_cell %s\nset_load %s\n' "$(flow_var "$top" "$work" ABC_DRIVER_CELL)" \
    "$(flow_var "$top" "$work" ABC_LOAD_IN_FF)" >"$objects/abc.constr"
  local defines="-DSYNTHESIS"
  [ "$build" = lean ] && defines="$defines -DKH_LEAN_BUILD"
  [ "$build" = small ] && defines="$defines -DKH_SMALL_BUILD"
  local abc_script="$FLOW_HOME/scripts/abc_speed.script"
  [ "${ABC_AREA:-0}" != 0 ] && abc_script="$FLOW_HOME/scripts/abc_area.script"
  echo "synth: mapping the glue of $top"
  if ! TMPDIR=/tmp KH_TOP="$top" KH_UNITS="${units[*]}" KH_OUT="$work" \
    KH_FILES="$("$root/syn/flist.sh" "$work/rtl/kh_nvme.f" | tr '\n' ' ')" \
    KH_DEFINES="$defines" KH_LIBS="$(flow_var "$top" "$work" LIB_FILES)" \
    KH_DONT_USE="$(flow_var "$top" "$work" DONT_USE_CELLS)" KH_ABC_SCRIPT="$abc_script" \
    KH_ABC_CONSTR="$objects/abc.constr" KH_PERIOD=2083 \
    KH_TIEHI="$(flow_var "$top" "$work" TIEHI_CELL_AND_PORT)" \
    KH_TIELO="$(flow_var "$top" "$work" TIELO_CELL_AND_PORT)" \
    yosys -c "$root/syn/glue.tcl" >"$work/glue.log" 2>&1; then
    tail -n 30 "$work/glue.log" >&2
    fail "the glue of $top failed, see $work/glue.log"
  fi

  # Add up the areas of the units and the glue
  local netlists="$work/glue.v" area macro_area unit stat sum_line
  area=$(sed -n "s/^ *Chip area for \(top \)\{0,1\}module '[^']*': *\([0-9.]*\).*/\2/p" "$work/glue_stat.txt" | tail -n 1)
  [ -n "$area" ] || fail "no chip area in $work/glue_stat.txt"
  macro_area=0
  : >"$work/units.txt"
  for unit in "${units[@]}"; do
    local unit_work="$out_root/${unit}_$build"
    [ -f "$unit_work/summary.txt" ] || fail "no summary of $unit in $unit_work"
    grep -q "^rtl digest *$rtl_digest$" "$unit_work/summary.txt" ||
      echo "synth: warning: $unit was synthesized from other RTL than digest $rtl_digest" >&2
    netlists="$netlists $unit_work/results/asap7/${unit}_$build/base/1_2_yosys.v"
    sum_line=$(sed -n 's/^area *\([0-9.]*\) um2 (macros \([0-9.]*\) um2)/\1 \2/p' "$unit_work/summary.txt")
    [ -n "$sum_line" ] || fail "no area line in $unit_work/summary.txt"
    area=$(echo "$area ${sum_line% *}" | awk '{printf "%.1f", $1 + $2}')
    macro_area=$(echo "$macro_area ${sum_line#* }" | awk '{printf "%.1f", $1 + $2}')
    printf '%-12s %8s cells %7s flops %4s macros %10s um2 %6s s  %s, RTL %s\n' "$unit" \
      "$(sed -n 's/^cells *//p' "$unit_work/summary.txt")" \
      "$(sed -n 's/^flops *//p' "$unit_work/summary.txt")" \
      "$(sed -n 's/^macros *//p' "$unit_work/summary.txt")" "${sum_line% *}" \
      "$(sed -n 's/^synthesis *\([0-9]*\) s/\1/p' "$unit_work/summary.txt")" \
      "$(sed -n 's/^mapping *//p' "$unit_work/summary.txt")" \
      "$(sed -n 's/^rtl digest *//p' "$unit_work/summary.txt")" >>"$work/units.txt"
  done
  seconds=$(($(date +%s) - start))
  local mapping
  mapping=$(sed -n 's/.*s  \(ABC [a-z]* script\), RTL .*/\1/p' "$work/units.txt" | sort -u)
  [ "$(echo "$mapping" | wc -l)" = 1 ] || mapping="mixed, see units.txt"

  # Time the stitched netlist in one run
  echo "synth: timing the stitched $top"
  if ! KH_TOP="$top" KH_NETLISTS="$netlists" KH_SDC="$root/syn/kh_nvme.sdc" KH_OUT="$work" \
    KH_RTL_DIGEST="$rtl_digest" KH_BUILD="$build" KH_SECONDS="$seconds" KH_AREA="$area" \
    KH_MACRO_AREA="$macro_area" KH_MAPPING="$mapping" KH_LIBS="$(flow_var "$top" "$work" WC_LIB_FILES)" \
    sta -no_init -no_splash -exit "$root/syn/stitch_report.tcl" >"$work/sta.log" 2>&1; then
    tail -n 30 "$work/sta.log" >&2
    fail "timing report failed for the stitched $top, see $work/sta.log"
  fi
  local key
  for key in cells flops "clock gates" macros area unclocked "reset bypass" "setup wns" \
    "setup tns" "failing ends" "worst paths"; do
    grep -q "^$key " "$work/summary.txt" || fail "summary of $top has no '$key' line"
  done
  grep -q "^unclocked *0$" "$work/summary.txt" || fail "registers of $top without the clock"
  cat "$work/units.txt" "$work/summary.txt"
}

if [ "$flat" = 0 ] && [ "${tops[*]}" = kh_nvme ]; then
  stitch kh_nvme
else
  run_tops "${tops[@]}"
fi
