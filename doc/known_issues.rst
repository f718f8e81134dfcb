Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

* ``test-top-sharing-extreme``: with all four carriers saturated and weights 0, 255, 8 and 32, the carrier with weight 255 receives 197,728 spare slots in 64 intervals against a share of 298,739 (-34%), and the carriers with weights 8 and 32 receive about three times their shares. Its credit_ok is low in 6,594 cycles of the 64 intervals (none for the others), and while it is unranked its spare slots go to the others.
* ``test-top-line-stop``: carrier 2 at 4.0e-3 (channel seed 1303, lock at block 2) keeps 6 residual bits in its first delivered block while the other three carriers run at 4.0e-3. The floor-budget model delivers that block clean, and so does the design when the other three carriers run on clean lines. Carrier 2 uses only 879 to 1,278 slots per interval after its first set is active, with credit_ok low in 68% of the cycles, where the model may spend up to 2,550. The line stop itself behaves as specified.

Features not yet built
----------------------

* Four-carrier cases at the top for relock while the others run and for weights changed in service, and the other planned cases of doc/test_plan.rst.
* Coverage and formal targets.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make synth`` and ``make pnr`` do not exist yet.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.
* kb_top has not been synthesized as a whole.

Missed targets and weaknesses
-----------------------------

* kb_sched misses 400 MHz at full size by a wide margin: worst setup slack -8,985 ps at 2.5 ns on the ASAP7 slow corner, 386,414 cells, after global placement and buffering with an ideal clock (``make syn-sched``). The failing paths run in one cycle from the skip_off input through the per-lane ready scan, the carrier ranking and the grant into the issue, pointer, dirty and in-flight registers. The scan and the ranking must be split into pipeline stages, with the in-flight marking of a grant forwarded to the next scan, before the unit can be laid out.
* kb_supd misses 400 MHz at full size: worst setup slack -1,315 ps under the same conditions, 515,524 cells (``make syn-supd``). The failing paths start at the window inputs (win_oldest, win_retire_ng) and the result queue read pointer and end in the apply registers of a carrier (position, crossing address and generation, toggle column, stale flag) and in the bank reservation registers.
* kb_supd applies corrected results more slowly than the reference model that fixed the correction target. In the loaded blocks after lock, validation runs at about 0.7 results per cycle for one carrier, because the in-order head waits on flip bank and lane bank reservations about half the time, and the full result queue then holds back issue to 800 to 1,300 decodes per interval for that carrier. The model applies every result at a fixed latency within the floor budget of 2,550. With two priming blocks this difference alone left 2 residual bits in the first delivered block of ``test-top-correct`` (channel seed 201), which the model corrected, after a pair of miscorrections that both also make. With three priming blocks the three correction cases pass, but the design has less margin at the target than the model shows. The model does not yet include in-order validation, the bank reservations or the flip pool. These figures come from instrumented runs of ``test-top-correct`` and are not measured by a committed target. ``test-top-rate`` measures one carrier at 4.0e-3 with skipping off at 0.52 validated results per cycle, with credit_ok low in about two thirds of the cycles, and still at least 3,632 slots in every interval, and the isolation cases keep the floor of carrier 0 beside three aggressors.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 13 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).

Verification notes
------------------

* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern, none applies these operators to a signal declared inside a generate loop, and loop properties compare registered copies of each iteration under ``|->``.
* The eqy configuration that proves mutant m32 equivalent has not yet been shown to reject a real fault of the same partition, and the waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The sharing test of kb_sched at the middle size (64 rows, interval 96) passes at +4.55% against a 5% limit, because carrier 0 reaches its floor first in every interval of that size. At full size the error is 0.3%.
