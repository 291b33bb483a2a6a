#!/usr/bin/env bash
# Mutant equivalence check
#
# Usage: dv/mutants/eqy_row.sh ID OUTDIR
# Applies row ID of the mutant table to a copy of its file and compares the
# mutated module with the original at its ports with eqy. A module with a
# wrapper dv/mutants/eqy_<module>.sv is compared at the wrapper's size. A row whose waiver
# names this check must come out equivalent. A row without a waiver must come
# out different, because its test is expected to kill it.

set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

id="${1:?row id}"
out="${2:?output folder}"
table="${KH_MUTANT_TABLE:-dv/mutants/table.tsv}"

row="$(awk -F '\t' -v id="$id" '$1 == id' "$table")"
if [[ -z "$row" ]]; then
  echo "eqy: FAIL, row $id is not in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit _ file line old new test waiver <<<"$row"
module="$(basename "$file" .sv)"
top="$module"
wrapper=()
if [[ -f "dv/mutants/eqy_$module.sv" ]]; then
  top="eqy_$module"
  wrapper=("$root/dv/formal/fv_pkg.sv" "$root/dv/mutants/eqy_$module.sv")
fi
echo "eqy: row $id, $file line $line, module $module, top $top"

# Build the original and the mutated copy
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
cp "$file" "$out/gold/$module.sv"
text="$(sed -n "${line}p" "$file")"
trimmed="${text#"${text%%[![:space:]]*}"}"
trimmed="${trimmed%"${trimmed##*[![:space:]]}"}"
if [[ "$trimmed" != "$old" ]]; then
  echo "eqy: FAIL, the old text of $id is not on line $line"
  exit 1
fi
indent="${text%%[![:space:]]*}"
NEW_LINE="$indent$new" LINE="$line" awk \
  'NR == ENVIRON["LINE"] { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$file" >"$out/gate/$module.sv"
if cmp -s "$out/gold/$module.sv" "$out/gate/$module.sv"; then
  echo "eqy: FAIL, the mutation of $id changes nothing"
  exit 1
fi

# Read the unit's other files with each copy
others=()
for source in rtl/"$unit"/*.sv; do
  [[ "$source" == "$file" ]] || others+=("$root/$source")
done
common=("$root"/rtl/common/*.sv)

cat >"$out/check.eqy" <<CFG
[gold]
read_slang -DSYNTHESIS $root/rtl/kh_pkg.sv ${common[*]} ${others[*]} $out/gold/$module.sv ${wrapper[*]} --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS $root/rtl/kh_pkg.sv ${common[*]} ${others[*]} $out/gate/$module.sv ${wrapper[*]} --top $top
prep -top $top
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 8
engine smtbmc yices
CFG

echo "eqy: comparing $module with row $id applied"
eqy -f -d "$out/work" "$out/check.eqy" >"$out/eqy.log" 2>&1
status=$?
tail -n 5 "$out/eqy.log"
if grep -q "Successfully proved designs equivalent" "$out/eqy.log"; then
  verdict=EQUIVALENT
elif grep -qE "Failed to prove equivalence|failed to prove" "$out/eqy.log"; then
  verdict=DIFFERENT
else
  echo "eqy: FAIL, no verdict (exit $status), see $out/eqy.log"
  exit 1
fi
echo "equivalence: $verdict"

# Judge the verdict against the table
if [[ "$verdict" == EQUIVALENT && "$waiver" == *eqy* ]]; then
  echo "eqy: PASS, $id is equivalent and its waiver names this check"
  exit 0
fi
if [[ "$verdict" == DIFFERENT && -z "$waiver" ]]; then
  echo "eqy: PASS, $id differs at the ports and test $test must kill it"
  exit 0
fi
echo "eqy: FAIL, $id is $verdict but its row reads test '$test', waiver '$waiver'"
exit 1
