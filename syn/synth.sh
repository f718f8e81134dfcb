#!/bin/sh
# synthesis of kb_top (or of DESIGN_NAME with KB_PARAMS) on ASAP7, one Yosys process per
# kept unit, then timing of the whole netlist at the slow corner with syn/constraints.sdc
# and the summary
# usage: syn/synth.sh output-folder (from the repository root)
set -e
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
out=$(mkdir -p "${1:?usage: syn/synth.sh output-folder}" && cd "$1" && pwd)
design=${DESIGN_NAME:-kb_top}
keep=${SYNTH_KEEP_MODULES-kb_txfrm kb_enc kb_rxsync kb_syn kb_wmem kb_out kb_sched kb_bch kb_supd kb_regs kb_stat}
jobs=${SYNTH_JOBS:-2}
filelist=$(ls rtl/*/"$design".f)
platform=$FLOW_HOME/platforms/asap7
# abc can hang under a long TMPDIR
export TMPDIR=/tmp
rm -rf "$out/netlist" "$out/time" "$out/lib"
rm -f "$out"/*.rtlil "$out/synth_stat.txt" "$out/timing.log" "$out/summary.txt"
mkdir -p "$out/netlist" "$out/time" "$out/lib"

# the commit measured, and whether the tree differs from it
{
  git rev-parse HEAD
  git status --porcelain --untracked-files=no rtl | sed 's/^/changed /'
} >"$out/commit.txt"

# slow-corner standard cells, unpacked for abc, and the macros of the RAM wrappers
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  zcat "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" >"$out/lib/$name.lib"
done
cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"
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

# each unit alone, then the top glue around them
unit() {
  file=$(echo "$1" | tr '$.[]' '____')
  SYN_MODULE=$1 SYN_BLACKBOXES="$2" /usr/bin/time -v -o "$out/time/$file" \
    yosys -q -l "$out/$file.log" -c syn/synth_unit.tcl >/dev/null || {
    tail -20 "$out/$file.log" >&2
    return 1
  }
}
failed=0
if [ "$(cat "$out/units.txt")" = "$design" ]; then
  unit "$design" "" || failed=1
else
  pids=""
  while read -r module; do
    while :; do
      running=0
      for pid in $pids; do
        if kill -0 "$pid" 2>/dev/null; then
          running=$((running + 1))
        fi
      done
      [ $running -lt "$jobs" ] && break
      sleep 5
    done
    unit "$module" "" &
    pids="$pids $!"
  done <"$out/units.txt"
  for pid in $pids; do
    wait "$pid" || failed=1
  done
  unit "$design" "$(tr '\n' ' ' <"$out/units.txt")" || failed=1
fi
if [ $failed = 1 ]; then
  echo "synth: a unit failed, see the logs in $out" >&2
  exit 1
fi

/usr/bin/time -v -o "$out/time/statistics" yosys -q -l "$out/statistics.log" -c syn/synth_stat.tcl >/dev/null
/usr/bin/time -v -o "$out/time/timing" \
  openroad -no_splash -exit syn/synth_timing.tcl >"$out/timing.log" 2>&1 || {
  tail -30 "$out/timing.log" >&2
  exit 1
}

python3 syn/summary.py "$out" "$design" >"$out/summary.txt"
cat "$out/summary.txt"
