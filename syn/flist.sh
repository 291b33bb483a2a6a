#!/usr/bin/env bash
# Expand a file list

# List the files of a .f list, following -F and -f, with paths made
# relative to the list that names them
set -euo pipefail

expand() {
  local list=$1
  local dir
  dir=$(dirname "$list")
  if [ ! -f "$list" ]; then
    echo "flist.sh: $list is missing" >&2
    exit 1
  fi
  sed -e 's://.*$::' "$list" | while read -r first second; do
    case "$first" in
      "") ;;
      -F | -f) expand "$dir/$second" ;;
      *) echo "$dir/$first" ;;
    esac
  done
}

expand "$1"
