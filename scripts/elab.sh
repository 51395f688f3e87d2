#!/usr/bin/env bash
# elaborate one top with yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
flist=$1
top=$2
out=$3
shift 3
mkdir -p "$out"
log="$out/$top.log"
yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS -f $flist --top $top $*;
  hierarchy -check -top $top;
  proc;
  flatten;
  opt_clean;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
" >/dev/null
echo "elab $top: clean"
