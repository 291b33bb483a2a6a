#!/usr/bin/env bash
# Lint with Verilator and slang in both builds
#
# Usage: rtl/lint/lint.sh TOP SOURCE_ARGS...
# SOURCE_ARGS are passed to both tools, for example -F rtl/kh_nvme.f.
# KH_SIZE=small lints the layout size (KH_SMALL_BUILD) instead.

set -u
here="$(cd "$(dirname "$0")" && pwd)"
top="${1:?top module missing}"
shift
sources=("$@")
failed=0
size="${KH_SIZE:-full}"
verilator_extra=()
slang_extra=()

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

# Select the layout size
case "$size" in
  full) ;;
  small)
    verilator_extra=(+define+KH_SMALL_BUILD "$here/verilator_small.vlt")
    slang_extra=(-DKH_SMALL_BUILD -Wno-port-width-trunc)
    ;;
  *)
    echo "lint: FAIL, KH_SIZE must be full or small, not '$size'"
    exit 1
    ;;
esac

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

run "verilator, default build, $size size, top $top" \
  verilator --lint-only -Wall --quiet --top-module "$top" "$here/verilator.vlt" "${verilator_extra[@]}" \
  "${sources[@]}"
run "verilator, lean build, $size size, top $top" \
  verilator --lint-only -Wall --quiet --top-module "$top" +define+KH_LEAN_BUILD "$here/verilator.vlt" \
  "${verilator_extra[@]}" "${sources[@]}"
run "slang, default build, $size size, top $top" \
  slang -q --error-limit 50 -f "$here/slang.f" --top "$top" "${slang_extra[@]}" "${sources[@]}"
run "slang, lean build, $size size, top $top" \
  slang -q --error-limit 50 -f "$here/slang.f" --top "$top" -DKH_LEAN_BUILD "${slang_extra[@]}" \
  "${sources[@]}"

if [[ $failed -ne 0 ]]; then
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"
