#!/bin/sh
# synthesis of kb_top (or of DESIGN_NAME with KB_PARAMS) on ASAP7, one Yosys process per
# kept unit, then timing at the slow corner with syn/constraints.sdc and the summary
# usage: syn/synth.sh output-folder (from the repository root)
# SYNTH_FROM=top maps the top glue and goes on, with the unit netlists of an earlier run
# in the output folder, and SYNTH_FROM=timing times and summarizes its netlist again.
set -e
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
out=$(mkdir -p "${1:?usage: syn/synth.sh output-folder}" && cd "$1" && pwd)
design=${DESIGN_NAME:-kb_top}
keep=${SYNTH_KEEP_MODULES-kb_txfrm kb_enc kb_rxsync kb_syn kb_wmem kb_out kb_sched kb_sched_lane kb_sched_arb kb_bch kb_supd kb_supd_carrier kb_regs kb_stat}
jobs=${SYNTH_JOBS:-2}
from=${SYNTH_FROM:-elaboration}
filelist=$(ls rtl/*/"$design".f)
platform=$FLOW_HOME/platforms/asap7
# abc can hang under a long TMPDIR
export TMPDIR=/tmp
case $from in
  elaboration)
    rm -rf "$out/netlist" "$out/time" "$out/lib" "$out/timing"
    rm -f "$out"/*.rtlil "$out/synth_stat.txt" "$out/timed.txt" "$out/summary.txt"
    mkdir -p "$out/netlist" "$out/time" "$out/lib" "$out/timing"
    ;;
  top)
    test -s "$out/units.txt" || {
      echo "synth: no unit netlists in $out" >&2
      exit 1
    }
    rm -rf "$out/timing" "$out"/time/timing_*
    rm -f "$out/synth_stat.txt" "$out/timed.txt" "$out/summary.txt"
    mkdir -p "$out/timing"
    ;;
  timing)
    test -s "$out/synth_stat.txt" || {
      echo "synth: no finished netlist in $out to time" >&2
      exit 1
    }
    rm -rf "$out/timing" "$out"/time/timing_*
    rm -f "$out/timed.txt" "$out/summary.txt"
    mkdir -p "$out/timing"
    ;;
  *)
    echo "synth: SYNTH_FROM must be elaboration, top or timing" >&2
    exit 2
    ;;
esac

if [ "$from" = elaboration ]; then
  # the commit measured, and whether the tree differs from it
  {
    git rev-parse HEAD
    git status --porcelain --untracked-files=no rtl | sed 's/^/changed /'
  } >"$out/commit.txt"

  # slow-corner standard cells, unpacked for abc
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
    zcat "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" >"$out/lib/$name.lib"
  done
  cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"
fi

# the macros are those of the layout configuration
SYN_MACRO_LIBS=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk" DESIGN_NAME="$design" \
  print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')
test -n "$SYN_MACRO_LIBS"
SYN_MACROS=$(for lib in $SYN_MACRO_LIBS; do printf '%s ' "$(basename "$lib" .lib)"; done)
SYN_LIBS="$(ls "$out"/lib/*.lib | tr '\n' ' ')$SYN_MACRO_LIBS"
SYN_FILES=$(grep -v '^\s*\(//\|+\|$\)' "$filelist" | tr '\n' ' ')
SYN_PARAMS=$(echo "${KB_PARAMS:-}" | tr '=' ' ')
export DESIGN_NAME=$design SYN_OUT=$out SYN_MACROS SYN_MACRO_LIBS SYN_LIBS SYN_FILES SYN_PARAMS
export SYN_DFF_LIB=$out/lib/SEQ_RVT_SS_nldm_220123.lib SYN_PERIOD=2500

# (module names hold brackets, so no globbing from here on)
set -f

# waits until fewer than SYNTH_JOBS of the background jobs in $pids run
pids=""
wait_slot() {
  while :; do
    running=0
    for pid in $pids; do
      if kill -0 "$pid" 2>/dev/null; then
        running=$((running + 1))
      fi
    done
    [ $running -lt "$jobs" ] && return
    sleep 5
  done
}
unit() {
  file=$(echo "$1" | tr '$.[]' '____')
  SYN_MODULE=$1 SYN_BLACKBOXES="$2" /usr/bin/time -v -o "$out/time/$file" \
    yosys -q -l "$out/$file.log" -c syn/synth_unit.tcl >/dev/null || {
    tail -20 "$out/$file.log" >&2
    return 1
  }
}
if [ "$from" = elaboration ]; then
  /usr/bin/time -v -o "$out/time/elaboration" yosys -q -l "$out/elaboration.log" -c syn/synth_elab.tcl >/dev/null

  # kept units are the modules named after a SYNTH_KEEP_MODULES entry, one per distinct copy
  sed -n 's/^module \\\(.*\)$/\1/p' "$out/canonical.rtlil" | while read -r module; do
    for name in $keep; do
      case $module in
        "$name" | "$name\$"*) echo "$module" ;;
      esac
    done
  done >"$out/units.txt"
  test -s "$out/units.txt" || echo "$design" >"$out/units.txt"
fi

# each unit alone, with the kept units below it as black boxes, then the top glue
units=$(tr '\n' ' ' <"$out/units.txt")
if [ "$from" != timing ]; then
  failed=0
  if [ "$(cat "$out/units.txt")" = "$design" ]; then
    if [ "$from" = elaboration ]; then
      unit "$design" "" || failed=1
    fi
  else
    if [ "$from" = elaboration ]; then
      while read -r module; do
        wait_slot
        others=""
        for name in $units; do
          [ "$name" = "$module" ] || others="$others $name"
        done
        unit "$module" "$others" &
        pids="$pids $!"
      done <"$out/units.txt"
      for pid in $pids; do
        wait "$pid" || failed=1
      done
      pids=""
    fi
    unit "$design" "$units" || failed=1
  fi
  if [ $failed = 1 ]; then
    echo "synth: a unit failed, see the logs in $out" >&2
    exit 1
  fi

  /usr/bin/time -v -o "$out/time/statistics" yosys -q -l "$out/statistics.log" -c syn/synth_stat.tcl >/dev/null
fi

# Timing of the whole kb_top, over five million instances, would need more memory than
# the machine has, so by default each unit under the top is timed alone against the port
# budgets of syn/constraints.sdc, SYNTH_JOBS OpenROAD processes at a time.
# SYNTH_TIME_UNITS=0 times the design whole.
if [ "${SYNTH_TIME_UNITS:-1}" = 1 ] && [ "$(cat "$out/units.txt")" != "$design" ]; then
  timed=$(python3 syn/summary.py --children "$out" "$design")
else
  timed=$design
fi
echo "$timed" >"$out/timed.txt"
time_unit() {
  file=$(echo "$1" | tr '$.[]' '____')
  SYN_TIME_TOP=$1 SYN_TIME_FILES=$(python3 syn/summary.py --files "$out" "$1") \
    /usr/bin/time -v -o "$out/time/timing_$file" \
    openroad -no_splash -exit syn/synth_timing.tcl >"$out/timing/$file.log" 2>&1 || {
    tail -30 "$out/timing/$file.log" >&2
    return 1
  }
}
failed=0
for module in $timed; do
  wait_slot
  time_unit "$module" &
  pids="$pids $!"
done
for pid in $pids; do
  wait "$pid" || failed=1
done
if [ $failed = 1 ]; then
  echo "synth: timing of a unit failed, see the logs in $out/timing" >&2
  exit 1
fi

# the summary is printed whole before a negative slack fails the run
status=0
python3 syn/summary.py "$out" "$design" >"$out/summary.txt" || status=$?
cat "$out/summary.txt"
exit $status
