Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

* ``test-sched``: at the middle size (64 rows, interval 100, floor 320) the sharing case with weights 10:255:60:31 ends at -6.18% (weight 255) and +8.24% (weight 60) against the 5% limit. The ranking is formed one cycle ahead from counts two cycles old, so a carrier stays in the floor group for up to 47 slots past its floor. These slots are charged to its deficit, but at that size they are a seventh of the 320 spare slots of an interval, more than the fair share of a light carrier. The case with weights 1:2:3:4 passes at that size,, and at full size both cases are within 0.2%.

Features not yet built
----------------------

* Four-carrier targets at the top (isolation, sharing by weight, latency on all carriers, relock while others run, weights changed in service) and the other planned cases of doc/test_plan.rst.
* Coverage, and the formal targets of every unit but kb_sched.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make synth`` and ``make pnr`` do not exist yet.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.
* kb_top has not been synthesized as a whole.

Missed targets and weaknesses
-----------------------------

* The pipelined kb_sched misses 400 MHz. ``make syn-sched`` at full size was stopped by the machine running out of memory during technology mapping, so there is no full-size figure. The same flow (``syn/unit.sh -nordff -place``) at 4 carriers, 4 lanes and 128 rows, which keeps the 192 positions of a lane and the four-carrier ranking, gives a worst setup slack of -1,930 ps at 2.5 ns with 126,776 cells. The grant, ranking and accounting paths meet the clock. The failing paths are the scan of one lane, from the registered SKIP_OFF and window through the 192-position search and its encoder into the candidate queue, the pointer and the held bits. The scan must be split into two stages (group flags, then the pick inside a group) before the unit can be laid out. The single-cycle design it replaces missed 2.5 ns by 8,985 ps at full size (386,414 cells).
* kb_supd misses 400 MHz at full size: worst setup slack -1,315 ps under the same conditions, 515,524 cells (``make syn-supd``). The failing paths start at the window inputs (win_oldest, win_retire_ng) and the result queue read pointer and end in the apply registers of a carrier (position, crossing address and generation, toggle column, stale flag) and in the bank reservation registers.
* kb_supd applies corrected results more slowly than the reference model that fixed the correction target. In the loaded blocks after lock, validation runs at about 0.7 results per cycle for one carrier, because the in-order head waits on flip bank and lane bank reservations about half the time, and the full result queue then holds back issue to 800 to 1,300 decodes per interval for that carrier. The model applies every result at a fixed latency within the floor budget of 2,550. With two priming blocks this difference alone left 2 residual bits in the first delivered block of ``test-top-correct`` (channel seed 201), which the model corrected, after a pair of miscorrections that both also make. With three priming blocks the three correction cases pass, but the design has less margin at the target than the model shows. The model does not yet include in-order validation, the bank reservations or the flip pool, and the isolation target, which counts slots per interval, is not yet measured at the top. These figures come from instrumented runs of ``test-top-correct`` and are not measured by a committed target.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 13 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).

Verification notes
------------------

* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern, none applies these operators to a signal declared inside a generate loop, and loop properties compare registered copies of each iteration under ``|->``.
* The eqy configuration that proves mutant m32 equivalent has not yet been shown to reject a real fault of the same partition, and the waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* ``make formal-sched`` is a bounded proof of depth 28. It covers the first interval after reset at the proof size and not the intervals after it, which only simulation checks (a_floor_met in kb_sched_chk).
* Mutant rows m04 and m23 named lines of kb_sched that the pipelined scheduler no longer has, so they left ``dv/mutants/mutants.tsv`` by its rule. No rows were drawn in their place, so kb_sched has no mutant until the next draw, and the results table of doc/mutants.rst still lists them.
