#!/bin/sh
# kb_supd through syn/synth.sh, at full size unless SUPD_PARAMS names another size, with each
# carrier slice mapped by its own Yosys process unless SUPD_KEEP says otherwise
# usage: syn/supd/run.sh [output folder]; run from the repository root
DESIGN_NAME=kb_supd KB_PARAMS=${SUPD_PARAMS:-"CARRIERS=4 LANES=16 ROWS=510"} \
  SYNTH_KEEP_MODULES=${SUPD_KEEP-kb_supd_carrier} SYNTH_TIME_UNITS=${SYNTH_TIME_UNITS:-0} exec sh syn/synth.sh "${1:-build/syn/supd}"
