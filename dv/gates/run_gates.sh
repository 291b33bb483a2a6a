#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${KH_BUILD:-default}
jobs=${KH_BUILD_JOBS:-2}
test_name=${GATES_TEST:-io_basic}
build_limit=${GATES_BUILD_TIMEOUT:-14400}
out_root=$(mkdir -p "${BUILD_DIR:-build}" && cd "${BUILD_DIR:-build}" && pwd)
synth_root="$out_root/synth"
units=(kh_regs kh_buf kh_dmard kh_cmdctx kh_ptrwalk kh_media kh_cpl kh_sqarb kh_irq kh_dmawr kh_pi kh_pm)
checks=("$@")
if [ ${#checks[@]} -eq 0 ]; then
  checks=(reset test)
fi

fail() {
  echo "gates: error: $*" >&2
  exit 1
}

case "$build" in
  default | lean | small) ;;
  *) fail "KH_BUILD must be default, lean or small, not '$build'" ;;
esac

# Check the tools and the cell models
command -v verilator >/dev/null || fail "verilator is not on PATH"
command -v iverilog >/dev/null || fail "iverilog is not on PATH"
command -v vvp >/dev/null || fail "vvp is not on PATH"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
models=()
for group in AO_RVT_TT_201020 OA_RVT_TT_201020 INVBUF_RVT_TT_201020 SIMPLE_RVT_TT_201020 SEQ_RVT_TT_220101; do
  file="$cells/asap7sc7p5t_$group.v"
  [ -f "$file" ] || fail "no ASAP7 cell models $file"
  models+=("$file")
done
rams="$root/dv/unit/common/fakeram7_models.sv"
[ -f "$rams" ] || fail "no fakeram7 models $rams"

# Find the netlist: the stitched one of make synth, or the flat one of make synth or make pnr
netlist_dir=${GATES_DIR:-}
if [ -z "$netlist_dir" ]; then
  for candidate in "$synth_root/kh_nvme_$build" "$synth_root/pnr_kh_nvme_$build"; do
    if [ -f "$candidate/glue.v" ] || [ -n "$(find "$candidate/results" -path '*/base/1_2_yosys.v' 2>/dev/null)" ]; then
      netlist_dir=$candidate
      break
    fi
  done
  [ -n "$netlist_dir" ] || fail "no netlist of kh_nvme in the $build build below $synth_root, run make synth or make pnr"
fi
[ -d "$netlist_dir" ] || fail "no netlist folder $netlist_dir"
netlists=()
if [ -f "$netlist_dir/glue.v" ]; then
  netlists+=("$netlist_dir/glue.v")
  for unit in "${units[@]}"; do
    file="$(dirname "$netlist_dir")/${unit}_$build/results/asap7/${unit}_$build/base/1_2_yosys.v"
    [ -f "$file" ] || fail "no netlist of $unit at $file"
    netlists+=("$file")
  done
  echo "gates: stitched netlist of $build build, glue and ${#units[@]} units"
else
  mapfile -t found < <(find "$netlist_dir/results" -path '*/base/1_2_yosys.v' 2>/dev/null | sort)
  [ ${#found[@]} -eq 1 ] || fail "expected one 1_2_yosys.v below $netlist_dir/results, found ${#found[@]}"
  netlists+=("${found[0]}")
  echo "gates: flat netlist ${found[0]#"$out_root"/}"
fi
grep -q "^module kh_nvme(" "${netlists[@]}" || fail "no module kh_nvme in the netlist"

# Name the RTL that each part was synthesized from
digests=()
for file in "${netlists[@]}"; do
  summary="$(dirname "$file")/summary.txt"
  [ -f "$summary" ] || summary="$(dirname "$file")/../../../../summary.txt"
  digest=$(sed -n 's/^rtl digest *//p' "$summary" 2>/dev/null || true)
  digests+=("${digest:-unknown}")
done
echo "gates: RTL digest $(printf '%s\n' "${digests[@]}" | sort -u | paste -sd, -)"
work="$out_root/gates/$build"
mkdir -p "$work"

# Count the cells of the netlist
cell_count=$(cat "${netlists[@]}" | grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' || true)
echo "gates: $cell_count standard cells in the netlist"

status=0

# Run from unknown state through reset in Icarus
run_reset() {
  local log="$work/reset.log"
  echo "gates: reset check in Icarus, log in $log"
  if ! timeout "$build_limit" iverilog -g2012 -o "$work/reset.vvp" -s tb_gates_reset "$root/dv/gates/tb_gates_reset.sv" \
    "$rams" "${models[@]}" "${netlists[@]}" >"$work/reset_build.log" 2>&1; then
    tail -n 20 "$work/reset_build.log" >&2
    echo "gates: reset check: FAIL, the netlist did not compile, or took over $build_limit s"
    return 1
  fi
  local start
  start=$(date +%s)
  if ! timeout "${GATES_RESET_TIMEOUT:-3600}" vvp -n "$work/reset.vvp" >"$log" 2>&1; then
    tail -n 20 "$log" >&2
    echo "gates: reset check: FAIL, the simulation did not finish"
    return 1
  fi
  grep '^gates:' "$log"
  echo "gates: reset check ran in $(($(date +%s) - start)) s"
  if grep -qx "TEST PASSED" "$log"; then
    echo "gates: reset check: PASS"
  else
    echo "gates: reset check: FAIL"
    return 1
  fi
}

# Build the top-level harness around the netlist and run one test
run_test() {
  local obj="$work/obj" log="$work/test_$test_name.log"
  local defines=(-CFLAGS -DKH_GATES)
  [ "$build" = lean ] && defines+=(-CFLAGS -DKH_LEAN_BUILD)
  [ "$build" = small ] && defines+=(-CFLAGS -DKH_SMALL_BUILD)
  local sources=()
  local dir
  for dir in model bench tests; do
    sources+=("$root"/dv/top/"$dir"/*.cpp)
  done
  echo "gates: building the harness on the netlist in $obj"
  local start
  start=$(date +%s)
  if ! timeout "$build_limit" verilator --cc --exe --build --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
    --timescale 1ns/1ps -x-assign unique -x-initial unique --build-jobs "$jobs" \
    --MAKEFLAGS OPT_FAST=-O1 --MAKEFLAGS OPT_SLOW=-O0 --MAKEFLAGS OPT_GLOBAL=-O1 \
    -Mdir "$obj" --top-module kh_nvme -o Vkh_nvme \
    -CFLAGS -std=c++17 -CFLAGS "-I$root/dv/top/model" -CFLAGS "-I$root/dv/top/bench" \
    -CFLAGS "-I$root/dv/top/tests" "${defines[@]}" \
    "$rams" "${models[@]}" "${netlists[@]}" "${sources[@]}" >"$work/test_build.log" 2>&1; then
    tail -n 20 "$work/test_build.log" >&2
    echo "gates: test $test_name: FAIL, the netlist did not build, or took over $build_limit s"
    return 1
  fi
  echo "gates: harness built in $(($(date +%s) - start)) s, running $test_name"
  start=$(date +%s)
  local limit=${GATES_TEST_TIMEOUT:-3600} every=${GATES_REPORT:-300} pid rc=0
  timeout "$limit" "$obj/Vkh_nvme" "+test=$test_name" +verilator+rand+reset+2 \
    "+progress=${GATES_PROGRESS:-10000}" >"$log" 2>&1 &
  pid=$!

  # Report the last cycle reached while the test runs
  while kill -0 "$pid" 2>/dev/null; do
    sleep 5
    if [ $((($(date +%s) - start) % every)) -lt 5 ]; then
      echo "gates: $test_name after $(($(date +%s) - start)) s: $(grep '^\[' "$log" | tail -n 1)"
    fi
  done
  wait "$pid" || rc=$?
  if [ "$rc" = 124 ]; then
    tail -n 20 "$log" >&2
    echo "gates: test $test_name: FAIL, stopped after $limit s at: $(grep '^\[' "$log" | tail -n 1)"
    return 1
  elif [ "$rc" != 0 ]; then
    tail -n 20 "$log" >&2
    echo "gates: test $test_name: FAIL, exit status $rc, see $log"
    return 1
  fi
  echo "gates: $test_name ran in $(($(date +%s) - start)) s"
  if grep -qx "TEST PASSED" "$log"; then
    echo "gates: test $test_name: PASS"
  else
    tail -n 20 "$log" >&2
    echo "gates: test $test_name: FAIL, see $log"
    return 1
  fi
}

for check in "${checks[@]}"; do
  case "$check" in
    reset) run_reset || status=1 ;;
    test) run_test || status=1 ;;
    *) fail "unknown check '$check', use reset or test" ;;
  esac
done
exit $status
