#!/usr/bin/env bash
# Lint with Verilator and slang in both builds
#
# Usage: rtl/lint/lint.sh TOP SOURCE_ARGS...
# SOURCE_ARGS are passed to both tools, for example -F rtl/kh_nvme.f.

set -u
here="$(cd "$(dirname "$0")" && pwd)"
top="${1:?top module missing}"
shift
sources=("$@")
failed=0

# Check tools
for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: FAIL, $tool is not on PATH"
    exit 1
  fi
done

# Check sources
for ((i = 0; i < ${#sources[@]}; i++)); do
  item="${sources[$i]}"
  if [[ "$item" == -F || "$item" == -f ]]; then
    continue
  fi
  if [[ "$item" != -* && "$item" != +* && ! -f "$item" ]]; then
    echo "lint: FAIL, missing file $item"
    exit 1
  fi
done

run() {
  local label="$1"
  shift
  echo "lint: $label"
  if "$@"; then
    echo "lint: $label: PASS"
  else
    echo "lint: $label: FAIL"
    failed=1
  fi
}

run "verilator, default build, top $top" \
  verilator --lint-only -Wall --quiet --top-module "$top" "$here/verilator.vlt" "${sources[@]}"
run "verilator, lean build, top $top" \
  verilator --lint-only -Wall --quiet --top-module "$top" +define+KH_LEAN_BUILD "$here/verilator.vlt" \
  "${sources[@]}"
run "slang, default build, top $top" \
  slang -q --error-limit 50 -f "$here/slang.f" --top "$top" "${sources[@]}"
run "slang, lean build, top $top" \
  slang -q --error-limit 50 -f "$here/slang.f" --top "$top" -DKH_LEAN_BUILD "${sources[@]}"

if [[ $failed -ne 0 ]]; then
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"
