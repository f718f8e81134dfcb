Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Features not yet built
----------------------

* Top-level tests: the end-to-end tests of kb_top (transmit match, correction at the recorded BER, stall, syndrome invariant, reset, latency) are being written and do not yet run in CI, so no target is claimed at the top.
* Four-carrier targets (isolation, sharing by weight at the top, latency on all carriers) are not yet tested at the top level.
* Coverage and formal targets do not exist yet.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make synth`` and ``make pnr`` do not exist yet.
* kb_rxsync and kb_out do not build at the proof size (8 rows). The gearbox completes at most one row per line word, so it needs at least 320 bits per row, and kb_out needs a frame in which whole client words fit. The proof size is only needed for kb_sched and kb_supd.

Verification notes
------------------

* Verilator 5.052 evaluates ``$past``, ``$stable`` and ``|=>`` inside a generate loop with the wrong loop iteration. The checkers of kb_regs and kb_stat use registered copies and ``|-> ##1`` instead. The other bound checkers have not yet been read for this pattern, so a property of that form in a generate loop may check the wrong iteration without failing.
* The sharing test of kb_sched at the middle size (64 rows, interval 96) passes at +4.55% against a 5% limit, because carrier 0 reaches its floor first in every interval of that size. At full size the error is 0.3%.
