#!/bin/sh
# kb_supd at full size through syn/synth.sh; run from the repository root
# usage: syn/supd/run.sh [output folder]
DESIGN_NAME=kb_supd KB_PARAMS="CARRIERS=4 LANES=16 ROWS=510" \
  SYNTH_KEEP_MODULES="kb_supd_carrier" SYNTH_TIME_UNITS=${SYNTH_TIME_UNITS:-0} exec sh syn/synth.sh "${1:-build/syn/supd}"
