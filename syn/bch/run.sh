#!/bin/sh
# one full-size kb_bch, timed without wires; run from the repository root
# usage: syn/bch/run.sh [output folder]
exec sh syn/unit.sh -nordff kb_bch rtl/core/kb_bch.f "${1:-build/syn/bch}"
