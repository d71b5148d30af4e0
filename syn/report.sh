#!/bin/sh
# Print cells, area, macros and worst slack per corner of one synthesis run.
set -e
dir=$1
design=$2
stat=$dir/reports/asap7/$design/base/synth_stat.txt
corners=$dir/corners.txt

for file in "$stat" "$corners"; do
  if [ ! -s "$file" ]; then
    echo "synth: $design has no $(basename "$file")" >&2
    exit 1
  fi
done
if ! grep -q "== corner BC hold" "$corners"; then
  echo "synth: $design corner report is incomplete" >&2
  exit 1
fi

echo "design $design"
# The last block of the statistics is the whole hierarchy
grep -E "^ +[0-9]+ +[0-9.Ee+-]+ +cells$" "$stat" | tail -1 | awk '{print "cells", $1}'
grep "Chip area for" "$stat" | tail -1 | awk '{print "area", $NF, "um2"}'
grep -E "^ +[0-9]+ +[0-9.Ee+-]+ +fake" "$stat" | awk '{count[$3] = $1} END {for (m in count) print "macro", m, count[m]}' 
awk '/^== corner/ {name = $3 " " $4} /^clk / {print name, $2, "ps"}' "$corners"
sed -n '/^== worst setup endpoints/,$p' "$corners" | grep -E "\((MET|VIOLATED)\)" | head -5
