Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

* ``test-top-correct``: at 4.0e-3 with channel seed 201 the first delivered block keeps 2 residual bits, CORR_ONES is one short of the errors received as 1, and NONZERO reads 2, so the design reports the two codewords it left uncorrected. The other 63 blocks are clean. Whether the reference model corrects this seed and lock position fully has not yet been checked, so it is not known whether this is a design fault or a limit of the code at the first delivered block. Before kb_rxsync searched the first line word after reset, lock came one block later, and all 64 delivered blocks of that run were clean.

Features not yet built
----------------------

* Four-carrier targets at the top (isolation, sharing by weight, latency on all carriers, relock while others run, weights changed in service) and the other planned cases of doc/test_plan.rst.
* Coverage and formal targets.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make synth`` and ``make pnr`` do not exist yet.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.
* kb_supd, kb_sched and kb_top have not been synthesized, so their timing at 400 MHz is unmeasured.

Verification notes
------------------

* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern, none applies these operators to a signal declared inside a generate loop, and loop properties compare registered copies of each iteration under ``|->``.
* ``test-top-syndrome-invariant`` compares each set for the last time at the window boundary before the one at which it leaves, because the arriving block overwrites the set's left half from then on. Changes made to a set in its last window interval are therefore not compared at the top. Comparing the leaving set would need the retired rows to be kept by the testbench as they are read.
* The eqy configuration that proves mutant m32 equivalent has not yet been shown to reject a real fault of the same partition, and the waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The sharing test of kb_sched at the middle size (64 rows, interval 96) passes at +4.55% against a 5% limit, because carrier 0 reaches its floor first in every interval of that size. At full size the error is 0.3%.
