Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs.

Failing and blocked tests
-------------------------

Each target below runs in CI, is listed in ``dv/known_failures.txt`` and does not fail the run.


* ``test-top-three-flip-victim``: carrier 0 with skipping off takes a line whose blocks from one after lock carry three errors in every row (20 delivered blocks), beside carriers 1 to 3 on random payload with skipping off. The floor rule expects at least 2,550 slots in each of the 26 intervals where the floor is owed, or a shortfall held by the carrier's own flips (credit_ok low in enough cycles, with at least 2 toggles per such cycle less 4). Carrier 0 receives 2,510 slots in the interval from cycle 15,604 and 2,430 in one more, with credit_ok low in 473 cycles of the first and 806 toggles in them, where 942 would excuse it. It applies 1.525 flips per cycle over the run (at most 1,637 in an interval) at 3.000 flips per applied result, so its flips stay within its share. Its 20 blocks are delivered clean at the fixed latency with exact CORR_ONES and CORR_ZEROS, and the aggressors apply about 0.09 flips per cycle each.
* ``test-top-isolation-saturated``: carrier 0 at 4.0e-3 (channel seed 801) with skipping off and weight 0, beside three aggressors on random payload with skipping off and weight 255. The case expects 65 delivered blocks clean at the latency 5,850 + K_OUT and at least 2,550 slots in every interval. The slots hold (at least 2,550 in each of 70 intervals), but 10 delivered blocks keep 28 residual bits and NONZERO is 48. The reference model with the floor budget alone and skipping off leaves residual bits in 25 of 65 delivered blocks of the same channel at the line phase of the case (120 bits, NONZERO 176, ``kb_replay --seed 801 --skip-off --offset 30``) and in 26 to 55 over 39 phases 25 cycles apart, and none with skipping on at any of them. The specification (Correction target, Skipping and the targets) now owes the correction target and the error-free part of the isolation target only to a carrier with skipping on, and owes a carrier with skipping off and weight 0 its floor, the fixed latency and its counters, but not error-free blocks. The case therefore expects more than the specification owes. It stays as written, and ``test-top-isolation-saturated-skip`` is the case that the specification owes.
* ``test-top-sharing-weights-1-255``: four saturated carriers with weights 1, 255, 1 and 255. The expected spare slots over 64 intervals are 675 for each weight-1 carrier and 172,125 for each weight-255 carrier, within 5%. The weight-255 carriers are within 0.5%, but the weight-1 carriers receive 1,388 (+105.63%) and 1,196 (+77.19%). This is the floor-group overshoot of the pipelined ranking, as in test-top-sharing-extreme.

Features not yet built
----------------------

* ``make pnr`` has laid out kb_regs only, clean at both corners. kb_stat, kb_out, kb_txfrm, kb_rxsync, kb_bch, kb_wmem, kb_syn and kb_enc have not been laid out, because the router of kb_regs was twice stopped by the out-of-memory killer while other builds held the machine and the one layout at a time took the time there was. kb_sched and kb_supd are left out of the layouts while they are pipelined for timing.
* ``make synth`` has not finished on kb_top, so kb_top has no worst setup slack. Its run on the RTL of commit 622c364 mapped every unit, the top glue and the statistics (4,165,207 cells, README), and was stopped in its timing step, which starts three units at a time and would need about 48 minutes for kb_sched alone on the loaded machine. The unit netlists of that run were timed one at a time with syn/synth_timing.tcl instead, and every unit meets 2.5 ns except kb_sched (-28.2 ps) and kb_supd (-832.9 ps), both below. Two earlier attempts through the flow's own synthesis step produced no figure (the out-of-memory killer after 63 minutes at 5.6 GB, then more than 20 minutes in Yosys's share pass at 3.4 GB).
* The gate-level checks of the synthesized netlist do not run on this machine. ``make gl-reset`` caps Icarus at 8 GB (``GL_MEMORY_KB``) so that it fails instead of starving the other jobs, and on the 4,165,207-cell netlist of ``make synth`` (RTL of commit 622c364) the Icarus compiler ran out of that memory after 32 seconds. Icarus needs about 10 kB per cell to compile a netlist on the flow's ASAP7 cell models and about 4 kB per cell to run it (measured on the kb_txfrm and kb_rxsync netlists of the same run, 28,270 and 37,521 cells), so kb_top would need about 40 GB to compile and 15 GB to run, beyond the 23 GB of this machine, which other jobs share. The same bench passes on the RTL (``make gl-reset-rtl``). A gate-level run of tx-match or correct was not tried. The top-level testbench is a Verilator harness at full size only, it reads the window memories and other internal registers through VPI by their RTL names, which the flattened unit netlists do not keep, and a model of the 4.2-million-cell netlist with it was not attempted in the time there was.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.

Missed targets and weaknesses
-----------------------------

* ``make synth`` times its netlist before placement, with no wire load and an ideal clock. abc leaves nets of high fanout unbuffered, so ``repair_design -pre_placement`` buffers them by gain before the reports. Without it the slack is far worse (kb_out -1,487.8 ps before and +943.8 ps after, kb_sched -3,048.5 ps and -28.2 ps), and the figures after buffering are an estimate of the slack after placement, not a sign-off.
* kb_sched misses 2.5 ns at full size by 28.2 ps (``make syn-sched``, RTL of commit 622c364, slow corner, no wire load, ideal clock, high-fanout nets buffered by gain). The failing path starts at the ``win_active`` input with its 750 ps port budget, runs through the window check of a lane into its ``head_ok``, the grant of kb_sched_arb and the add and compare chain of the deficit accounting, and ends in ``u_arb/g_account[*].remaining`` (41 logic levels, 5 failing endpoints, total negative slack 69.3 ps). The worst register-to-register path, from ``head_valid`` along the same chain into ``remaining``, has +282.6 ps, so the miss comes from the port budget of ``win_active``. Registering ``win_active`` inside kb_sched, or moving the account update of kb_sched_arb one stage after the grant, is expected to remove it. Before buffering the worst slack is -3,048.5 ps.
* kb_supd misses 2.5 ns at full size by 832.9 ps. Its netlist from ``make synth`` (RTL of commit 622c364, 752,923 cells, 46,338 flops, 64 macros) was timed alone with syn/synth_timing.tcl under the same conditions as kb_sched (above), and each of the 10,000 worst endpoints of the report fails. The worst path starts at the ``win_oldest`` input with its 750 ps port budget and ends in ``u_results.skid_data_reg`` of a carrier slice after 58 logic levels (5,760 failing endpoints in that group, with ``taken_reg`` at -818.1 ps and ``skid_count_reg`` at -777.0 ps). From the ``win_epoch`` input, ``flip_credit`` fails by 595.8 ps, ``cand_stale_reg`` by 521.8 ps and ``change_reg`` by 453.0 ps. The worst register-to-register path runs from ``epoch_reg`` of a carrier through its ``flush`` into ``u_results.skid_data_reg`` at -130.0 ps, and ``taken_reg`` and ``skid_count_reg`` fail the same way by 115.2 and 74.1 ps, so the result queue's skid stage is the first to pipeline, and the window inputs need a register at the port. The total negative slack is 11,323 ns, and before buffering the worst slack is -40,569.0 ps. ``make syn-supd`` on the same RTL was stopped after 45 minutes in abc's mapping of kb_supd_carrier, to free memory for ``make synth``, which maps the same slice, so it has no figure of its own.
* The judged release port of a lane is shared by the carriers in a fixed rotation (port 1 of lane l belongs to carrier (t + l) mod 4 in cycle t). No carrier's state delays another, but a judged result can wait up to three cycles for its carrier's turn even when the other carriers are idle. A port per carrier and lane, which needs a wider release interface in kb_sched, tb_sched and the formal-sched harness, is not built.
* Design review finding 29: a carrier whose corrected results fall in one lane, one per return cycle, waits for a release turn every 4 cycles and judges about 1.66 results per cycle, so its result credits run out and it can fall below its floor with its flips inside its share. The fix is a judged release port per carrier and lane at kb_sched.
* Design review finding 30: a carrier that stays below its floor with ready work takes every deficit refill without spending it, reaches a deficit of 32,767 and then takes all spare slots for about six intervals, breaking the 5% sharing target and isolation. The fix is a cap on the refills of a carrier in the floor group.
* Design review finding 31: M is formed with the weights of carriers still in the floor group, so with weights 255, 1, 2 and 4 and the weight-255 carrier below its floor, refills fall due every cycle and the spare shares of the others drift toward equal.
* The result credit register of kb_supd runs one cycle behind the grant stage of kb_sched and keeps one credit for the decision of the current cycle, where the architecture places the register in the grant stage itself.
* Refills of the deficit go to every carrier with ready work, including carriers still in the floor group, and only carriers past their floor decide when a refill is due. With exact floor grants, refills only to carriers past their floor gave the first carrier to cross its floor extra refills at the middle size of test-sched. A carrier that keeps work but never reaches its floor can build its deficit up to 32,767 and then ranks first for spare slots until that is spent. This rule differs from the architecture's text and has had no design review.
* The flip budget of 8 per cycle is a rate. Each carrier banks up to 4 flips, so the four carriers together can apply up to 16 flips in one cycle, and at most 8 N + 16 in any N cycles.
* With skipping on, a loaded carrier at 4.0e-3 has credit_ok low in about half of its cycles in its first blocks after lock (``test-top-line-stop``: 914 to 1,644 slots per interval, credit_ok low in 3,859 cycles of 8 intervals; ``test-top-relock``: 0 to 1,519 slots per interval after the relock). Those carriers deliver clean blocks, and with skipping off the rate case loses no floor slot (``test-top-rate``), but no test measures whether a carrier with skipping on is held below its floor while it has ready work.
* ``make formal-supd`` is bounded at 6 cycles from reset, which reaches the write queues but not a full queue. Step 6 of a deeper run did not finish within 15 minutes. ``make formal-sched`` is bounded at depth 28, which covers the first interval after reset at the proof size with two helper lemmas and the readiness of every lane assumed at the candidate level. Later intervals are checked only in simulation (a_floor_met in kb_sched_chk).
* Coverage. The top-level model counts cover points only, because its line-instrumented build took over an hour on this machine, so the line and branch figures of ``make coverage`` come from the unit tests alone. The four-carrier and full-size kb_supd models count cover points only as well, because their line-instrumented builds were the longest of the unit tests.
* The ingress buffer of kb_rxsync (8 rows of 520 bits, 4,160 bits) is an array above 4,096 bits that stays in flops. No 1R1W macro of 8 words exists, so ``syn/config.mk`` raises the flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 10 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).
* The mutant draws placed no row in kb_sched or kb_supd, so the two rebuilt units carry no mutant. Row m13 left the table because the hold stage of the client buffer removed its line, and no row has been drawn in its place, so the table holds 29 rows. A mutant of kb_supd runs test-supd, which builds four models, so the rows for kb_sched and kb_supd also need a narrower target to keep CI within its time.
* CI time misses its thirty-minute aim. ``bash .ci/run`` on a clean clone with an empty HOME took 45 minutes 8 seconds of wall time on this machine's eight cores, while a review process and, in its first minutes, a synthesis run shared it. The pool kept only about four cores busy for its first half hour, because it reserves 2 GB per compile job for each Verilator build and let the top-level model (28 minutes to build with four compile jobs), the four kb_supd models and the first mutants hold its memory budget, so no test could start beside them. The full-size kb_supd model (15 minutes with one compile job) started only after 28 minutes and ended the run. CI on two cores has not been measured. From the total CPU time of about 300 minutes it is expected to take about 2 hours 30 minutes there, above the 120-minute limit. The next cuts are a smaller memory reservation for the builds, the full-size kb_supd build started first, and cheaper builds of the large models.

Verification notes
------------------


* The top-level cases have not been run since kb_supd gave each carrier a fixed turn on the judged release port and moved its result queue to a RAM with a skid FIFO, so the figures of ``test-top-rate`` in the README (0.536 judged results per cycle, fewest slots in an interval 9,488) were measured on the design before. ``test-top-correct4``, ``test-top-isolation`` and ``test-top-isolation-random`` pass on the current design, and ``test-top-rate`` must still be run on it. The cases of ``test-supd`` at all four sizes, the result credit case and ``make formal-supd`` pass on it.
* The floor rule of the specification owes the floor only in intervals where every lane holds at least three ready codewords of the carrier in every cycle. In the cases run so far no carrier with skipping on met that condition in any interval (line-stop, relock, guard-boundary, isolation-saturated-skip), so the rule has been exercised on carriers with skipping off only. On carriers with skipping off it holds in every owed interval of isolation, isolation-random, isolation-saturated, sharing, sharing-extreme, sharing-weights-1-255, weights-in-service, contention, rate, relock and rx-reconfig, and fails only in three-flip-victim.
* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern when it was written, and loop properties compare registered copies of each iteration under ``|->``. The checkers of the rebuilt kb_sched and kb_supd have not been read again for it.
* The waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The Murphi models judge up to two results per cycle (kb_supd judges four) and leave out the block generation of toggles, the epoch and the flush.
