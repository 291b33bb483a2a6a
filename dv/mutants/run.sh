#!/usr/bin/env bash
# Mutant run
#
# Applies each row of the mutant table whose unit is enabled to its own copy
# of rtl/, runs the row's test against the copy and reports the fault as
# killed (the test failed), survived (the test passed) or not a kill (build
# error, time-out or crash). Survivors and non-kills fail the run unless the
# row carries a waiver.

set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

python="${PYTHON:-python3}"
build_dir="${BUILD_DIR:-build}"
source_root="${KH_MUTANT_ROOT:-$root}"
table="${KH_MUTANT_TABLE:-dv/mutants/table.tsv}"
units_file="${KH_MUTANT_UNITS:-dv/mutants/units.txt}"
test_table="${KH_TEST_TABLE:-dv/tests.txt}"
jobs="${KH_TEST_JOBS:-4}"
max_waivers=2
out="$build_dir/mutants"

for file in "$table" "$units_file" "$test_table"; do
  if [[ ! -f "$file" ]]; then
    echo "mutants: FAIL, $file is missing"
    exit 1
  fi
done

# Read the enabled units
mapfile -t units < <(sed -e 's/#.*//' -e 's/[[:space:]]//g' "$units_file" | grep -v '^$')
if [[ ${#units[@]} -eq 0 ]]; then
  echo "mutants: no unit is enabled yet in $units_file, so no mutant was run"
  exit 0
fi
echo "mutants: enabled units: ${units[*]}"

# Read the rows of the enabled units
ids=()
declare -A row_unit row_class row_file row_line row_old row_new row_test row_waiver
waivers=0
while IFS=$'\t' read -r id unit class file line old new test waiver extra; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  if [[ -z "$test" || -n "${extra:-}" ]]; then
    echo "mutants: FAIL, row $id does not have the nine columns of the table"
    exit 1
  fi
  [[ -n "${waiver:-}" ]] && waivers=$((waivers + 1))
  for enabled in "${units[@]}"; do
    if [[ "$unit" == "$enabled" ]]; then
      ids+=("$id")
      row_unit[$id]="$unit"
      row_class[$id]="$class"
      row_file[$id]="$file"
      row_line[$id]="$line"
      row_old[$id]="$old"
      row_new[$id]="$new"
      row_test[$id]="$test"
      row_waiver[$id]="${waiver:-}"
    fi
  done
done <"$table"

if ((waivers > max_waivers)); then
  echo "mutants: FAIL, $waivers rows carry a waiver, at most $max_waivers may"
  exit 1
fi
for enabled in "${units[@]}"; do
  found=0
  for id in "${ids[@]}"; do
    [[ "${row_unit[$id]}" == "$enabled" ]] && found=1
  done
  if ((found == 0)); then
    echo "mutants: FAIL, unit $enabled is enabled but has no rows in $table"
    exit 1
  fi
done
echo "mutants: ${#ids[@]} rows to run, $jobs at a time"

rm -rf "$out"
mkdir -p "$out"

# Share one compiler cache with make test, so that the Verilator runtime is
# compiled once for every copy
export CCACHE_DIR="${CCACHE_DIR:-$root/$build_dir/tests/ccache}"

# Run one test against one copy of rtl/ and print its status
run_test() {
  local work="$1" test="$2"
  local build=default name="$test"
  if [[ "$test" =~ ^(.*)\[(default|lean)\]$ ]]; then
    name="${BASH_REMATCH[1]}"
    build="${BASH_REMATCH[2]}"
  fi
  KH_TEST_JOBS=1 "$python" dv/run_tests.py --table "$test_table" --build "$build" \
    --build-dir "$work" --rtl-dir "$work/rtl" --results "$work/results.tsv" "$name" \
    >"$work/run_tests.log" 2>&1
  if [[ ! -s "$work/results.tsv" ]]; then
    echo "NO_RESULT"
  else
    cut -f2 "$work/results.tsv" | sort -u | tr '\n' ' ' | sed 's/ $//'
  fi
}

# Check that every test passes without a fault. The baselines run on rtl/
# itself, in the build folder and coverage builds of make test, so they reuse
# its builds when it has run.
declare -A baseline
for id in "${ids[@]}"; do
  test="${row_test[$id]}"
  [[ "$test" =~ \[(default|lean)\]$ ]] || test="$test[default]"
  baseline[$test]=1
done
mkdir -p "$out/baseline"
if [[ "$source_root" == "$root" ]]; then
  base_args=(--coverage --build-dir "$build_dir")
else
  cp -r "$source_root/rtl" "$out/baseline/rtl"
  base_args=(--build-dir "$out/baseline" --rtl-dir "$out/baseline/rtl")
fi
KH_TEST_JOBS="$jobs" "$python" dv/run_tests.py --table "$test_table" "${base_args[@]}" \
  --results "$out/baseline/results.tsv" "${!baseline[@]}" >"$out/baseline/run_tests.log" 2>&1
base_failed=0
for test in "${!baseline[@]}"; do
  status="$(awk -F'\t' -v label="$test" '$1 == label { print $2 }' "$out/baseline/results.tsv" 2>/dev/null)"
  echo "mutants: baseline $test: ${status:-NO_RESULT}"
  if [[ "$status" != "PASS" ]]; then
    base_failed=1
  fi
done
if ((base_failed)); then
  echo "mutants: FAIL, a test does not pass without a fault, so its faults cannot be judged"
  exit 1
fi

# Apply one row to its own copy and run its test
run_row() {
  local id="$1"
  local work="$out/$id"
  local file="${row_file[$id]}" line="${row_line[$id]}"
  mkdir -p "$work"
  cp -r "$source_root/rtl" "$work/rtl"
  local target="$work/$file"
  if [[ "$file" != rtl/* || ! -f "$target" ]]; then
    echo "ERROR file $file not found" >"$work/verdict"
    return
  fi
  local text
  text="$(sed -n "${line}p" "$target")"
  local trimmed="${text#"${text%%[![:space:]]*}"}"
  trimmed="${trimmed%"${trimmed##*[![:space:]]}"}"
  if [[ "$trimmed" != "${row_old[$id]}" ]]; then
    echo "ERROR old text not found on line $line" >"$work/verdict"
    return
  fi
  local indent="${text%%[![:space:]]*}"
  NEW_LINE="$indent${row_new[$id]}" LINE="$line" awk \
    'NR == ENVIRON["LINE"] { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$target" >"$target.new" && mv "$target.new" "$target"
  local status
  status="$(run_test "$work" "${row_test[$id]}")"
  case "$status" in
    FAIL | NO_PASS_LINE) echo "killed ($status)" >"$work/verdict" ;;
    PASS) echo "survived" >"$work/verdict" ;;
    *) echo "not a kill ($status)" >"$work/verdict" ;;
  esac
}

running=0
for id in "${ids[@]}"; do
  run_row "$id" &
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Report
killed=0
survived=0
errors=0
waived=0
index=0
for id in "${ids[@]}"; do
  index=$((index + 1))
  verdict="$(cat "$out/$id/verdict" 2>/dev/null || echo "ERROR no verdict")"
  note=""
  case "$verdict" in
    killed*) killed=$((killed + 1)) ;;
    *)
      if [[ -n "${row_waiver[$id]}" ]]; then
        waived=$((waived + 1))
        note=" (waived: ${row_waiver[$id]})"
      elif [[ "$verdict" == survived ]]; then
        survived=$((survived + 1))
      else
        errors=$((errors + 1))
      fi
      ;;
  esac
  printf 'mutants: [%2d/%d] %s %-7s %s:%s %s: %s%s\n' "$index" "${#ids[@]}" "$id" \
    "${row_class[$id]}" "${row_file[$id]}" "${row_line[$id]}" "${row_test[$id]}" "$verdict" "$note"
done

echo "mutants: $killed killed, $survived survived, $errors not a kill, $waived waived"
if ((survived + errors > 0)); then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"
