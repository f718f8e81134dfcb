#!/bin/sh
# layouts of the units named (every unit of syn/pnr/units.txt when none is), one after the
# other, then the report
# usage: syn/pnr/all.sh work-folder [unit ...] (from the repository root)
work=${1:?usage: syn/pnr/all.sh work-folder [unit ...]}
shift
units=${*:-$(sed -n 's/^\(kb_[a-z_]*\).*/\1/p' syn/pnr/units.txt)}
failed=0
for unit in $units; do
  line=$(grep "^$unit " syn/pnr/units.txt) || {
    echo "pnr: $unit is not in syn/pnr/units.txt" >&2
    exit 1
  }
  set -- $line
  utilization=$2
  shift 2
  [ "$*" = - ] && shift
  echo "pnr $unit $*"
  CORE_UTILIZATION=$utilization sh syn/pnr/run.sh "$unit" "$work/$unit" "$@" || failed=1
done
python3 syn/pnr/report.py "$work" $units || failed=1
exit $failed
