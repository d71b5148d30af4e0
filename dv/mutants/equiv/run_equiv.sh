#!/bin/bash
# Prove one row of the mutant table equivalent to the RTL with its miter.
# Exit 0 only when the proof passes; a failed, undecided or broken run exits 1.
set -uo pipefail
[ $# -eq 1 ] || { echo "usage: $0 ID" >&2; exit 2; }
id=$1
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/mutants/equiv
table=$root/dv/mutants/mutants.tsv
work=$root/${BUILD:-build}/equiv/mutant$id

# ROW
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "mutant $id: no such row" >&2; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ _ <<< "$row"
[ -f "$here/mutant$id.sv" ] && [ -f "$here/mutant$id.sby" ] || { echo "mutant $id: no miter" >&2; exit 1; }
module=$(basename "$file" .v)

# STAGED SOURCES
rm -rf "$work"
mkdir -p "$work/src"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$here/mutant$id.sv" "$work/src/"
current=$(sed -n "${line}p" "$root/$file" | sed 's/^\s*//')
if [ "$current" != "$old" ]; then
    matches=$(sed 's/^\s*//' "$root/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
        echo "mutant $id: the table's old text is no longer a unique line of $file" >&2
        exit 1
    fi
    line=$matches
fi
indent=$(sed -n "${line}p" "$root/$file" | sed 's/\S.*//')
awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' "$root/$file" |
    sed "s/^module $module\b/module ${module}_mutant/" > "$work/src/${module}_mutant.v"
if cmp -s "$root/$file" "$work/src/${module}_mutant.v"; then
    echo "mutant $id: the mutated copy did not change" >&2
    exit 1
fi

# REGISTER LISTS
# Every flop of the unit is listed once from the unmodified RTL. Both copies
# power up in the same state, and every flop not named on an "own check"
# line of the miter is asserted equal in every cycle, which makes the
# output equality inductive.
sources=$(sed -n 's/^read_slang .*--top [a-z0-9_]* //p' "$here/mutant$id.sby" | tr ' ' '\n' | grep -v mutant | tr "\n" " ")
(cd "$work/src" && yosys -q -p "read_slang --unroll-limit=1000000 -I . --top $module $sources; \
    proc; flatten; opt_clean; tee -q -o ../registers.txt select -list t:\$*dff* %co:+[Q] w:* %i") \
    > "$work/registers.log" 2>&1 || { cat "$work/registers.log" >&2; exit 1; }
own=$(sed -n 's|^\s*// own check: ||p' "$here/mutant$id.sv" | tr ' ' '\n')
sed -n "s|^$module/||p" "$work/registers.txt" | sed 's/^\\//' | sort > "$work/registers.list"
[ -s "$work/registers.list" ] || { echo "mutant $id: no registers found" >&2; exit 1; }
awk '{ printf "assume (original.%s == mutant.%s);\n", $1, $1 }' "$work/registers.list" > "$work/src/power_up.svh"
grep -vxF -f <(echo "$own" | grep .) "$work/registers.list" |
    awk '{ printf "assert (original.%s == mutant.%s);\n", $1, $1 }' > "$work/src/same_state.svh"

# PROOF
cp "${EQUIV_SBY:-$here/mutant$id.sby}" "$work/mutant$id.sby"
cd "$work"
start=$(date +%s)
timeout "${EQUIV_TIMEOUT:-600}" sby -f "mutant$id.sby" > sby.log 2>&1
status=$(cat "mutant$id/status" 2>/dev/null || echo ERROR)
echo "mutant $id: $status in $(($(date +%s) - start)) s"
[ "$(echo "$status" | cut -d' ' -f1)" = PASS ]
