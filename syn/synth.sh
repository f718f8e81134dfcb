#!/bin/sh
# full-design synthesis through the flow in $FLOW_HOME, then timing and the summary
# usage: syn/synth.sh output-folder (from the repository root)
set -e
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
out=$(mkdir -p "${1:?usage: syn/synth.sh output-folder}" && cd "$1" && pwd)
root=$(pwd)
# abc can hang under a long TMPDIR
export TMPDIR=/tmp
design=${DESIGN_NAME:-kb_top}
results=$out/results/asap7/$design/base
rm -f "$out/synth.time" "$out/timing.time" "$out/timing.log" "$out/summary.txt"

# a rerun starts from the sources
make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" clean_synth >/dev/null
/usr/bin/time -v -o "$out/synth.time" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" synth >"$out/synth.log" 2>&1 || {
  tail -30 "$out/synth.log" >&2
  exit 1
}

libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" print-LIB_FILES |
  sed -n "s/^LIB_FILES: //p")
SYN_RESULTS=$results SYN_LIBS=$libs SYN_SDC=$root/syn/constraints.sdc \
  /usr/bin/time -v -o "$out/timing.time" \
  openroad -no_splash -exit syn/synth_timing.tcl >"$out/timing.log" 2>&1 || {
  tail -30 "$out/timing.log" >&2
  exit 1
}

python3 syn/summary.py "$out" "$design" | tee "$out/summary.txt"
