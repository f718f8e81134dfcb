#!/bin/sh
# elaborate one file list in yosys and fail on latches, loops, undriven or multiply driven nets
set -e
filelist=$1
top=$2
out=$3
script=$out/$top.ys
cat > "$script" <<YS
read_slang -I rtl/include --top $top -f $filelist
hierarchy -check -top $top
proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
stat
YS
yosys -q -l "$out/$top.yosys.log" -s "$script"
echo "elab $top clean"
