#!/bin/sh
# layouts of the units named (every layout row of syn/pnr/units.txt when none is), one
# after the other, then the report
# usage: syn/pnr/all.sh work-folder [unit ...] (from the repository root)
work=${1:?usage: syn/pnr/all.sh work-folder [unit ...]}
shift
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
test -x /usr/bin/time || {
  echo "pnr: /usr/bin/time is missing" >&2
  exit 1
}

# Every unit of kb_top must have a row, whole or by its parts. The rows that exist are
# laid out even when some unit has none, and the run then fails at the end.
rows=$(python3 syn/pnr/report.py --rows "$@")
covered=$?
test -n "$rows" || exit 1

# a failed unit does not stop the ones after it
units=
failed=
newline='
'
IFS=$newline
for row in $rows; do
  IFS=' '
  set -- $row
  unit=$1
  utilization=$2
  shift 2
  units="$units $unit"
  echo "pnr $unit $*"
  CORE_UTILIZATION=$utilization sh syn/pnr/run.sh "$unit" "$work/$unit" "$@" || failed="$failed $unit"
  IFS=$newline
done
IFS=' '

python3 syn/pnr/report.py "$work" $units || failed="$failed report"
[ $covered = 0 ] || failed="$failed rows"
if [ -n "$failed" ]; then
  echo "pnr: failed:$failed" >&2
  exit 1
fi
