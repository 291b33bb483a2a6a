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

# Check what both checks need
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
rams="$root/dv/unit/common/fakeram7_models.sv"
[ -f "$rams" ] || fail "no fakeram7 models $rams"

# Check the tools and the PDK's cell models of the reset check
reset_missing=""
command -v iverilog >/dev/null || reset_missing+=" iverilog"
command -v vvp >/dev/null || reset_missing+=" vvp"
models=()
for group in AO_RVT_TT_201020 OA_RVT_TT_201020 INVBUF_RVT_TT_201020 SIMPLE_RVT_TT_201020 SEQ_RVT_TT_220101; do
  file="$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_$group.v"
  [ -f "$file" ] || reset_missing+=" $file"
  models+=("$file")
done

# Check the tools and the Liberty files of the test, the slow corner that synthesis maps to
test_missing=$reset_missing
command -v verilator >/dev/null || test_missing+=" verilator"
command -v yosys >/dev/null || test_missing+=" yosys"
[ -x /usr/bin/time ] || test_missing+=" /usr/bin/time"
clock_gate="$root/dv/gates/asap7_clock_gate.sv"
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  file="$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_$group"
  [ -f "$file" ] || test_missing+=" $file"
  libs+=("$file")
done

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
  if [ -n "$reset_missing" ]; then
    echo "gates: reset check: FAIL, missing:$reset_missing"
    return 1
  fi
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

# Stop a build when the machine runs short of memory
watch_memory() {
  local pid=$1 floor=$2 flag=$3 available
  while kill -0 "$pid" 2>/dev/null; do
    available=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
    if [ "$available" -lt "$floor" ]; then
      echo "$available" >"$flag"
      kill -- -"$pid" 2>/dev/null || true
      return
    fi
    sleep 10
  done
}

# Run one build step with a time-out and a memory floor, and report its time and peak memory
measured() {
  local step=$1 log=$2
  shift 2
  local times="$log.time" flag="$log.memory" pid watcher rc=0 elapsed peak
  rm -f "$times" "$flag"
  setsid timeout "$build_limit" /usr/bin/time -v -o "$times" "$@" >"$log" 2>&1 &
  pid=$!
  watch_memory "$pid" "${GATES_MIN_MEMORY:-3}" "$flag" &
  watcher=$!
  wait "$pid" || rc=$?
  kill "$watcher" 2>/dev/null || true
  wait "$watcher" 2>/dev/null || true
  elapsed=$(sed -n 's/^\s*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$times" 2>/dev/null || true)
  peak=$(sed -n 's/^\s*Maximum resident set size (kbytes): //p' "$times" 2>/dev/null || true)
  echo "gates: $step took ${elapsed:-an unknown time} (h:mm:ss or m:ss), largest process ${peak:-unknown} kB"
  if [ -f "$flag" ]; then
    echo "gates: test $test_name: FAIL, $step stopped when available memory fell to $(cat "$flag") GB"
    return 1
  fi
  if [ "$rc" != 0 ]; then
    tail -n 20 "$log" >&2
    echo "gates: test $test_name: FAIL, $step failed or took over $build_limit s, see $log"
    return 1
  fi
}

# Build the top-level harness around the netlist and run one test
run_test() {
  local obj="$work/obj" log="$work/test_$test_name.log" cells="$work/cells.v"
  local defines=(-CFLAGS -DKH_GATES)
  [ "$build" = lean ] && defines+=(-CFLAGS -DKH_LEAN_BUILD)
  [ "$build" = small ] && defines+=(-CFLAGS -DKH_SMALL_BUILD)
  local sources=()
  local dir
  for dir in model bench tests; do
    sources+=("$root"/dv/top/"$dir"/*.cpp)
  done
  if [ -n "$test_missing" ]; then
    echo "gates: test $test_name: FAIL, missing:$test_missing"
    return 1
  fi

  # Let Yosys write the logic of every cell from Liberty, all but the clock gates, which have a state table
  echo "gates: writing the cell models from Liberty to $cells"
  if ! yosys -q -l "$work/cells.log" -p "read_liberty -ignore_miss_func ${libs[*]}; write_verilog -noattr $cells" \
    >/dev/null 2>&1; then
    tail -n 20 "$work/cells.log" >&2
    echo "gates: test $test_name: FAIL, Yosys could not read the Liberty files"
    return 1
  fi
  echo "gates: $(grep -c '^module' "$cells") cell models, and the clock gate from $(basename "$clock_gate")"

  # Rename the cells in groups of at most GATES_GROUP instances of one type
  # Verilator's inlining time grows much faster than the instance count of one module, so each group of a type gets
  # its own copy of that cell model. The clock gate is left as it is.
  local copies="$work/netlist" group=${GATES_GROUP:-1000}
  rm -rf "$copies"
  mkdir -p "$copies"
  awk -v group="$group" -v dir="$copies" '
    FNR == NR {
      if (/^module /) { name = $2; sub(/\(.*/, "", name) }
      model[name] = model[name] $0 "\n"
      next
    }
    FNR == 1 { part = dir "/part" ++parts ".v" }
    /^ +[A-Za-z0-9_]+_ASAP7_75t_R / && ($1 in model) {
      seen = count[$1]++
      copy = $1 "_" int(seen / group)
      used[copy] = $1
      sub(/[A-Za-z0-9_]+_ASAP7_75t_R /, copy " ")
    }
    { print > part }
    END {
      for (copy in used) {
        text = model[used[copy]]
        sub("module " used[copy] "\\(", "module " copy "(", text)
        printf "%s", text > dir "/cells.v"
      }
    }' "$cells" "${netlists[@]}" || {
    echo "gates: test $test_name: FAIL, the cells of the netlist could not be renamed"
    return 1
  }
  local sources_netlist=("$copies"/*.v)
  echo "gates: $(grep -c '^module' "$copies/cells.v") cell models for groups of up to $group instances"

  # Convert the netlist, then compile it one file at a time to bound the compiler's memory
  echo "gates: building the harness on the netlist in $obj"
  rm -rf "$obj"
  local start
  start=$(date +%s)
  measured "conversion" "$work/test_convert.log" verilator --cc --exe --no-timing --output-groups 0 \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -x-assign unique -x-initial unique \
    -Mdir "$obj" --top-module kh_nvme -o Vkh_nvme \
    -CFLAGS -std=c++17 -CFLAGS "-I$root/dv/top/model" -CFLAGS "-I$root/dv/top/bench" \
    -CFLAGS "-I$root/dv/top/tests" "${defines[@]}" \
    --stats "$rams" "$clock_gate" "${sources_netlist[@]}" "${sources[@]}" || return 1
  echo "gates: $(find "$obj" -name '*.cpp' | wc -l) C++ files, $(du -sm "$obj" | cut -f1) MB"
  measured "compilation" "$work/test_compile.log" make -C "$obj" -f Vkh_nvme.mk -j "$jobs" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 Vkh_nvme || return 1
  if [ ! -x "$obj/Vkh_nvme" ]; then
    echo "gates: test $test_name: FAIL, no harness binary $obj/Vkh_nvme"
    return 1
  fi
  echo "gates: harness built in $(($(date +%s) - start)) s, running $test_name"
  start=$(date +%s)
  local limit=${GATES_TEST_TIMEOUT:-3600} every=${GATES_REPORT:-300} pid rc=0
  timeout "$limit" "$obj/Vkh_nvme" "+test=$test_name" +verilator+rand+reset+2 "+verilator+seed+${GATES_SEED:-1}" \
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
