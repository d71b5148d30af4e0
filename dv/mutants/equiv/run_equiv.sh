#!/bin/bash
# Prove one row of the mutant table equivalent to the RTL, with eqy or with its miter.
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

# GOLD AND GATE SOURCES
# The gate is a copy of the RTL with the row applied. Both are read from
# the work folder, under the names that the configuration uses.
rm -rf "$work"
mkdir -p "$work/gate"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$work/gate/"
ln -s "$root/rtl" "$work/gold"
ln -s "$here" "$work/equiv"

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
gate=$work/gate/$(basename "$file")
awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' "$root/$file" > "$gate"
if cmp -s "$root/$file" "$gate"; then
    echo "mutant $id: the mutated copy did not change" >&2
    exit 1
fi

# EQY PROOF
if [ -f "$here/mutant$id.eqy" ]; then
    cd "$work" || exit 1
    start=$(date +%s)
    timeout "${EQUIV_TIMEOUT:-600}" eqy -j "${EQUIV_JOBS:-2}" -d proof "$here/mutant$id.eqy" > eqy.log 2>&1
    code=$?
    failed=$(grep -c 'Failed to prove equivalence of partition' eqy.log)
    # eqy turns an undriven net into an unknown value, which its miter then
    # ignores in gold, so a problem reported by check fails the row.
    for side in gold gate; do
        if ! grep -q 'Found and reported' "proof/$side.log" || grep -q 'Found and reported [1-9]' "proof/$side.log"; then
            echo "mutant $id: check reports a problem or did not run in the $side design" >&2
            failed=$((failed + 1))
        fi
    done
    if [ "$code" -eq 0 ] && [ "$failed" -eq 0 ] && [ -f proof/PASS ] &&
        grep -q 'Successfully proved designs equivalent' eqy.log; then
        echo "mutant $id: PASS, $(grep -c 'Successfully proved equivalence of partition' eqy.log) partitions in $(($(date +%s) - start)) s"
        exit 0
    fi
    [ "$code" -eq 124 ] && echo "mutant $id: time-out after ${EQUIV_TIMEOUT:-600} s"
    grep 'Failed to prove\|Could not prove\|ERROR' eqy.log | tail -n 20
    echo "mutant $id: FAIL (eqy exit $code, $failed partitions not proved, log in $work/eqy.log)"
    exit 1
fi

# MITER
# A row without an eqy configuration keeps its SymbiYosys miter, which reads
# the mutated copy as a module of its own beside the RTL.
[ -f "$here/mutant$id.sv" ] && [ -f "$here/mutant$id.sby" ] || { echo "mutant $id: no eqy configuration or miter" >&2; exit 1; }
module=$(basename "$file" .v)
mkdir -p "$work/src"
cp "$root"/rtl/*.v "$root"/rtl/*.vh "$here/mutant$id.sv" "$work/src/"
sed "s/^module $module\b/module ${module}_mutant/" "$gate" > "$work/src/${module}_mutant.v"

# REGISTER LISTS
# Every flop of the unit is listed once from the unmodified RTL. Both copies
# power up in the same state, and every flop not named on an "own check"
# line of the miter is asserted equal in every cycle, which makes the
# output equality inductive.
sources=$(sed -n 's/^\(# miter: \)\?read_slang .*--top [a-z0-9_]* //p' "$here/mutant$id.sby" | tr ' ' '\n' | grep -v mutant | tr "\n" " ")
(cd "$work/src" && yosys -q -p "read_slang --unroll-limit=1000000 -I . --top $module $sources; \
    proc; flatten; opt_clean; tee -q -o ../registers.txt select -list t:\$*dff* %co:+[Q] w:* %i") \
    > "$work/registers.log" 2>&1 || { cat "$work/registers.log" >&2; exit 1; }
own=$(sed -n 's|^\s*// own check: ||p' "$here/mutant$id.sv" | tr ' ' '\n')
sed -n "s|^$module/||p" "$work/registers.txt" | sed 's/^\\//' | sort > "$work/registers.list"
[ -s "$work/registers.list" ] || { echo "mutant $id: no registers found" >&2; exit 1; }
awk '{ printf "assume (original.%s == mutant.%s);\n", $1, $1 }' "$work/registers.list" > "$work/src/power_up.svh"
grep -vxF -f <(echo "$own" | grep .) "$work/registers.list" |
    awk '{ printf "assert (original.%s == mutant.%s);\n", $1, $1 }' > "$work/src/same_state.svh"

# SHARED STATE
# A miter whose script reads shared.il is proved on a copy in which the
# mutant's logic reads the original's registers. A memory named on a "same
# memory" line of the miter is kept once, and each write port of the mutant
# is asserted equal to the original's. Every mutant flop is still asserted
# equal to the original, and while all that holds the rewired copy behaves
# exactly like the miter, so its proof stands for the miter. Outside the
# cone of the mutated line both copies fold into one netlist, which keeps
# the induction step small.
if grep -q '^read_rtlil shared.il' "$here/mutant$id.sby"; then
    miter=$(sed -n 's/^# miter: //p' "$here/mutant$id.sby")
    [ -n "$miter" ] || { echo "mutant $id: no miter line in the script" >&2; exit 1; }
    grep -vxF -f <(echo "$own" | grep .) "$work/registers.list" > "$work/shared.list"
    sed -n 's|^\s*// same memory: ||p' "$here/mutant$id.sv" | tr ' ' '\n' | grep . > "$work/memories.list"
    (cd "$work/src" && yosys -q -p "$miter; hierarchy -top mutant$id; opt_clean; \
        tee -q -o ../cone.txt select -list w:*_b c:\$driver\$mutant.* %u t:\$memwr* %u %ci*; write_rtlil ../miter.il") \
        > "$work/shared.log" 2>&1 || { cat "$work/shared.log" >&2; exit 1; }
    python3 "$here/share_state.py" "$work/miter.il" "$work/cone.txt" "$work/shared.list" \
        "$work/memories.list" "$work/src/shared.il" >> "$work/shared.log" 2>&1 ||
        { cat "$work/shared.log" >&2; exit 1; }
fi

# MITER WIRING
# A port of the unit that the miter leaves open would give each copy its own
# free input, so an undriven net fails the run before the proof.
read_miter=$(sed -n 's/^\(# miter: \)\?\(read_slang .*\)$/\2/p' "$here/mutant$id.sby" | head -n 1)
(cd "$work/src" && yosys -p "$read_miter; hierarchy -top mutant$id; proc; flatten; opt_clean; check") \
    > "$work/wiring.log" 2>&1 || { echo "mutant $id: the miter does not read" >&2; tail "$work/wiring.log" >&2; exit 1; }
grep -q '^Found and reported [0-9]* problems\|^Found and reported 0 problems' "$work/wiring.log" ||
    { echo "mutant $id: no check report in $work/wiring.log" >&2; exit 1; }
if grep 'has no driver' "$work/wiring.log" >&2; then
    echo "mutant $id: the miter leaves a net undriven" >&2
    exit 1
fi

# PROOF
cp "${EQUIV_SBY:-$here/mutant$id.sby}" "$work/mutant$id.sby"
cd "$work"
start=$(date +%s)
timeout "${EQUIV_TIMEOUT:-600}" sby -f "mutant$id.sby" > sby.log 2>&1
status=$(cat "mutant$id/status" 2>/dev/null || echo ERROR)
echo "mutant $id: $status in $(($(date +%s) - start)) s"
[ "$(echo "$status" | cut -d' ' -f1)" = PASS ]
