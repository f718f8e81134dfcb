Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

Each target below runs in CI, is listed in ``dv/known_failures.txt`` and does not fail the run.


* ``test-top-isolation-saturated``: carrier 0 at 4.0e-3 (channel seed 801) with skipping off and weight 0, beside three aggressors on random payload with skipping off and weight 255. The case expects 65 delivered blocks clean at the latency 5,850 + K_OUT and at least 2,550 slots in every interval. The slots hold (at least 2,550 in each of 70 intervals), but 7 delivered blocks keep 24 residual bits and NONZERO is 39 (10 blocks, 28 bits and 48 with the shared release turns of kb_supd and the earlier refill rule of kb_sched). The reference model with the floor budget alone and skipping off leaves residual bits in 25 of 65 delivered blocks of the same channel at the line phase of the case (120 bits, NONZERO 176, ``kb_replay --seed 801 --skip-off --offset 30``) and in 26 to 55 over 39 phases 25 cycles apart, and none with skipping on at any of them. The specification (Correction target, Skipping and the targets) now owes the correction target and the error-free part of the isolation target only to a carrier with skipping on, and owes a carrier with skipping off and weight 0 its floor, the fixed latency and its counters, but not error-free blocks. The case therefore expects more than the specification owes. It stays as written, and ``test-top-isolation-saturated-skip`` is the case that the specification owes.
* ``test-top-sharing-weights-1-255``: four saturated carriers with weights 1, 255, 1 and 255. The expected spare slots over 64 intervals are 675 for each weight-1 carrier and 172,125 for each weight-255 carrier, within 5%. With the refill cap, M from the eligible weights, the deficit group and the refill in the deficit order, carrier 2 receives 678 (+0.44%) and the weight-255 carriers are within 0.3%, but carrier 0 receives 728 (+7.85%). The case counts 439 of those 728 spare grants in lanes where no other ranked carrier had a head that passed the check (84 of carrier 2's 678), so they are the work-conserving leftovers of lanes in which both weight-255 carriers had no checked head, and carrier 0 ends the window at a deficit of -49 that the refills of 1 had not yet paid back. A trace of the first 40 of these grants puts every one of them in the last three cycles of an interval (interval cycles 971 to 973), where carriers 1 and 3 have no checked head in any lane. The sets of every carrier leave in those cycles, and a saturated carrier then has both held candidates of every lane in the leaving set and no checked head in the cycle of the leave and the two after it (design review finding 46, not fixed). The deficit clears of findings 40 and 42 leave the figures of the case unchanged. At 675 slots a deficit of 34 at either end of the window is enough to miss the target. Before the change the weight-1 carriers received 1,388 and 1,196.
* ``test-top-sharing-extreme``: four saturated carriers with weights 0, 255, 8 and 32. The specification owes the weight-0 carrier exactly 2,550 slots in every interval and no spare slot under saturation (Ranking). It receives 1 spare slot over 64 intervals (one interval of 2,551), in a lane where no other ranked carrier had a head that passed the check, which is the kind of grant that the lost heads of design review finding 46 leave to a carrier of weight 0. The cycle of that grant was not traced. With the refill rule before the deficit clears of findings 40 and 42 and the shared release turns of kb_supd the carrier received 18. The case allowed up to 15 slots per interval before.
* ``test-sched-leave``: four saturated carriers with skipping off and weights 1, 255, 1 and 255, whose oldest sets leave once per interval in the same cycle. Expected: every carrier holds a checked head in every lane in every cycle, since each lane keeps far more than DEPTH + 1 ready codewords. Seen: 1,712 lane-cycles without a checked head in 16 intervals at the middle size, 1,648 of them in the four cycles from a leave, and 2,423 at full size, 2,293 of them in those cycles (64 leaves at each size). This is design review finding 46.
* ``test-sched-transition-mid``: the four sharing cases of test-sched that follow a change of weight, work or credit, at the middle size (4 carriers, 16 lanes, 64 rows, interval 100, floor 320). Expected: the spare slots of the next 64 intervals within 5% of the weights. Seen: weights 255:1:255:1 changed to 1:255:1:255 give the weight-1 carriers +20.00% each, weight 0 then 1:255:255:255 gives carrier 0 +60.83%, weights 255:1:2:4 with carrier 0 in two lanes then saturated give carriers 1 to 3 -38.59%, -38.59% and -11.73%, and weights 1:255:1:1 with carrier 1 credited one cycle in 8 give the weight-1 carriers -39.53%, -65.99% and -29.45%. An interval has 320 spare slots at this size, so a weight-1 carrier is owed 27 to 79 slots in 64 intervals, and one refill of it alone is 16. The same cases pass at full size in ``make test-sched``, and the steady weights 1:255:1:255 at the middle size give ±20% in the model of kb_sched as well, so the target is met at the product size only.

Features not yet built
----------------------

* ``make pnr`` has laid out kb_regs and kb_stat, both clean at both corners. kb_txfrm was in detailed routing from commit 6d89158 when this was written, with kb_bch, kb_out and kb_rxsync queued behind it, and kb_wmem, kb_syn and kb_enc have not been laid out. Only one layout runs at a time on the shared machine, and kb_stat alone (21,463 instances) took 88 minutes there with two threads. kb_sched and kb_supd are left out of the layouts while they are pipelined for timing.
* The full-design figures of ``make synth``. Two runs through the flow's own synthesis step produced no figure. The first was stopped by the out-of-memory killer after 63 minutes at a peak of 5.6 GB while other jobs held the rest of the machine, and the second spent more than 20 minutes in Yosys's SAT-based resource sharing (share) at 3.4 GB and was stopped unfinished. ``make synth`` now maps each unit in its own Yosys process without share. Its first full run, on the RTL of commit c1e3d4b, mapped nine of the eleven units at up to 1.2 GB per process and had not finished kb_sched and kb_supd when this list was written, so there is no full-design figure yet. The best figures are those of single units through the flow (in the README).
* The gate-level checks of the synthesized netlist (one top-level test, and leaving reset from X in Icarus with every control output known) have not run, because there is no full-design netlist yet. The top-level testbench runs at full size only.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.

Missed targets and weaknesses
-----------------------------

* ``make synth`` maps each unit with abc and no buffering and times the netlist before any repair, so nets of high fanout set its slack. kb_out alone reports -1,774 ps there (the select of the packer's fine shift drives 1,104 pins), against +878 ps for the same RTL through the flow's synthesis (README). The full-design figure of ``make synth`` can carry the same pessimism.
* kb_sched has no full-size timing figure. ``make syn-sched`` at full size was tried twice on the pipelined design before the scan was split and stopped both times (a SAT pass of Yosys that did not finish, then the out-of-memory killer during technology mapping), and it has not been run since. At 4 carriers, 4 lanes and 128 rows (interval 975, floor 960), which keeps the 192 positions of a lane and the four-carrier ranking, ``syn/unit.sh -nordff -place`` with Yosys's synth run with -noshare (a change made to a copy of the script for the run, because the share pass had stalled on kb_sched) gives 130,686 cells and a worst setup slack of +130 ps at 2.5 ns after placement and buffering. The worst path runs from the SKIP_OFF input to the refill register of kb_sched_arb, and the worst register-to-register path (+182 ps) from the registered SKIP_OFF through the search stage of a lane into its row register. Before the scan was split the same size missed by 1,930 ps. These figures predate the refill cap, the deficit group and the refill in the deficit order, which add a comparison of the deficit with the prefix counts ahead of the grant, an adder ahead of the pairwise deficit order and the eligible weights ahead of the refill register, and they have not been measured again.
* The timing of the redesigned kb_supd is not known. ``make syn-supd`` was started twice on the redesigned RTL, and both ended in Yosys (the first was killed after 40 minutes, the second was stopped after 35 minutes to free the shared machine), so there is no slack or cell count. The longest path expected is the judging cycle, from the candidate registers through the window checks, the bank room and the flip credit of four serial candidates to the apply stage, the release registers and the change bits. The design it replaced missed by 1,315 ps with 515,524 cells.
* Design review finding 46: a saturated carrier loses its checked head in every lane for three cycles at nearly every set leave, because its held candidates are then in the leaving set. The lanes go to whichever carrier still has a current head, as spare slots charged to it, or stay idle. The fix belongs to the scan and queue of kb_sched_lane and is not built.
* Design review finding 41: spare slots taken by light carriers in lanes that a heavier carrier cannot use are charged to their deficits, and that debt is repaid for tens of intervals once the heavier carrier uses every lane. With weights 1, 255, 1 and 1 and carrier 1 in lanes 0 to 7 for 16 intervals, then saturated, the cycle-level model gives each weight-1 carrier -44.8% of its share over the next 64 intervals (-31.6% with lanes 0 to 11), against the 5% sharing target. No bound tried in the model (a lower clamp at a refill, no charge in uncontested lanes, a clamp at the end of an interval) fixes it without breaking plain saturation, and no test covers it.
* Design review finding 47: a carrier whose corrected results all fall in one lane is judged below one per cycle while a block arrives, because every kb_syn delta of that lane bank after the first takes a cycle that no spare credit covers. ``make test-supd-one-lane-full`` judged 93 one-flip results of lane 15 in 95 cycles (0.979 per cycle) at full size while three rows of the lane arrived, and credit_ok stayed high. The sustained rate, about 0.967 per cycle at the nominal row rate, and the loss of credit_ok about once in 30 cycles after the backlog of 10 fills were worked out by hand and have not been run, because the testbench runs out of corrections in one lane after about 100 cycles. The architecture asks for one judged result per cycle in one lane, and the design is unchanged.
* Design review finding 48: the right-half flips of one result all go to one flip bank, one toggle each, so results of one lane that flip two bits of their own row are judged at one per two cycles. ``make test-supd-one-lane-full`` judged 31 such results in 61 cycles (0.508 per cycle) at full size. Merging the flips of one result into one toggle entry would fix it and has not been built.
* The result credit register of kb_supd runs one cycle behind the grant stage of kb_sched and keeps one credit for the decision of the current cycle, where the architecture places the register in the grant stage itself.
* The flip budget of 8 per cycle is a rate. Each carrier banks up to 4 flips, so the four carriers together can apply up to 16 flips in one cycle, and at most 8 N + 16 in any N cycles.
* With skipping on, a loaded carrier at 4.0e-3 has credit_ok low in about half of its cycles in its first blocks after lock (``test-top-line-stop``: 948 to 1,753 slots per interval, credit_ok low in 3,180 cycles of 8 intervals; ``test-top-relock``: 0 to 1,884 slots per interval after the relock, credit_ok low in 1,172 cycles of 9 intervals). Those carriers deliver clean blocks, and every ready codeword of theirs is issued within the bound of Ranking in the cycles that it counts, but the bound counts only cycles with credit_ok, so a carrier held by credit_ok with ready work is measured only by the floor rule, which does not owe it the floor at that load.
* ``make formal-supd`` misses its target, which is an unbounded proof that kb_supd neither loses nor duplicates a flip or a syndrome delta. The apply stage, the judgment and the write queues are each proved alone for every reachable state, but the whole unit only by a bounded check of 6 cycles from reset. That bound reaches the first deltas but no toggle (step 6 of the cover task), no full write queue (step 7) and no full result RAM (step 9), so the fallback target of a bounded check that reaches full queues is missed as well. Every proof by k-induction of the whole unit ran for more than 15 minutes without a result, with the parts proved and assumed, with the outputs of the apply stage and of the judgment cut free, and with one carrier, and a bound of 7 cycles did not finish within 20 minutes (doc/supd.rst, Formal). Full queues are checked in simulation only, by kb_supd_chk and the checkers of the parts. ``make formal-sched`` proves the floor by k-induction for every interval after reset, but it still assumes the readiness of every lane at the candidate level (a checked head of the carrier in every lane from cycle 3 after reset) instead of deriving it from the bitmaps and the releases, so a fault that starves a candidate queue is caught only in simulation (a_floor_met in kb_sched_chk).
* Coverage. The top-level model counts cover points only, because its line-instrumented build took over an hour on this machine, so the line and branch figures of ``make coverage`` come from the unit tests alone. The four-carrier and full-size kb_supd models count cover points only as well, because their line-instrumented builds were the longest of the unit tests.
* The ingress buffer of kb_rxsync (8 rows of 520 bits, 4,160 bits) is an array above 4,096 bits that stays in flops. No 1R1W macro of 8 words exists, so ``syn/config.mk`` raises the flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 10 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).
* The mutant draws placed no row in kb_sched or kb_supd, so the two rebuilt units carry no mutant. Row m13 left the table because the hold stage of the client buffer removed its line, and no row has been drawn in its place, so the table holds 29 rows. A mutant of kb_supd runs test-supd, which builds four models, so the rows for kb_sched and kb_supd also need a narrower target to keep CI within its time.
* CI time misses its thirty-minute aim. ``bash .ci/run`` on a clean clone with an empty HOME took 45 minutes 8 seconds of wall time on this machine's eight cores, while a review process and, in its first minutes, a synthesis run shared it. The pool kept only about four cores busy for its first half hour, because it reserves 2 GB per compile job for each Verilator build and let the top-level model (28 minutes to build with four compile jobs), the four kb_supd models and the first mutants hold its memory budget, so no test could start beside them. The full-size kb_supd model (15 minutes with one compile job) started only after 28 minutes and ended the run. CI on two cores has not been measured. From the total CPU time of about 300 minutes it is expected to take about 2 hours 30 minutes there, above the 120-minute limit. The next cuts are a smaller memory reservation for the builds, the full-size kb_supd build started first, and cheaper builds of the large models.

Verification notes
------------------


* Every top-level case of ``dv/tb/top/top.mk`` was run on the design with the judged release port per carrier and lane, six credits per bank of kb_wmem and the changed refill rule of kb_sched, before the checks of the ready-codeword bound, the exact floor of a weight-0 carrier, the line stop, the loss of lock and the syndromes at every window boundary of correct4 were added. Those checks were run on the design before the release ports, where doc/test_plan.rst gives their results.
* The floor rule of the specification owes the floor only in intervals where every lane holds at least three ready codewords of the carrier in every cycle. No carrier met that condition with skipping on in any interval of the slot-counting cases run on the design of this list (carrier 1 of rx-reconfig was owed 3 intervals while its SKIP_OFF applied, and met them), so for carriers with skipping on the rule asks nothing and the ready-codeword bound of Ranking is what they are checked against. The bound holds on every carrier of every slot-counting case. The longest wait is 641 counted cycles of the 768 (carrier 0 of test-top-isolation-saturated, skipping off), and carriers with skipping off beside saturated carriers all wait more than 600. A carrier that kept skipping on waits at most 165 (carrier 1 of test-top-contention).
* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker of kb_sched and kb_supd was read again for this pattern on the merged design: ``kb_sched_chk.sv`` (kb_sched_chk and kb_sched_lane_chk), ``kb_sched_arb_chk.sv``, ``kb_supd_chk.sv`` (kb_supd_chk and kb_supd_top_chk), ``kb_supd_carrier_chk.sv``, ``kb_supd_judge_chk.sv``, ``kb_supd_apply_chk.sv`` and ``kb_supd_wqueue_chk.sv``. None of them has the pattern, so nothing was changed. The only sampled-value functions and ``|=>`` are a_pointer_moves_past and a_set_beats_clear in kb_sched_lane_chk and the flip credit hold in kb_supd_chk, and each sits at module level of a checker bound to every instance. The properties inside generate loops use ``|->`` on port bits or compare registered copies of each iteration (grant_reg in kb_sched_chk, expected_reg and bound_reg in the refill part of kb_sched_arb_chk, sent_reg in kb_supd_apply_chk). A small model run in Verilator 5.052 showed the difference: ``$past`` of a wire declared in a generate loop failed on every iteration once the iterations carried different values, while the same check at module level of a module instantiated in the loop, and a registered copy compared under ``|->``, failed only on the iteration with the planted fault.
* The waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The Murphi models judge up to two results per cycle (kb_supd judges four) and leave out the block generation of toggles, the epoch and the flush.
