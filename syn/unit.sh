#!/bin/sh
# synthesis and timing of one unit at the ASAP7 slow corner, from the repository root
# usage: syn/unit.sh [-nordff] [-place] top file-list output-folder [parameter=value ...]
set -e
nordff=0
place=0
while :; do
  case $1 in
    -nordff) nordff=1 ;;
    -place) place=1 ;;
    *) break ;;
  esac
  shift
done
if [ $# -lt 3 ]; then
  echo "usage: syn/unit.sh [-nordff] [-place] top file-list output-folder [parameter=value ...]" >&2
  exit 2
fi
top=$1
filelist=$2
out=$3
shift 3
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
overrides=""
for setting in "$@"; do
  overrides="$overrides -G $setting"
done
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"
rm -f "$out/stat.txt" "$out/timing.log" "$out/timing.txt" "$out/$top.odb"

for name in INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  zcat "$lib/asap7sc7p5t_$name.lib.gz" >"$out/$name.lib"
done
cp "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/SEQ_RVT_SS_nldm_220123.lib"
libs=""
for file in "$out"/*.lib; do
  libs="$libs -liberty $file"
done

# with -place, abc buffers and sizes after mapping, and -p also buffers the flop
# outputs, which drive wide accumulators and bitmaps
cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR
cat >"$out/abc.script" <<SCRIPT
strash
&get -n
&fraig -x
&put
scorr
dc2
strash
&get -n
&dch -f
&nf -D 2500
&put
buffer -p -N 16
upsize -D 2500
dnsize -D 2500
stime -p
SCRIPT

# Map the tables to logic before synth (memory -nordff), because memory_dff would merge
# the register beside each table into it and move the table into the previous stage.
{
  echo "read_slang -I rtl/include -f $filelist --top $top$overrides"
  if [ $nordff = 1 ]; then
    echo "memory -nordff"
  fi
  echo "synth -flatten -top $top"
  echo "dfflibmap -liberty $out/SEQ_RVT_SS_nldm_220123.lib"
  if [ $place = 1 ]; then
    echo "abc -D 2500 -script $out/abc.script -constr $out/abc.constr -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*$libs"
    echo "opt_clean"
  else
    echo "abc -D 2500$libs"
    echo "opt_clean -purge"
  fi
  echo "tee -o $out/stat.txt stat$libs"
  echo "write_verilog -noattr $out/$top.v"
} >"$out/synth.ys"
yosys -q -l "$out/yosys.log" -s "$out/synth.ys"

# SYN_THREADS caps the placement threads when other jobs share the machine
SYN_TOP=$top SYN_OUT=$out SYN_PLACE=$place SYN_THREADS=${SYN_THREADS:-$(nproc)} \
  openroad -no_splash -exit syn/timing.tcl >"$out/timing.log"

# every report section must be there, or the run failed
for section in "worst register groups" "worst register to register groups" "worst input groups" \
  "worst output groups" "worst endpoints" "totals"; do
  if ! grep -q "^== $section" "$out/timing.log"; then
    echo "$top: report section '$section' missing, see $out/timing.log" >&2
    exit 1
  fi
done
grep -q "^Design area" "$out/timing.log"
sed -n '/^== worst register groups/,$p' "$out/timing.log" >"$out/timing.txt"
grep -E "cells$" "$out/stat.txt"
grep -E "^(instances|worst slack|wns|tns|Design area)" "$out/timing.txt"
