#!/bin/sh
# kb_sched at full size through global placement; run from the repository root
# usage: syn/sched/run.sh [output folder]
exec sh syn/unit.sh -nordff -place kb_sched rtl/core/kb_sched.f "${1:-build/syn/sched}" \
  CARRIERS=4 LANES=16 ROWS=510 INTERVAL=975 FLOOR=2550
