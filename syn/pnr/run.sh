#!/bin/sh
# layout of one unit through the flow in $FLOW_HOME, from synthesis to the final report
# usage: syn/pnr/run.sh unit work-folder [name=value ...] (from the repository root)
set -e
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
unit=${1:?usage: syn/pnr/run.sh unit work-folder [name=value ...]}
work=$(mkdir -p "${2:?usage: syn/pnr/run.sh unit work-folder [name=value ...]}" && cd "$2" && pwd)
shift 2
root=$(pwd)
export TMPDIR=/tmp
logs=$work/logs/asap7/$unit/base

# a rerun starts from the sources, unless RESUME=1 asks to go on from the last finished step
if [ "${RESUME:-0}" != 1 ]; then
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    DESIGN_NAME="$unit" KB_PARAMS="$*" NUM_CORES="${NUM_CORES:-4}" clean_all >/dev/null
  echo "$unit ${CORE_UTILIZATION:-} $*" >"$work/row"
fi
/usr/bin/time -v -o "$work/flow.time" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  DESIGN_NAME="$unit" KB_PARAMS="$*" NUM_CORES="${NUM_CORES:-4}" >"$work/flow.log" 2>&1 || {
  tail -30 "$work/flow.log" >&2

  # the step is the target of the first make error, do-<step> or a result file of it
  target=$(sed -n 's/^make.*\*\*\* \[.*: \([^]]*\)\].*/\1/p' "$work/flow.log" | head -1)
  step=$(basename "${target#do-}" | sed 's/\.[a-z]*$//')
  if [ -n "$step" ]; then
    echo "pnr: $unit failed in step $step, see $logs/$step.log" >&2
  else
    echo "pnr: $unit failed outside a step of the flow, see $work/flow.log" >&2
  fi
  exit 1
}
