#!/bin/sh
# kb_supd at full size through global placement; run from the repository root
# usage: syn/supd/run.sh [output folder]
exec sh syn/unit.sh -nordff -place kb_supd rtl/core/kb_supd.f "${1:-build/syn/supd}" \
  CARRIERS=4 LANES=16 ROWS=510
