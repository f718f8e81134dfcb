Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

* ``test-top-sharing-extreme``: with all four carriers saturated and weights 0, 255, 8 and 32, the carrier with weight 255 receives 197,728 spare slots in 64 intervals against a share of 298,739 (-34%), and the carriers with weights 8 and 32 receive about three times their shares. Its credit_ok is low in 6,594 cycles of the 64 intervals (none for the others), and while it is unranked its spare slots go to the others.
* ``test-top-relock``: carriers 1 and 2 at 4.0e-3 with skipping off (channel seeds 1602 and 1603) keep 8 and 7 residual bits in their first delivered block, with NONZERO 5 and 4, while all four carriers are loaded. This happens before carrier 0 loses lock, so the relock is not the cause, and both carriers have at least 3,796 slots in every interval. The model delivers these blocks clean. Carrier 0 itself loses lock, relocks and delivers clean blocks at the fixed latency as specified. Carrier 0 (skipping on) has 0 to 1,302 slots per interval after the relock, with credit_ok low in 2,402 cycles of 9 intervals, which matches the known kb_supd throttle.
* ``test-top-miscorrection-retired``: the row of set 5 after lock whose decode points into rows 0 to 15 of block 4 is decoded while block 4 retires and no corrected result of it leaves kb_supd, and block 4 is delivered clean. The design however flips 3 more bits of block 6 than the model (CORR_ONES 18 against 15, 3 residual bits in that block), and the model leaves exactly the 15 stall bits there.
* ``test-top-weights-in-service``: with all four carriers saturated and WEIGHT of carrier 1 changed from 2 to 16 in service, the change applies at the next interval start and every floor is kept, but carrier 0 (weight 1) receives 4,624 spare slots over the 24 intervals after the change against a share of 4,320 (+7.0%). The other three carriers are within 0.6% and all four were within 3.4% before the change.
* ``test-top-rx-reconfig``: an RX_CFG write while locked clears PENDING.RX_CFG 17 to 19 cycles after the line word that holds the marker of the next block (cycle 15,625, clear seen at 15,644), where the specification applies it at that marker. The case allows 8 cycles. The disable shows the same delay (marker at cycle 19,525, clear seen at 19,543). In the same run carrier 0 reads BLOCKS 23 in a snapshot taken in the middle of its 23rd delivered block, where carriers 2 and 3 read the number of whole blocks out on their client ports.
* ``test-top-line-stop``: carrier 2 at 4.0e-3 (channel seed 1303, lock at block 2) keeps 6 residual bits in its first delivered block while the other three carriers run at 4.0e-3. The floor-budget model delivers that block clean, and so does the design when the other three carriers run on clean lines. Carrier 2 uses only 879 to 1,278 slots per interval after its first set is active, with credit_ok low in 68% of the cycles, where the model may spend up to 2,550. The line stop itself behaves as specified.
* ``test-wmem-guard-carry``: toggles for rows 0 to 3 of the next block, chosen while the last 32 rows of the retiring block are read and offered 7 cycles later, are written after the retirement read of their row (kb_wmem_chk reports each one, and ret_flip misses them). The guard counts rows of the retiring block only (see below).
* ``test-sched``: at the middle size (64 rows, interval 100, floor 320) the sharing case with weights 10:255:60:31 ends at -6.18% (weight 255) and +8.24% (weight 60) against the 5% limit. The ranking is formed one cycle ahead from counts two cycles old, so a carrier stays in the floor group for up to 47 slots past its floor. These slots are charged to its deficit, but at that size they are a seventh of the 320 spare slots of an interval, more than the fair share of a light carrier. The case with weights 1:2:3:4 passes at that size,, and at full size both cases are within 0.2%.

Features not yet built
----------------------

* The planned top-level case rate-100g of doc/test_plan.rst.
* Coverage and formal targets.
* The RAM wrappers map arrays over 4,096 bits to the ASAP7 fakeram7 and fakeregfile macros, but ``make synth`` and ``make pnr`` do not exist yet.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make pnr`` does not exist yet.
* Four-carrier targets at the top (isolation, sharing by weight, latency on all carriers, relock while others run, weights changed in service) and the other planned cases of doc/test_plan.rst.
* Coverage, and the formal targets of every unit but kb_sched.
* The RAM wrappers hold only a behavioural model. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so ``make synth`` and ``make pnr`` do not exist yet.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.
* kb_top has not been synthesized as a whole. ``make synth`` runs end to end on single units (kb_bch, kb_syn, kb_enc, kb_rxsync, kb_txfrm, kb_out, kb_regs and kb_stat through ``syn/synth.sh`` with ``DESIGN_NAME`` set), but its first full run was stopped by the out-of-memory killer after 63 minutes, in the technology mapping of the fine synthesis pass, at a peak of 5.6 GB while other jobs held the rest of the 24 GB machine. The cells and area per unit at the top, the macro count and area, and the worst setup slack of the whole design are therefore not measured.

Missed targets and weaknesses
-----------------------------

* The timing of the redesigned kb_supd at full size is not known. ``make syn-supd`` was started on the redesigned RTL and had not finished when this change landed, so there is no slack or cell count for it. The longest path expected is the judging cycle, from the candidate registers through the window checks, the bank room and the flip credit of four serial candidates, to the apply stage, the release registers and the change bits. The result queue holds 24 entries of 16 result slots per carrier in flops (about 17,000 bits per carrier), not in a RAM macro.
* The flip budget of 8 per cycle is a rate. Each carrier banks up to 4 flips, so the four carriers together can apply up to 16 flips in one cycle, and at most 8 N + 16 in any N cycles.
* The second release port of a lane is shared by the carriers in rotation. A carrier whose judged result still waits for its lane's port cannot judge the next result of that lane, so another carrier's releases can delay it by up to three cycles. This is the one coupling between carriers besides the flip budget, and the floor statement of the specification does not allow for it. No test has shown it to cost a floor slot.
* The four-carrier case "result credits run out" of ``test-supd`` fails: credit_ok never falls. The result queue now counts issue cycles in flight and entries of corrected results, and the case's heavy errors give too few corrected results per cycle to fill 24 entries, so it no longer reaches the path it was written for. It needs traffic that holds a carrier's head by its flip credit for long stretches.
* The kb_supd proof (``make formal-supd``) is bounded at 6 cycles from reset, which reaches the write queues but not a full queue. Step 6 of a deeper run did not finish within 15 minutes.
* kb_supd takes at most one result queue entry (one return cycle) per cycle. A backlog of entries with few results each therefore drains only in cycles in which the carrier has no new corrected result.
* The pipelined kb_sched misses 400 MHz. ``make syn-sched`` at full size was stopped by the machine running out of memory during technology mapping, so there is no full-size figure. The same flow (``syn/unit.sh -nordff -place``) at 4 carriers, 4 lanes and 128 rows, which keeps the 192 positions of a lane and the four-carrier ranking, gives a worst setup slack of -1,930 ps at 2.5 ns with 126,776 cells. The grant, ranking and accounting paths meet the clock. The failing paths are the scan of one lane, from the registered SKIP_OFF and window through the 192-position search and its encoder into the candidate queue, the pointer and the held bits. The scan must be split into two stages (group flags, then the pick inside a group) before the unit can be laid out. The single-cycle design it replaces missed 2.5 ns by 8,985 ps at full size (386,414 cells).
* kb_supd misses 400 MHz at full size: worst setup slack -1,315 ps under the same conditions, 515,524 cells (``make syn-supd``). The failing paths start at the window inputs (win_oldest, win_retire_ng) and the result queue read pointer and end in the apply registers of a carrier (position, crossing address and generation, toggle column, stale flag) and in the bank reservation registers.
* kb_supd applies corrected results more slowly than the reference model that fixed the correction target. In the loaded blocks after lock, validation runs at about 0.7 results per cycle for one carrier, because the in-order head waits on flip bank and lane bank reservations about half the time, and the full result queue then holds back issue to 800 to 1,300 decodes per interval for that carrier. The model applies every result at a fixed latency within the floor budget of 2,550. With two priming blocks this difference alone left 2 residual bits in the first delivered block of ``test-top-correct`` (channel seed 201), which the model corrected, after a pair of miscorrections that both also make. With three priming blocks the three correction cases pass, but the design has less margin at the target than the model shows. The model does not yet include in-order validation, the bank reservations or the flip pool, and the isolation target, which counts slots per interval, is not yet measured at the top. These figures come from instrumented runs of ``test-top-correct`` and are not measured by a committed target.
* The ingress buffer of kb_rxsync (8 rows of 520 bits, 4,160 bits) is an array above 4,096 bits that stays in flops. No 1R1W macro of 8 words exists, so ``syn/config.mk`` raises the flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size, and any larger array still fails synthesis.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 13 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).

* The guard G covers the rows of the retiring block only. The reads of the next block begin about 8 cycles after the last read of the retiring block, and until then none of its rows counts as retired, so a toggle validated in the last 27 cycles of a block's reads for one of the first rows (up to about 10) of the next block can reach the flip plane after the read of its row. The bit then leaves uncorrected and uncounted, and kb_wmem_chk reports the toggle (``test-wmem-guard-carry``). A fix needs the guard to carry over into the next block (for example a limit of N + G - ROWS rows in it) in kb_wmem, kb_sched and kb_supd.

Verification notes
------------------

* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern, none applies these operators to a signal declared inside a generate loop, and loop properties compare registered copies of each iteration under ``|->``.
* The eqy configuration that proves mutant m32 equivalent has not yet been shown to reject a real fault of the same partition, and the waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* ``make formal-sched`` is a bounded proof of depth 28. It covers the first interval after reset at the proof size and not the intervals after it, which only simulation checks (a_floor_met in kb_sched_chk).
* Mutant rows m04 and m23 named lines of kb_sched that the pipelined scheduler no longer has, so they left ``dv/mutants/mutants.tsv`` by its rule. No rows were drawn in their place, so kb_sched has no mutant until the next draw, and the results table of doc/mutants.rst still lists them.
