#!/bin/sh
# kb_sched at full size through syn/synth.sh; run from the repository root
# usage: syn/sched/run.sh [output folder]
DESIGN_NAME=kb_sched KB_PARAMS="CARRIERS=4 LANES=16 ROWS=510 INTERVAL=975 FLOOR=2550" \
  SYNTH_KEEP_MODULES="kb_sched_lane kb_sched_arb" SYNTH_TIME_UNITS=${SYNTH_TIME_UNITS:-0} exec sh syn/synth.sh "${1:-build/syn/sched}"
