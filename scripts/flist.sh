#!/usr/bin/env bash
# print the source files of a .f list, nested lists expanded, as absolute paths
set -euo pipefail
list=$1
root=$2
while read -r line; do
  line=${line%%#*}
  [ -z "${line// /}" ] && continue
  if [[ $line == -f* ]]; then
    "$0" "$root/${line#-f }" "$root"
  else
    echo "$root/$line"
  fi
done <"$list"
