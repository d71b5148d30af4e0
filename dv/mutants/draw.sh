#!/bin/bash
# Draw mutant lines for one unit and append them to the table. Rows are never redrawn.
# usage: dv/mutants/draw.sh UNIT COUNT TEST [FILE...]
# With files, the lines are drawn from those files of the unit only, for files
# that a unit gains after its own draw. Each file is drawn once.
set -euo pipefail
unit=$1
count=$2
test=$3
shift 3
only=("$@")
table=dv/mutants/mutants.tsv

# Fault operators, tried in this order of preference per line
operators=(
    '==@@!='
    '!=@@=='
    '&&@@||'
    '||@@&&'
    ' & @@ | '
    ' | @@ & '
    "1'b1@@1'b0"
    "1'b0@@1'b1"
    ' + @@ - '
    ' - @@ + '
    ' < @@ <= '
    ' >= @@ > '
    ' > @@ >= '
    '~@@'
    '!(@@('
)
control_pattern='if \(|case|valid|ready|state|busy|full|empty|grant|pick|hold|done|pending|urgent|_ok'

[ -f "$table" ] || printf '# Deliberate test bugs. Each row is applied to a copy of the RTL and must be caught by its test.\nid\tunit\tfile\tline\tkind\told\tnew\ttest\tnote\n' > "$table"
if [ "${#only[@]}" -gt 0 ]; then
    for file in "${only[@]}"; do
        [ -f "$file" ] || { echo "no file $file" >&2; exit 1; }
        if grep -q -P "^# draw: $unit .*\Q$file\E( |$)" "$table"; then
            echo "mutants of $file were drawn already" >&2
            exit 1
        fi
    done
    echo "# draw: $unit ${only[*]}" >> "$table"
elif grep -q -P "^[0-9]+\t$unit\t" "$table"; then
    echo "mutants of $unit were drawn already" >&2
    exit 1
fi
next=$(( $(grep -P '^[0-9]+\t' "$table" | cut -f1 | sort -n | tail -n 1) + 1 ))

# Candidate lines: statements with an operator, outside comments and declarations
candidates=$(mktemp)
files=(rtl/kmc_"$unit".v rtl/kmc_"$unit"_*.v)
[ "${#only[@]}" -eq 0 ] || files=("${only[@]}")
for file in "${files[@]}"; do
    [ -f "$file" ] || continue
    grep -n -P '^\s*(assign|if|else|end else|[a-z_]+(\[.*\])?\s*(<=|=)\s)' "$file" \
        | grep -v -P '^\d+:\s*//' \
        | grep -v -P '^\d+:\s*(input|output|wire|reg|localparam|parameter)\b' \
        | sed "s|^|$file:|" >> "$candidates" || true
done

control_lines=$(grep -P ":\d+:.*($control_pattern)" "$candidates" | shuf || true)
data_lines=$(grep -v -P ":\d+:.*($control_pattern)" "$candidates" | shuf || true)
half=$(( (count + 1) / 2 ))
picked=0

emit() {
    local entry=$1 kind=$2
    local file=${entry%%:*}
    local rest=${entry#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    local op old new
    local shuffled
    mapfile -t shuffled < <(printf '%s\n' "${operators[@]}" | shuf)
    for op in "${shuffled[@]}"; do
        old=${op%%@@*}
        new=${op#*@@}
        if [[ "$text" == *"$old"* ]]; then
            local mutated=${text/"$old"/"$new"}
            printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t\n' "$next" "$unit" "$file" "$line" "$kind" \
                "$(echo "$text" | sed 's/^\s*//')" "$(echo "$mutated" | sed 's/^\s*//')" "$test" >> "$table"
            next=$((next + 1))
            picked=$((picked + 1))
            return 0
        fi
    done
    return 1
}

taken=0
while read -r entry; do
    [ -n "$entry" ] || continue
    [ "$taken" -lt "$half" ] || break
    emit "$entry" control && taken=$((taken + 1))
done <<< "$control_lines"
while read -r entry; do
    [ -n "$entry" ] || continue
    [ "$picked" -lt "$count" ] || break
    emit "$entry" data || true
done <<< "$data_lines"
rm -f "$candidates"
echo "drew $picked mutants for $unit"
