#!/bin/sh
# kb_syn at full size through global placement; run from the repository root
# usage: syn/syn/run.sh [output folder]
exec sh syn/unit.sh -place kb_syn rtl/core/kb_syn.f "${1:-build/syn/syn}"
