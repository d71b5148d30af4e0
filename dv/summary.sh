#!/bin/sh
# Tally test results. A failing test listed in the README's known issues does not fail the run.
# With --known, print the names of those tests.
results=$1
shift
known=$(sed -n '/^## Known issues/,/^## [A-Z]/p' README.md | sed -n 's/^- `\([A-Za-z0-9_.-]*\)`.*/\1/p')
if [ "$results" = --known ]; then
    echo "$known"
    exit 0
fi
pass=0
fail=0
waived=0
for test in "$@"; do
    file="$results/$test.result"
    status=MISSING
    [ -f "$file" ] && status=$(head -n 1 "$file")
    if [ "$status" = PASS ]; then
        pass=$((pass + 1))
    elif echo "$known" | grep -qx "$test"; then
        waived=$((waived + 1))
        echo "known issue: $test ($status)"
    else
        fail=$((fail + 1))
        echo "failed: $test ($status)"
    fi
done
echo "$pass passed, $fail failed, $waived skipped"
[ "$fail" -eq 0 ]
