#!/usr/bin/env bash
# Murphi protocol model runs
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
base=${BUILD_DIR:-build}
case $base in
  /*) ;;
  *) base=$root/$base ;;
esac
build=$base/model
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIME_LIMIT:-300}
only=${MODEL_ONLY:-}

# Each run: name, model, constant overrides, expected result and, last, the
# deadlock check if not stuttering. A run that expects a counterexample names
# a pattern that its first error must match.
runs=(
  "queue_base|queue_protocol||pass"
  "queue_progress|queue_protocol|ALLOW_RESET=false ALLOW_DELETE=false|pass"
  "queue_two_cq|queue_protocol|QUEUES=2 CQ_ENTRIES=2 CIDS=2 PAGES=1 FETCH_SLOTS=2 ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false HOST_HOLDS_CQ0=true|pass"
  "queue_two_cq_no_credit|queue_protocol|QUEUES=2 CQ_ENTRIES=2 CIDS=2 PAGES=1 FETCH_SLOTS=2 ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false HOST_HOLDS_CQ0=true FETCH_CREDIT=false|deadlock"
  "queue_two_cq_no_credit_live|queue_protocol|QUEUES=2 SQ_ENTRIES=2 CQ_ENTRIES=2 TAGS=1 CIDS=1 FETCH_MAX=1 PAGES=1 FETCH_SLOTS=2 ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false HOST_HOLDS_CQ0=true FETCH_CREDIT=false|liveness property \"every command of the last queue can complete\" violated|off"
  "queue_count_at_tag|queue_protocol|COUNT_FROM_GRANT=false ALLOW_RESET=false ALLOW_BAD_DOORBELL=false|SQ delete completed while the controller holds a command of it"
  "queue_head_at_grant|queue_protocol|HEAD_ON_DATA=false SQ_ENTRIES=4 CQ_ENTRIES=4 CIDS=5 TAGS=1 PAGES=1 ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false|host overwrote an SQ entry the controller has not read"
  "queue_track_at_issue|queue_protocol|TRACK_ON_ACCEPT=false ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false|completion entry visible before its data"
  "queue_no_grant_mask|queue_protocol|MASK_AT_GRANT=false FETCH_SLOTS=2 ALLOW_RESET=false ALLOW_DELETE=false ALLOW_BAD_DOORBELL=false|SQ fetch read an entry that is not new"
  "cpl_base|cpl_pipeline||pass"
  "cpl_posted_tail_room|cpl_pipeline|ROOM_FROM_RESERVED_TAIL=false|completion overwrote an entry the host has not released"
  "cpl_tag_at_retire|cpl_pipeline|TAG_ON_WRITE_RESPONSE=false|staging entry overwritten by a reused tag"
  "cpl_awid_per_burst|cpl_pipeline|ONE_AWID_PER_CQ=false|interrupt event sent before an earlier entry of its CQ is visible"
)

if ! command -v rumur >/dev/null 2>&1; then
  echo "model: FAIL rumur is not installed (apt package rumur)"
  exit 1
fi
mkdir -p "$build"

# Apply constant overrides to a copy of the model
make_variant() {
  local source=$1 target=$2 overrides=$3 pair name value
  cp "$source" "$target"
  for pair in $overrides; do
    name=${pair%%=*}
    value=${pair#*=}
    if ! grep -Eq "^  $name: [^;]+;" "$target"; then
      echo "model: FAIL constant $name not found in $source"
      return 1
    fi
    sed -Ei "s/^(  $name:) [^;]+;/\1 $value;/" "$target"
  done
}

# Pull the first error out of a verifier log
first_error() {
  local log=$1
  if grep -q "error trace for the error" "$log"; then
    grep -m1 -A2 "error trace for the error" "$log" | sed -n 3p | sed 's/^[[:space:]]*//'
  else
    grep -m1 -E "violated|not hit|deadlock" "$log" | sed 's/^[[:space:]]*//;s/:$//'
  fi
}

failures=0
summary=()
for run in "${runs[@]}"; do
  IFS='|' read -r name model overrides expect deadlock <<<"$run"
  deadlock=${deadlock:-stuttering}
  if [ -n "$only" ] && [[ " $only " != *" $name "* ]]; then
    continue
  fi
  echo "model: $name: generating verifier"
  variant=$build/$name.m
  if ! make_variant "$root/model/$model.m" "$variant" "$overrides"; then
    failures=$((failures + 1))
    summary+=("$name|FAIL|-|-|override failed")
    continue
  fi

  # Generate and compile, one thread for a repeatable shortest counterexample
  run_threads=$threads
  [ "$expect" = pass ] || run_threads=1
  if ! rumur --threads "$run_threads" --deadlock-detection "$deadlock" \
      --output "$build/$name.c" "$variant" >"$build/$name.rumur.log" 2>&1; then
    cat "$build/$name.rumur.log"
    failures=$((failures + 1))
    summary+=("$name|FAIL|-|-|rumur failed")
    continue
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
      >"$build/$name.cc.log" 2>&1; then
    cat "$build/$name.cc.log"
    failures=$((failures + 1))
    summary+=("$name|FAIL|-|-|compile failed")
    continue
  fi

  # Check
  echo "model: $name: checking (limit ${limit}s)"
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$build/$name.log" | tail -1 | tr -dc '0-9')
  states=${states:--}

  if [ "$status" -eq 124 ]; then
    verdict=FAIL
    detail="did not finish in ${limit}s"
  elif grep -q "No error found" "$build/$name.log"; then
    if [ "$expect" = pass ]; then
      verdict=PASS
      detail="no error"
    else
      verdict=FAIL
      detail="expected counterexample not found: $expect"
    fi
  elif grep -q "error(s) found" "$build/$name.log"; then
    found=$(first_error "$build/$name.log")
    if [ "$expect" != pass ] && grep -qF "$expect" <<<"$found"; then
      verdict=PASS
      detail="counterexample found: $found"
    else
      verdict=FAIL
      detail="error: $found"
    fi
  else
    verdict=FAIL
    detail="verifier ended without a result (exit $status)"
  fi

  [ "$verdict" = PASS ] || failures=$((failures + 1))
  echo "model: $name: $verdict, $states states, ${seconds}s, $detail"
  summary+=("$name|$verdict|$states|${seconds}s|$detail")
done

echo
echo "model results (logs and traces in $build)"
printf '%-28s %-6s %12s %8s  %s\n' run result states time detail
for line in "${summary[@]}"; do
  IFS='|' read -r name verdict states seconds detail <<<"$line"
  printf '%-28s %-6s %12s %8s  %s\n' "$name" "$verdict" "$states" "$seconds" "$detail"
done

if [ "$failures" -ne 0 ]; then
  echo "model: FAIL ($failures run(s) did not give the expected result)"
  exit 1
fi
echo "model: PASS"
