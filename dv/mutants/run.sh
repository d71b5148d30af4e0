#!/bin/bash
# Apply each mutant of the active units to a copy of the tree and run its test.
# A mutant is killed when its test runs and fails. A build error is reported, never counted as a kill.
set -uo pipefail
root=$(pwd)
table=dv/mutants/mutants.tsv
active=dv/mutants/active.txt
work=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-${JOBS:-$(nproc)}}
mkdir -p "$work"

# Membership in a list of words, without a pipe: under pipefail a grep -q
# that exits at its match can fail the pipeline it ends.
in_list() {
    local item
    for item in $1; do
        [ "$item" = "$2" ] && return 0
    done
    return 1
}
export -f in_list

rm -f "$work"/*.status "$work"/*.time "$work"/*.equiv

run_one() {
    local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
    local copy=$work/m$id
    rm -rf "$copy"
    mkdir -p "$copy"
    git ls-files -z | xargs -0 cp --parents -t "$copy"
    local current
    current=$(sed -n "${line}p" "$copy/$file" | sed 's/^\s*//')
    # Follow a line that moved since the draw, when its text is still unique
    if [ "$current" != "$old" ]; then
        local matches
        matches=$(sed 's/^\s*//' "$copy/$file" | grep -n -x -F -- "$old" | cut -d: -f1)
        if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
            echo "$id stale" > "$work/$id.status"
            return
        fi
        line=$matches
    fi
    local indent
    indent=$(sed -n "${line}p" "$copy/$file" | sed 's/\S.*//')
    awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' "$copy/$file" > "$copy/$file.new"
    mv "$copy/$file.new" "$copy/$file"
    # One compile job each, because the mutants already run side by side, and
    # no coverage instrumentation, which only slows the build. A top-level
    # testbench is compiled without optimization, so that a mutant that
    # changes every one of its files still builds within the limit.
    local start
    start=$(date +%s)
    (cd "$copy" && timeout 900 make BUILD=build JOBS=1 COVERAGE= TB_OPT=-O0 "$test" > mutant.log 2>&1)
    echo "$id $test $(( $(date +%s) - start ))" > "$work/$id.time"
    local result=$copy/build/results/$test.result
    if [ ! -f "$result" ] || [ "$(head -n 1 "$result")" = NOBUILD ]; then
        echo "$id build-error" > "$work/$id.status"
    elif [ "$(head -n 1 "$result")" = PASS ]; then
        # A survivor that the table marks as proved counts only when its
        # proof passes in this run. The proof runs here, beside the other
        # mutants, rather than after all of them.
        if in_list "$proved" "$id"; then
            if dv/mutants/equiv/run_equiv.sh "$id" > "$work/$id.equiv" 2>&1; then
                echo "$id proved" > "$work/$id.status"
            else
                echo "$id unproved" > "$work/$id.status"
            fi
        else
            echo "$id survived" > "$work/$id.status"
        fi
    elif [ "$(head -n 1 "$result")" = FAIL ]; then
        echo "$id killed" > "$work/$id.status"
    else
        echo "$id $(head -n 1 "$result" | tr 'A-Z' 'a-z')" > "$work/$id.status"
    fi
    # A top-level testbench build takes over a gigabyte; the log stays.
    rm -rf "$copy/build" "$copy/rtl" "$copy/dv"
}
export -f run_one
proved=$(grep -P '^[0-9]+\t' "$table" | awk -F'\t' '$9 ~ /^equivalent: proved by make equiv/ {print $1}')
export work proved

[ -f "$active" ] || { echo "no active units"; exit 1; }
units=${MUTANT_UNITS:-$(cat "$active")}
rows=$(grep -P '^[0-9]+\t' "$table" | while IFS=$'\t' read -r id unit file line kind old new test note; do
    in_list "$units" "$unit" && printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
done)
[ -n "$rows" ] || { echo "no mutants to run"; exit 1; }
# The mutants of the largest testbenches start first
echo "$rows" | awk -F'\t' '{ print ($6 ~ /^top_/ ? 0 : $6 ~ /^(sched_unit|bank_unit)$/ ? 1 : 2) "\t" $0 }' |
    sort -s -n -k1,1 | cut -f2- |
while IFS=$'\t' read -r id file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

killed=0
failed=0
waived=$(grep -P '^[0-9]+\t' "$table" | awk -F'\t' '$9 ~ /^waived/ {print $1}')
for status in "$work"/*.status; do
    read -r id outcome < "$status"
    [ -n "$id" ] || { echo "mutant $(basename "$status" .status): status not written (disk full?)"; failed=$((failed + 1)); continue; }
    echo "mutant $id: $outcome"
    if [ "$outcome" = killed ]; then
        killed=$((killed + 1))
    elif [ "$outcome" = proved ]; then
        cat "$work/$id.equiv"
        echo "mutant $id proved equivalent"
    elif [ "$outcome" = unproved ]; then
        tail -n 20 "$work/$id.equiv"
        failed=$((failed + 1))
    elif in_list "$waived" "$id"; then
        echo "mutant $id waived"
    else
        failed=$((failed + 1))
    fi
done
waived_count=$(echo "$waived" | grep -c .)
echo "mutants: $killed killed, $failed not killed, $waived_count waived"
[ "$failed" -eq 0 ]
