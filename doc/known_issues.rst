Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

Each target below runs in CI, is listed in ``dv/known_failures.txt`` and does not fail the run.


* ``test-top-isolation-saturated``: carrier 0 at 4.0e-3 (channel seed 801) with skipping off and weight 0, beside three aggressors on random payload with skipping off and weight 255. The case expects 65 delivered blocks clean at the latency 5,850 + K_OUT and at least 2,550 slots in every interval. The slots hold (at least 2,550 in each of 70 intervals) and no result is discarded by the window rule, but on the RTL of commit 3d64bd9 3 delivered blocks keep 13 residual bits and NONZERO is 30. The reference model with the floor budget alone and skipping off leaves residual bits in 39 of 65 delivered blocks of the same channel at the line phase of the case (141 bits, NONZERO 207, ``kb_replay --seed 801 --skip-off --offset 30``) and in 26 to 52 over 39 phases 25 cycles apart, and none with skipping on at any of them. The specification (Correction target, Skipping and the targets) now owes the correction target and the error-free part of the isolation target only to a carrier with skipping on, and owes a carrier with skipping off and weight 0 its floor, the fixed latency and its counters, but not error-free blocks. The case therefore expects more than the specification owes. It stays as written, and ``test-top-isolation-saturated-skip`` is the case that the specification owes.
* ``test-sched-transition-mid``: the four sharing cases of test-sched that follow a change of weight, work or credit, at the middle size (4 carriers, 16 lanes, 64 rows, interval 100, floor 320). Expected: the spare slots of the next 64 intervals within 5% of the weights. Seen with the lane deficits: weights 255:1:255:1 changed to 1:255:1:255 give the weight-1 carriers +20.00% and +60.00%, weight 0 then 1:255:255:255 gives carrier 0 +64.57%, and weights 255:1:2:4 with carrier 0 in two lanes then saturated give carriers 1 to 3 +7.46%, +6.18% and +8.42%. Weights 1:255:1:1 with carrier 1 credited one cycle in 8 pass (+0.78% at worst). An interval has 320 spare slots at this size, so a weight-1 carrier is owed 27 to 79 slots in 64 intervals, and one slot per lane, the granularity of a refill of the lane deficits, is already 20% to 60% of that. The same cases pass at full size in ``make test-sched``, so the target is met at the product size only.

Features not yet built
----------------------

* ``make pnr`` fails, because kb_wmem and kb_supd are laid out by their parts and some of their logic is in no layout. Laid out whole, kb_wmem maps to 99,084 cells with 168 macros at 256 rows and 4 lanes (73,447 at 132 rows and 2 lanes, because its 24 flip banks are fixed in number), and kb_supd to 117,173 cells at one carrier, 4 lanes and 8 rows, and layouts of about 45,000 cells (kb_syn at 64 rows, kb_rxsync) already take 12.4 and 14.6 GB in detailed routing, so neither fits the 23 GB of this machine. The parts are laid out alone at full size (syn/pnr/units.txt, README), but the logic of kb_wmem itself (the data-plane RAM decode, the retirement multiplexers and registers and the leave notice), of kb_supd itself (the result stage, the fan-out and the judging backlog) and of kb_supd_carrier itself (the candidates, change bits, result credit and releases), and kb_supd_derive, which has no clock for the SDC, are in no layout. ``make pnr`` reports them and fails.
* Some parts of kb_supd and kb_wmem have no finished layout, because this machine routes one unit of about 40,000 cells at a time (12 to 15 GB in detailed routing) and the others were stopped to keep memory for it. kb_supd_apply (41,390 cells from the flow's synthesis) was stopped in the first pass of detailed routing at 90% with 21,950 violations and 13.3 GB, kb_supd_results (16 fakeregfile_32x46) in the second pass with 3,809 violations, the data RAM wrapper kb_ram_1p in the first pass at 60% with 229 violations, and kb_supd_bank (as a lane bank) in the first pass at 80% with 351 violations. Whether those four layouts route clean and meet timing is not known.
* ``make pnr`` takes one row per module, so kb_supd_bank is laid out only as a lane bank (eight 44-bit sources with the probe) and not as a flip bank (four 22-bit sources, no probe), and kb_wmem_flipbank only at phase 2 of its four phases, which differ in one constant of the row address.
* ``make synth`` times each unit of kb_top alone against the 750 ps port budgets of syn/constraints.sdc. A path between two units is timed in two halves, one in each unit, and the halves are not added up, so a path whose halves each take more than the 750 ps their neighbour is given is not caught. Whether any path between units does so has not been checked.
* The gate-level checks run at a reduced size only. ``make gl-synth``, ``make gl-reset`` and ``make gl-loop`` take the size of ``GL_PARAMS``, by default one carrier, two lanes and 354 rows with an interval of 975 and a floor of 1,600, and the RTL benches take the same size. kb_rxsync needs at least 320 rows, a block must hold whole client words (the geometry check of kb_txfrm_chk), which 354 is the smallest row count at or above 320 to give, and the floor of one carrier needs two lanes. ``make gl-synth`` on the RTL of commit 75bdaf3 gives 747,253 cells, and ``make gl-reset`` passes on that netlist (compile 3 minutes 40 seconds at 7.7 GB, run 2 minutes 17 seconds at 2.9 GB). The full-size netlist of ``make synth`` (4,165,207 cells, RTL of commit 622c364) remains out of reach for Icarus here. Its compile ran out of 8 GB after 32 seconds, and at about 10 kB per cell it would need about 40 GB, beyond the 23 GB of this machine.
* ``make gl-loop`` has no result on a netlist. Its run on the 354-row netlist of commit 75bdaf3 had gone 9,000 cycles without a check failure when this was written, short of cycle 11,747 where its first block is due.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.

Missed targets and weaknesses
-----------------------------

* ``make synth`` times its netlist before placement, with no wire load and an ideal clock. abc leaves nets of high fanout unbuffered, so ``repair_design -pre_placement`` buffers them by gain before the reports. Without it the slack is far worse (kb_out -1,487.8 ps before and +943.8 ps after, kb_sched -3,048.5 ps and -28.2 ps), and the figures after buffering are an estimate of the slack after placement, not a sign-off.
* kb_supd_judge laid out alone misses setup at the slow corner by 255.0 ps, from the input cand_slot to the output flip_spend (``make pnr PNR_UNITS=kb_supd_judge``). The path is combinational through the unit, so alone it gets 1,000 ps between the two 750 ps port budgets. Inside kb_supd it runs from the candidate registers of the carrier (cand_entry_reg) through the judgment into kb_supd_flip, and kb_supd as a whole meets 2.5 ns in ``make synth`` (worst +279.0 ps), but no layout holds the path whole.
* Design review finding 47: a carrier whose corrected results all fall in one lane is judged below one per cycle while a block arrives, because every kb_syn delta of that lane bank after the first takes a cycle that no spare credit covers. ``make test-supd-one-lane-full`` judged 93 one-flip results of lane 15 in 95 cycles (0.979 per cycle) at full size while three rows of the lane arrived, and credit_ok stayed high. The sustained rate, about 0.967 per cycle at the nominal row rate, and the loss of credit_ok about once in 30 cycles after the backlog of 10 fills were worked out by hand and have not been run, because the testbench runs out of corrections in one lane after about 100 cycles. The architecture asks for one judged result per cycle in one lane, and the design is unchanged.
* Design review finding 48: the right-half flips of one result all go to one flip bank, one toggle each, so results of one lane that flip two bits of their own row are judged at one per two cycles. ``make test-supd-one-lane-full`` judged 31 such results in 61 cycles (0.508 per cycle) at full size. Merging the flips of one result into one toggle entry would fix it and has not been built.
* The leave cutoff of kb_sched (doc/interface.rst, Scan order) counts the judging backlog that a carrier has in kb_supd two cycles before a grant of its oldest set, but not the results still in the engines or the result stage then, nor writes that wait for bank room. A burst of corrections that starts within about 16 cycles of a leave can therefore still leave a grant of the oldest set without effect. Found in the review of the cutoff with a cycle model of the result queue: with one carrier loaded, rows at one per cycle and 8 two-flip results in every return cycle from the grant 13 cycles before g, the grant of g in the first closing cycle is judged about 56 cycles later, after the leave, and the grants of the nine cycles before it as well. This has not been measured in a run. At 126, 64 and 8 rows the cutoff is not built, so there a grant of the oldest set fewer than 14 cycles before its leave, plus the judging cycles of the results ahead of it, is still spent without effect.
* The result credit register of kb_supd runs one cycle behind the grant stage of kb_sched and keeps one credit for the decision of the current cycle, where the architecture places the register in the grant stage itself.
* The flip budget of 8 per cycle is a rate. Each carrier banks up to 4 flips, so the four carriers together can apply up to 16 flips in one cycle, and at most 8 N + 16 in any N cycles.
* With skipping on, a loaded carrier at 4.0e-3 has credit_ok low in about half of its cycles in its first blocks after lock (``test-top-line-stop``: 948 to 1,753 slots per interval, credit_ok low in 3,180 cycles of 8 intervals; ``test-top-relock``: 0 to 1,884 slots per interval after the relock, credit_ok low in 1,172 cycles of 9 intervals). Those carriers deliver clean blocks, and every ready codeword of theirs is issued within the bound of Ranking in the cycles that it counts, but the bound counts only cycles with credit_ok, so a carrier held by credit_ok with ready work is measured only by the floor rule, which does not owe it the floor at that load.
* ``make formal-supd`` proves that kb_supd neither loses nor duplicates a flip or a syndrome delta for every reachable state by assume-guarantee over the parts of an apply path, but one assumption is not discharged by a proof. The bank proofs assume that kb_wmem returns a credit only for a write it holds or takes in the same cycle, because kb_wmem has no proof. The same rule is checked in simulation only, by kb_wmem_chk in every build of ``make test-supd`` (doc/supd.rst, Formal).
* ``make formal-sched`` proves the floor from the readiness of the floor rule (three ready codewords per lane) only for a carrier that has SKIP_OFF set, is never flushed and sees a window that never moves (tasks floor0 and floor1). Across set leaves (tasks leave0 and leave1) it assumes the stronger condition of Scan order, three ready codewords outside the oldest slot, because the floor rule alone does not give a checked head there. A cover on a copy of the leave harness without that condition (proof size, carrier 0 credited, three ready codewords in every lane in every cycle, notices three and two cycles apart) reached a strobe cycle in which a lane of carrier 0 held no checked head. Whether this costs a carrier its floor at one leave per block has not been worked out. No interval after a flush of the tested carrier, no change of its epoch and no carrier with skipping on is proved, and only the proof size is proved (doc/sched.rst, Formal).
* kb_sched does not meet the floor rule of doc/interface.rst (Decode and update) for a carrier with skipping on. The rule owes the floor to three ready codewords per lane at the start of every counted cycle, but a held candidate whose dirty bit a write report clears fails the head check and is dropped, and the scan adds only one candidate per cycle, so the lane can miss its favoured decision cycles while other codewords are ready. A cover on a copy of the formal harness with SKIP_OFF left free (proof size, carrier 0 credited and never flushed, a window that never moves, three ready codewords in every lane in every cycle) found a first interval in which SKIP_OFF is cleared in cycle 8 and write reports with wr_nonzero low clear held candidates, and carrier 0 receives 33 slots against a floor of 40. kb_sched holds a checked head only for a carrier with SKIP_OFF set (Scan order), so the floor rule or the design must change. No case with SKIP_OFF clear for a whole interval has been run.
* Coverage. The top-level model counts cover points only, because its line-instrumented build took over an hour on this machine, so the line and branch figures of ``make coverage`` come from the unit tests alone. The four-carrier and full-size kb_supd models count cover points only as well, because their line-instrumented builds were the longest of the unit tests.
* The ingress buffer of kb_rxsync (8 rows of 520 bits, 4,160 bits) is an array above 4,096 bits that stays in flops. No 1R1W macro of 8 words exists, so ``syn/config.mk`` raises the flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size.
* The sharing bound of Ranking for two or three saturated carriers beside inactive ones is stated but no test measures it. The sharing cases of test-top and test-sched saturate all four carriers.
* Verilator puts line and branch points on always blocks only, so the alarm events and levels of kb_regs, which are continuous assignments, are measured by the checks of ``make test-regs`` and kb_regs_chk but not by the line figure of ``make coverage``.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 6 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).
* Mutants m42 and m43 of kb_supd are proved equivalent with eqy on kb_supd_apply alone, behind a mask of the data of every source whose valid is low and with the column table replaced by a stub. That the write queues and their probe never read such data is proved by ``make formal-supd``, but that kb_supd_carrier routes the sources of the apply stage to nothing but its banks rests on reading kb_supd_carrier, not on a proof (doc/mutants.rst).

* ``make test-top-sharing-half-lanes`` does not reproduce design review finding 41 at the top. With skipping on, the light carrier decodes each dirty codeword of lanes 0 to 7 about once, never reaches its floor and so banks no debt, and the case passed on the global deficit as well. Only ``make test-sched-debt``, which drives kb_sched directly, shows the finding.

Verification notes
------------------


* The fifteen slot-counting cases (sharing, sharing-extreme, sharing-weights-1-255, sharing-after-light, weights-in-service, isolation, isolation-random, isolation-saturated, isolation-saturated-skip, three-flip-victim, contention, line-stop, relock, rx-reconfig and correct4) were run on the RTL of commit 79de9e8, with the fix of design review finding 46, and are listed with their figures in doc/test_plan.rst. All pass except isolation-saturated and sharing-extreme, listed above, and contention, whose only same-bit meeting there did not show the lane order. The case now plants its meetings and passes (doc/test_plan.rst). The other top-level cases were not run on that commit.
* Every top-level case of ``dv/tb/top/top.mk`` ran in the CI run of commit 4284903 (README), with the removal of a leaving set's candidates in kb_sched, the pipelined kb_supd and every check of the harness. All pass except isolation-saturated and sharing-extreme, listed above.
* On the RTL of commit c1b0e9e, with the notice of a leave (design review finding 56) and the flush mask of the scan (finding 57), test-top-sharing-extreme, test-top-sharing, test-top-sharing-weights-1-255, test-top-relock and test-top-line-stop were run and pass (weights 0, 255, 8 and 32: no spare slot to the weight-0 carrier and the others within 0.04%; weights 1, 255, 1 and 255: +1.48%, -0.03%, +1.48% and +0.02%). With ``+trace`` the cycle-level model of kb_sched gave the unit's grants in all 73,141 cycles of test-top-sharing-extreme. The other top-level cases were not run on that commit.
* The floor rule of the specification owes the floor only in intervals where every lane holds at least three ready codewords of the carrier in every cycle. No carrier met that condition with skipping on in any interval of the slot-counting cases run on the design of this list (carrier 1 of rx-reconfig was owed 3 intervals while its SKIP_OFF applied, and met them), so for carriers with skipping on the rule asks nothing and the ready-codeword bound of Ranking is what they are checked against. The bound holds on every carrier of every slot-counting case. The longest wait is 641 counted cycles of the 768 (carrier 0 of test-top-isolation-saturated, skipping off), and carriers with skipping off beside saturated carriers all wait more than 600. A carrier that kept skipping on waits at most 165 (carrier 1 of test-top-contention). The contention case now plants its meetings (testbench of commit 2338852, ``make test-top-contention``), and there the carriers that keep skipping on wait at most 113 and carrier 0, whose skipping is turned off for the last intervals, at most 160.
* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker of kb_sched and kb_supd was read again for this pattern on the merged design: ``kb_sched_chk.sv`` (kb_sched_chk and kb_sched_lane_chk), ``kb_sched_arb_chk.sv``, ``kb_supd_chk.sv`` (kb_supd_chk and kb_supd_top_chk), ``kb_supd_carrier_chk.sv``, ``kb_supd_judge_chk.sv``, ``kb_supd_apply_chk.sv`` and ``kb_supd_wqueue_chk.sv``. None of them has the pattern, so nothing was changed. The only sampled-value functions and ``|=>`` are a_pointer_moves_past and a_set_beats_clear in kb_sched_lane_chk and the flip credit hold in kb_supd_chk, and each sits at module level of a checker bound to every instance. The properties inside generate loops use ``|->`` on port bits or compare registered copies of each iteration (grant_reg in kb_sched_chk, expected_reg and bound_reg in the refill part of kb_sched_arb_chk, sent_reg in kb_supd_apply_chk). A small model run in Verilator 5.052 showed the difference: ``$past`` of a wire declared in a generate loop failed on every iteration once the iterations carried different values, while the same check at module level of a module instantiated in the loop, and a registered copy compared under ``|->``, failed only on the iteration with the planted fault.
* The waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The Murphi models judge up to two results per cycle (kb_supd judges four) and leave out the block generation of toggles, the epoch and the flush. The cycle model has no retirement read, so it applies a flip of b judged in the cycle after b retired without checking that the toggle reaches the flip plane before the read.
