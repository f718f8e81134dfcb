Test plan
=========

Every test is a make target, self-checking, on fixed seeds, with the bound checkers compiled in. Expected values come from the reference model in ``dv/model``, from the galois program ``dv/model/gen_vectors.py`` or from C++ code written from the specification inside each testbench, never from the RTL. A test ends with a line ``N passed, N failed`` and fails the run on any mismatch, assertion or watchdog expiry.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - target
     - checks
     - status
   * - tables-check
     - the committed GF tables equal the output of their generator
     - passing
   * - vectors-check
     - the committed code vectors equal the output of the galois program
     - passing
   * - test-model
     - reference model against the galois vectors, stall, guard (a result judged 27 cycles before the read of its row is applied, one judged a cycle later is held), budget and clean-line cases, and the leave cutoff (with skipping off and unlimited slots no result is judged after its set left, and some are without the cutoff)
     - passing
   * - test-model-replay
     - the channel of test-top-correct (seed 201, lock at block 2) replayed on the model, floor budget and unlimited, delivers every block clean, and so does the channel of carrier 0 of the isolation cases (seed 801) on the floor budget with skipping on, and with skipping off at 2.75e-3 and the line phase of isolation-floor (30 cycles)
     - passing
   * - test-bch
     - kb_bch against every galois vector and every single and double error, full and proof size
     - passing
   * - test-syn
     - kb_syn deltas against an independent syndrome computation at 510, 64 and 8 rows
     - passing
   * - test-wmem
     - kb_wmem against a C++ model of its store, planes and window at 510, 64 and 8 rows
     - passing
   * - test-sched
     - kb_sched against a cycle-level C++ model, floor in every interval, sharing by weight
     - passing
   * - test-supd
     - kb_supd with kb_wmem, syndromes against H times the bits, design review and protocol model cases, results of every set around a set boundary, sparse entries of three corrected results in every cycle, which must be judged at 3 per cycle at 64 rows and at full size, every port 0 release marking dirty exactly when skip_off of its carrier was set in the cycle before it, and at full size results for rows 0 to 25 of the next block validated in every cycle of read gaps of 0, 20 and 200 cycles
     - passing
   * - test-ram
     - the RAM wrappers and the macro simulation models at every size the units use, against a behavioural array
     - passing
   * - test-sched-sharing-mid
     - the sharing check of test-sched with weights 10:255:60:31 at the middle size, run alone
     - passing
   * - test-sched-transition-mid
     - the four sharing checks of test-sched that follow a change (weights 255:1:255:1 changed to 1:255:1:255, weight 0 then 1:255:255:255, carrier 0 in two lanes then saturated, carrier 1 credited one cycle in 8) at the middle size, run alone
     - fails, listed in ``dv/known_failures.txt``
   * - test-sched-leave
     - four saturated carriers with weights 1, 255, 1 and 255 whose oldest sets leave once per interval in the same cycle, at the middle and full size. Every carrier must hold a checked head in every lane in every cycle, and the case counts the lane-cycles without one, in all and in each of the four cycles from a leave
     - passing
   * - test-sched-debt
     - four carriers at full size with weights 1, 255, 1 and 1, carrier 1 with work in lanes 0 to 7 only for 16 intervals and then saturated. The spare slots of the next 64 intervals must be within 5% of the weights (design review finding 41)
     - fails, listed in ``dv/known_failures.txt``
   * - test-supd-credit
     - the four-carrier case of test-supd in which a carrier held by its flip credit, beside three carriers streaming 3-flip miscorrections, runs out of result credits and recovers, run alone
     - passing
   * - test-supd-own-flips
     - the 64-row case of test-supd in which every return cycle of one carrier brings two corrected results of three right-half flips, issued two per cycle while credit_ok is high. The head must be judged in every cycle while the result behind it waits for the flip credit, so the carrier is judged at one result per cycle until credit_ok falls, and every result must be applied with the syndromes, bits and toggles exact at the end, run alone
     - passing
   * - test-supd-one-lane
     - the 64-row case of test-supd in which one carrier returns one corrected result per cycle, all in lane 15, for every row of that lane in two sets. Every result must leave on the carrier's judged release port of lane 15 at the same offset from its issue, and credit_ok must stay high, run alone
     - passing
   * - test-supd-one-lane-full
     - the full-size lane cases of test-supd, run alone. One carrier returns corrected results in lane 15, issued one per cycle while credit_ok is high. With one left-half flip each and the next block arriving at about the nominal row rate, the results must be judged within one cycle per result plus one per kb_syn row of lane 15 that arrives meanwhile. With two flips in the right half of their own row, all in one set, they must take at least two cycles each in their flip bank
     - passing
   * - test-wmem-guard-carry
     - toggles for rows 0 to 25 of the next block chosen in every cycle from the last rows of a block's reads through read gaps of 0, 20 and 200 cycles, each offered 7 cycles later, which must land before their retirement reads
     - passing
   * - test-tx
     - kb_txfrm and kb_enc against the model's transmitter bit for bit, justification, underrun, reset and disable, TX_JUSTIFY at disables from two cycles before to three after a justified block start and around the line word that ends its header, fill words of a block cut short
     - passing
   * - test-rx
     - kb_rxsync and kb_out: lock rules, every offset, line stop, rate, retirement, client output. Flushes during delivery, during priming, between blocks, in every cycle from 12 before to 2 after the last word of a block is presented, after a dropped last word, and with the buffer full while the client stays stalled into the first delivered block of the next lock. Every client packet is one whole block or a prefix of one closed by the zero word, and the words lost behind a waiting closing word are counted in CLIENT_DROP. kb_out runs at 510 and at 354 rows, and at both sizes a delivered block must be counted exactly in the cycle after its last word enters the buffer, full and justified, and a flush in each cycle from two before to two after that entry must count the block only when its last word entered
     - passing
   * - test-regs
     - kb_regs and kb_stat: register map, apply rules, snapshot, wrap, reset in traffic
     - passing

Top-level tests
---------------

These run kb_top with DSP, client and APB models and the reference model as scoreboard, one carrier enabled unless stated. Each case is the make target ``test-top-<case>``. A case that runs is in CI, and ``dv/known_failures.txt`` lists the ones that fail with their reasons. Planned cases are not yet written, and their rules are fixed in the specification.

The four-carrier cases give each carrier its own DSP and client models. A looped-back carrier sends its own transmit line through the channel, and its client sends at 100 Gb/s and takes the received words with random stalls that stay within the 23 spare cycles of a block interval (975 cycles for 952 words). The latency cases keep the client always ready, because the fixed latency holds only while the previous block was taken without a stall. The pool is observed through VPI at kb_sched's slot increments (``slots_used``, ``interval_start``, ``interval_slots``, ``interval_active``) and at kb_supd's ports (``iss_*``, ``rel_*``, ``credit_ok``), with the flip toggles at each kb_wmem (``ft_valid``). A slot count is checked in every completed interval that starts one block interval after the marker of the carrier's second block after lock, when its first set is active, and ends before the final snapshot.

Every case that counts slots (isolation, isolation-random, isolation-saturated, isolation-saturated-skip, isolation-floor, sharing, sharing-extreme, sharing-weights-1-255, sharing-after-light, sharing-half-lanes, weights-in-service, contention, rate, relock, line-stop, rx-reconfig, three-flip-victim and guard-boundary) also applies the floor rule of the specification (Decoding pool, Decode and update) to every carrier in every completed interval up to the case's last snapshot, with skipping on and off. For this the harness keeps its own copy of the dirty and in-flight bitmaps of kb_sched from the issue events, the releases of both ports, the write reports of each kb_wmem (``wr_valid``, ``wr_addr``, ``wr_nonzero``), its active sets, leaving strobe and epoch, and the skipping mode that the case applied. An interval whose mode is changing is not owed. For each carrier the case reports the intervals in which the floor was owed, met and held by the carrier's own flips, and fails on any other owed interval below 2,550 slots.

The same cases apply the ready-codeword bound of the specification (Ranking) to every carrier, with skipping on and off, over the whole run. From the same copy of the bitmaps the harness counts, for every ready codeword, the cycles in which its carrier holds ``credit_ok`` and still needs at least 32 slots for its floor, and fails when a codeword stays ready past 768 of them. The slots still needed (R) are kept exactly from the issue events, which are the reads of the grants of the cycle before, and R is 2,550 for the grants of the last cycle of an interval. With skipping off every active codeword that is not in flight counts as ready. For each carrier the case reports the issues timed, the counted cycles and the longest wait.

Every carrier has its own judged release port in each lane (Issue and results), and the same cases report the judged releases of each carrier on its ports.

The same cases count, per carrier and interval, the results that kb_supd discards by the window rule of Decode and update outside flushes. Such a result leaves on its carrier's judged port in a cycle u, so it was judged in u - 1 against the window of u - 2, and its set left (``win_leave`` of kb_wmem, with the oldest slot taken from the active sets and the forming slot) no earlier than the cycle of its grant, one cycle before its issue event, and no later than u - 2, while the epoch of kb_wmem is still that of the issue. Each case reports the count of every carrier, the intervals that hold one and how many of those results carried ``judged_rel_dirty``, which the specification never sets for them. The saturated sharing and isolation cases (sharing, sharing-extreme, sharing-weights-1-255, isolation, isolation-random, isolation-saturated, isolation-saturated-skip and isolation-floor) fail on any such discard, and the others report the count only.

.. list-table::
   :header-rows: 1

   * - case
     - checks
     - status
   * - tx-match
     - the transmit line output of one carrier equals the model's encoder bit for bit, with exact pacing and the justification rule
     - runs
   * - correct, correct-202, correct-203
     - one carrier at the recorded input BER of 4.0e-3, channel seeds 201, 202 and 203, delivers 65 blocks with no residual error, and the corrected-bit counters equal the injected errors
     - runs
   * - stall
     - a 4 x 4 stall across B(i)^T and B(i+1) stays uncorrected, NONZERO and UNCORR count its 8 codewords, traffic continues
     - runs
   * - syndrome-invariant
     - at each of 12 window boundaries, every syndrome of every active set, and of the set that leaves in the cycle it leaves, equals H times the stored bits (data XOR flip), read through the testbench views of doc/wmem.rst and doc/supd.rst, which include the writes still queued in kb_wmem and kb_supd, with the leaving set's left half taken from the rows retirement read, and both copies of every entry agree
     - runs
   * - reset
     - reset in mid-traffic with an APB access held on the bus, every port quiet in reset, an APB read in the first cycle after it and a write in the first cycle after a second reset, and RX_CFG, TX_CFG, WEIGHT, BP_LIMIT, PENDING, STATUS, BLOCKS, PRIMING and CORR_ONES of carrier 0, IRQ_STATUS and IRQ_ENABLE at their reset values. A client word offered in the first cycle after reset is the first word taken once the transmitter is enabled, because no client word moves while the transmitter is disabled, and carrier 0 delivers three clean blocks at the latency it had before the reset
     - runs
   * - latency
     - every delivered block sees the same marker-to-first-word latency at light load and with errors
     - runs
   * - bp-limit
     - four carriers looped back at 4.0e-3, BP_LIMIT of carrier 1 written to 300 before its enable (PENDING until it applies with RX_CFG). The client of carrier 1 stalls 250 cycles in its third delivered block (words dropped, no BACKPRESSURE, DROP set, irq low) and 600 cycles in its seventh (ALARM.BACKPRESSURE clear before the limit, set past it and clear after the client returns, irq enabled for BACKPRESSURE rises no earlier than the cycle after m_axis_tvalid has waited 300 cycles, W1C drops it). Each stalled block is a prefix and a suffix of its words in order, and CLIENT_DROP equals the words missing. The line never stalls (no LOL, RATE or LINE_STOP, exact CORR_ONES and CORR_ZEROS), the other blocks of carrier 1 are clean, the latency is 5,850 + K_OUT before the stalls and again within four blocks after the long one, and the other carriers deliver 16 blocks clean at that latency with exact counts
     - runs
   * - tx-underrun
     - four carriers looped back at 4.0e-3. The client of carrier 2 stops for 300 cycles centred on a transmit block start and then offers a word in every cycle. The far client receives every accepted word in order with zero fill words between, TX_UNDERRUN equals the fill words, the block that starts in the gap is justified (951 words), TX_JUSTIFY equals the justified headers sent, UNDERRUN raises irq, the receive side of carrier 2 keeps its latency and exact counts, and the others deliver 16 blocks clean
     - runs
   * - uncorr-irq
     - the 4 x 4 stall of the stall case on carrier 0 (blocks 4 and 5 after lock) beside three carriers looped back at 4.0e-3. UNCORR of carrier 0 is set in IRQ_STATUS when set 4 leaves (its 9th set activation) and not before, with irq low while IRQ_ENABLE is clear. Enabling raises irq, a W1C of the other bits keeps UNCORR, a W1C of UNCORR clears it and irq. Sets 5 and 6 raise it again, clearing IRQ_ENABLE drops irq and keeps IRQ_STATUS. NONZERO after each set leaves and UNCORR equal the model, the stall blocks are delivered as received, and the others deliver 14 blocks clean
     - runs
   * - snapshot
     - four carriers looped back at 4.0e-3 with channel errors in rows 0 to 399 only, so that no counted correction retires within about 100 cycles of a snapshot taken while rows 450 to 490 of a block are read. Four snapshots are written to land in chosen cycles (the second with SNAP_CLEAR). Every counter of every carrier is checked (no transmit block of the run is justified, so TX_JUSTIFY stays 0): CORR_ONES, CORR_ZEROS, BLOCKS, PRIMING and TX_JUSTIFY against the channel and the transmit headers by the retirement and header timing of the specification, SLOTS and UNCORR against the increments that kb_sched and kb_supd hand to kb_stat (read through VPI) up to and including the snapshot cycle, SLOTS_MIN against the fewest slots of an active interval, the rest zero. After SNAP_CLEAR the counts start from the cycle after the snapshot, and a later snapshot without it does not clear
     - runs
   * - tx-disable
     - four carriers looped back at 4.0e-3. TX_CFG of carrier 3 is cleared in service: PENDING is set after the write, and from the cycle after the next transmit block start m_line_valid and s_axis_tready stay low and that block sends no header. An enable written in that first cycle applies at the end of the first cycle of the next interval, s_axis_tready rises in the cycle after it, the first line word leaves 29 cycles after the first cycle of the interval with SEQUENCE 0 and equals the model, and the client word waiting since the disable is the first taken. The receiver of carrier 3 raises LINE_STOP, relocks and delivers clean at the same latency, TX_JUSTIFY counts only the headers sent, and the others deliver 20 blocks clean
     - runs
   * - reset-traffic
     - four carriers looped back at 4.0e-3, rst_n low for 6 cycles at a random point of the fourth delivered block with an APB access held on the bus. Every output required low is low in reset. An APB read of ID with its setup phase in the first cycle after it completes without a wait state, and in that cycle every carrier offers a client word with m_axis_tready high. Every register of every carrier reads its reset value, every counter zero after a snapshot (SLOTS_MIN all ones), and after the bring-up each carrier takes the word offered in that first cycle first and delivers 3 blocks clean at the latency 5,850 + K_OUT with exact counts
     - runs
   * - carrier-disable
     - four carriers looped back at 4.0e-3. RX_CFG of carrier 1 is cleared twice in service. The first disable gives the delay from the marker to the flush (the epoch of kb_wmem read through VPI), and the second is followed by an RX_CFG enable whose setup phase falls in the first cycle of its flush. That write is taken and pending, STATUS shows HUNT, inactive and clearing, the enable applies at the next interval start, and carrier 1 relocks. Each flush closes the block in delivery with a zero word with tlast and tuser, the whole blocks are clean at the latency 5,850 + K_OUT, LOCK_LOSS is 2, PRIMING 9, the transmitter of carrier 1 never changes, and the others deliver 30 blocks clean
     - runs
   * - flush-full
     - four carriers looped back at 4.0e-3. The client of carrier 1 stalls 300 words into its fourth delivered block, RX_CFG is cleared 200 cycles later and set again after the flush, and the client returns 300 words into the first block delivered after the relock that the lock rules predict. No packet ends during the stall. The cut block is a prefix of its words closed by the zero word with tlast and tuser, the next block is one packet of its last words ending with its own tlast, the two blocks after it are clean, CLIENT_DROP grows after the flush by exactly the words missing from that block, LOCK_LOSS is 1, and the others deliver 24 blocks clean
     - runs
   * - line-stop
     - with the other three carriers at 4.0e-3, carrier 2 (4.0e-3, channel seed 1303) holds line valid low in its third delivered block so that exactly 63 cycles pass without a complete row, which is no line stop (IRQ_STATUS without LINE_STOP and STATUS in LOCK 200 cycles later, and LOCK_LOSS 1, not 2, after the later stop). With 400 words of its fourth delivered block out it holds valid low so that exactly 64 cycles pass without a row, sends its line for 100 more cycles without a marker and then stops. The 64 cycles are a line stop: the cut block is a clean prefix closed by one zero word with tlast and tuser, LINE_STOP raises irq, STATUS returns to HUNT, LOCK_LOSS counts the stop and then the disable, nothing more is delivered, the disable applies at the next interval start (INTERVAL advances by one), and the other carriers deliver clean with exact corrected-bit counts
     - runs
   * - reset-relock
     - four carriers looped back at 4.0e-3 with clients always ready. Reset falls in the cycle in which the fourth set of carrier 0 becomes active (``win_leave``), and an RX_CFG write to carrier 0 starts in the first cycle after it and applies at the next interval start. The syndrome RAMs keep what the traffic and the random initial contents (``+verilator+rand+reset+2``) left in them. Every carrier relocks, and its first three delivered blocks are clean at the latency 5,850 + K_OUT with exact CORR_ONES and CORR_ZEROS and NONZERO 0
     - runs
   * - relock
     - carrier 0 at 4.0e-3 (skipping on) has 12 marker bits inverted in transmit blocks 11 to 14, so it loses lock at the fourth bad marker and relocks as the lock rules predict, while carriers 1 to 3 run looped back at 4.0e-3, carriers 1 and 2 with skipping on and carrier 3 with skipping off, so that carrier 3 takes every spare slot and the pool runs full. Clients are always ready. The third bad marker keeps the lock (IRQ_STATUS without LOL in an access 17 cycles after its marker word, STATUS in LOCK). The fourth bad marker, with its marker word taken in cycle T, loses the lock after T and by its boundary at T + 16 (MARK_LAT): a snapshot of cycle T - 1 holds LOCK_LOSS 0, and in accesses in cycles T + 17 and T + 19 IRQ_STATUS holds LOL and STATUS shows HUNT. Carrier 0 delivers clean blocks before the loss, at most one block cut by the flush (a clean prefix closed by one zero word with tlast and tuser), and after the relock three priming blocks and then three clean blocks, all at the latency 5,850 + K_OUT. LOCK_LOSS is 1, PRIMING 6, and LOL raises irq. Carriers 1 to 3 deliver 20 blocks at the same latency with LOCK_LOSS 0. Carriers 1 and 2 deliver them clean with exact corrected-bit counts and NONZERO 0. Carrier 3 has at least 2,550 slots in every completed interval while active, and its residual errors are reported only, because the specification sets no correction target for a carrier with skipping off (Correction target). With +trace the case prints the issues, results, judgments, toggles and early retirement reads of carriers 1 to 3 and the position of every residual bit
     - runs
   * - relock-lol
     - the set-up of the relock case, with six runs of four bad markers on carrier 0, the first in transmit blocks 11 to 14 and each later one in the four blocks right after the relock that the lock rules predict. Its expected cycles are the ones that the specification states for a loss of lock (Errors, flush and reconfiguration), a statement added to the specification for this case. With E the cycle of the line word that holds the last bit of the fourth bad marker, every run checks that the third bad marker keeps the lock, that the new epoch of kb_wmem (read through VPI) shows first in cycle E + 7 and is the only flush of the run, and that irq, with only LOL of carrier 0 enabled, is low in E + 6 and high in E + 7. Because APB accesses are at least two cycles apart, the runs split the register accesses between them, so that each register is read on both sides of its change: snapshots of E + 5 and E + 6 (LOCK_LOSS one lower in the first), STATUS in accesses in E + 5 (LOCK) and E + 6 (HUNT), ALARM.LOL in E + 5 (clear) and E + 6 (set), and IRQ_STATUS.LOL in E + 6 (clear) and E + 7 (set). IRQ_STATUS.LOL is cleared before each later run. The client side of the cut and the start of the relock search are not checked here. The relock case checks the cut block, and the relock at the predicted block is checked only through the lock that each later run finds at its third bad marker
     - runs
   * - rate-100g
     - four carriers looped back at 4.0e-3 with clients sending exactly 125 words in 128 cycles (100 Gb/s). No client falls more than 16 words (its own queue) behind that rate once its transmitter runs, the transmit line equals the model with JUSTIFY exactly when fewer than 8 words wait, and 30 delivered blocks per carrier equal the words taken, clean at the latency 5,850 + K_OUT with exact corrected-bit counts. The clients start with a full queue, and the case checks that no transmit block of the run is justified
     - runs
   * - correct4
     - all four carriers looped back at 4.0e-3 on channel seeds 201 to 204 deliver 65 blocks each after their priming blocks with no residual error, and on every carrier CORR_ONES and CORR_ZEROS equal the errors received as 1 and as 0 and NONZERO is 0. The checks of syndrome-invariant run at every window boundary of the run, which is every block retirement, on every carrier (at least 64 each, 73 in the run: 355 active sets and 68 leaving sets per carrier). They add 6.3 to 9.8 s of harness time per carrier, 0.09 to 0.13 s per boundary, to runs of 87 s and 240 s of wall time on the shared machine, about a third of the run when it is quiet. The same full check at every row retirement instead would run 510 times per block, 45 to 65 s per block and carrier or 4 to 5 hours for this case, so it is not done
     - runs
   * - isolation
     - carrier 0 at 4.0e-3 with skipping off and a client that is always ready, beside three aggressors: one with intact markers on random payload, one whose line slips 7 bits every 8 blocks so that it locks, loses lock and hunts again, and one whose line stops 20 block intervals into the measurement. Carrier 0 delivers 65 blocks clean at the latency 5,850 + K_OUT and has at least 2,550 slots in every completed interval, from the slot increments and from SLOTS_MIN after a snapshot with SNAP_CLEAR. The aggressors are checked to have locked, lost lock or stopped as set up.
     - fails, listed in ``dv/known_failures.txt``
   * - isolation-random
     - as isolation, with all three aggressors on random payload
     - fails, listed in ``dv/known_failures.txt``
   * - sharing
     - four saturated carriers (skipping off, clean lines) with weights 1, 2, 5 and 8. Two snapshots are taken in the cycles of interval starts 64 intervals apart. From the SLOTS counters, the slots of each carrier beyond 64 x 2,550 are within 5% of 64 x 5,400 W_c / (W_0 + W_1 + W_2 + W_3), and every carrier meets its floor in every interval. The case also reports the spare grants of each carrier in lanes where no other ranked carrier had a head that passed the check, how many of them fall in the cycle of a leaving strobe or the three after it, and their cycles within the interval. With +trace it runs the cycle-level model of kb_sched (``dv/tb/sched/sched_model.h``) on the unit's ports, fails when a grant of the model differs from the unit's, and prints every spare grant to a carrier of weight 0 with the ranking, group, head check and held candidates of every carrier in that lane and the leaving strobes of the four cycles up to it
     - runs
   * - sharing-extreme
     - as sharing with weights 0, 255, 8 and 32. The carrier with weight 0 receives exactly 2,550 slots in every interval and no spare slot over the 64 intervals, which is what the specification owes it under saturation (Ranking)
     - runs
   * - isolation-saturated
     - as isolation, with the three aggressors on random payload with skipping off and weight 255, and carrier 0 with weight 0. The case expects clean blocks, which the specification does not owe to a carrier with skipping off and weight 0 (Correction target, Skipping and the targets)
     - fails, listed in ``dv/known_failures.txt``
   * - isolation-saturated-skip
     - as isolation-saturated with skipping on for carrier 0, the isolation target as the specification owes it. Carrier 0 delivers 65 blocks clean at the latency 5,850 + K_OUT with CORR_ONES and CORR_ZEROS equal to the errors received as 1 and as 0, NONZERO 0, PRIMING 3 and BLOCKS equal to the blocks delivered. Its slots follow the floor rule, and, from the harness's copy of its dirty and in-flight bitmaps, every ready codeword is issued within 768 of the cycles in which carrier 0 holds credit_ok and is at least 32 slots short of its floor (the bound of Ranking). The slots per interval and SLOTS_MIN are reported
     - fails, listed in ``dv/known_failures.txt``
   * - sharing-weights-1-255
     - as sharing with weights 1, 255, 1 and 255
     - runs
   * - isolation-floor
     - as isolation-saturated with carrier 0 at 2.75e-3, the rate at which the floor-budget model with skipping off delivers every block clean for every seed and line phase of its grid (Correction target, Skipping and the targets). Carrier 0 delivers 65 blocks clean at the latency 5,850 + K_OUT with CORR_ONES and CORR_ZEROS equal to the errors received as 1 and as 0, NONZERO 0, PRIMING 3 and BLOCKS equal to the blocks delivered, and has at least 2,550 slots in every completed interval, from the slot increments and from SLOTS_MIN
     - fails, listed in ``dv/known_failures.txt``
   * - sharing-half-lanes
     - weights 1, 255, 1 and 1, carriers 0, 2 and 3 saturated (skipping off, clean lines). Carrier 1 has skipping on, and from the block after lock every row r with r mod 16 below 8 (row 0 aside) holds errors only in columns c with c mod 16 below 8, two in every such row and column of one block and one in the next, so every codeword with an error lies in lanes 0 to 7 and holds three. Over the 16 intervals from its first set no issue of carrier 1 may fall in lanes 8 to 15. RX_CFG of carrier 1 is then written with SKIP_OFF, and over the 64 intervals from the first interval start after it applies the spare slots of every carrier must be within 5% of 64 x 5,400 W_c / (W_0 + W_1 + W_2 + W_3), and the floor rule holds. The case reports the slots of carrier 1 in the half-lane intervals and the deficits at their end, at the apply and at the last snapshot. It was written for design review finding 41, but with skipping on a codeword is decoded again only after a syndrome write, so errors that decode without a miscorrection give carrier 1 at most one decode per dirty codeword and applied flip, about 255 to 1,000 per interval, and it never reaches its floor or becomes eligible. The weight-1 carriers then decide every refill alone and build no debt. ``make test-sched-debt`` reaches the condition at the unit, where a write report per lane and cycle keeps carrier 1 ready in lanes 0 to 7
     - runs
   * - contention
     - carrier 0 with injected patterns while carriers 1 to 3 run at 4.0e-3 with skipping on: five errors in row 77 of block 1 after lock whose decode points into rows 0 to 15 of block 0 (not yet retired, because rows count as retired only from 27 cycles before their reads), the 4 x 4 stall of the stall case, and in each of blocks 6, 8, 10 and 12 after lock 24 rows of four errors whose 96 columns carry one error each. Carrier 0 has skipping on until 300 cycles after the marker of block 14 after lock, when the last of these sets has been decoded, and then skipping off, so that the floor rule owes it its floor in the intervals that remain. The stall stays as received, NONZERO equals the model's 8, every other error is corrected once (exact CORR_ONES and CORR_ZEROS), the decodes of row 77 of set 1 before set 2 is active give exactly one applied result and no discarded one (block 0 is a priming block and is not delivered), and every corrected result that kb_supd discards (a release on port 1 with rel_dirty) is issued again unless its set has left first. The other carriers deliver clean. The rows are laid out so that the two codewords through a bit are issued in one cycle. The columns fill every row of lanes 6, 7 and 8 and no other lane, so when their set becomes active the column codewords of each of these lanes are issued in row order, one per cycle. Each of ten rows in lanes 0, 2, 4, 9, 11 and 13 has one column at rank a (0 to 9) and three at rank a + 22. The first column makes the row correctable once it is applied, and the row is issued 22 cycles after that column, which is the time from an issue to the issue of the codeword that its flip makes correctable (measured on the design), together with its other three columns. The other 14 rows, in lanes 1, 3, 5, 10, 12 and 14, hold the remaining columns and clear as those are applied. Carrier 0 starts its line 650 cycles after the looped carriers, so that its sets become active between their busiest cycles. Where the engines return both codewords through one planted bit as corrected results in the same cycle, each with that bit among its positions (``res_valid``, ``res_pos0`` to ``res_pos2`` and ``res_side`` at kb_supd), the one in the lower lane is first in the validation order and must be applied, and the other must be discarded (its release on port 1 carries rel_dirty) and issued again within an interval. The lower-lane result is instead discarded when a result earlier in the order, returned after its issue, was applied with a flip that crosses into it, and such a meeting does not show the lane order. At least 20 meetings must show it, and every other meeting must follow the same rule. Over the whole run each of the 384 planted bits is flipped by exactly one applied result, and every other corrected result holding it is discarded. A grant that a looped carrier wins in lane 6, 7 or 8 delays the rest of that lane by a cycle and loses its later meetings, so their number depends on the channels of the other carriers, and ``+seed=N`` replaces the seed 1501 of the case. The case also reports how often both left kb_supd in one cycle, and a meeting in one judging cycle stays with the cover point cov_same_bit of kb_supd_chk. On the RTL of commit 5ed7ad7 with the testbench of commit 2338852, and with the same meetings and waits on the merged tree of commit 49e4d37 (RTL of commit 1e0c713, where carrier 0 receives all 15,600 slots in its owed intervals against 15,589 before), ``make test-top-contention`` shows the lane order in 57 meetings (10, 9, 11 and 27 in blocks 6, 8, 10 and 12, 27 of them with the row codeword in the lower lane), and the discarded codeword is issued again at most 5 cycles later. With ``TOP_ARGS=+seed=1601`` and ``TOP_ARGS=+seed=1701`` it shows it in 41 and 51 meetings, and at 1701 two more meetings have the lower lane stale. Each run passes all 59 checks in 11 to 13 s of harness time, and carrier 0 is owed its floor with skipping off in 4, 5 and 4 intervals and meets it in each.
     - runs
   * - syndrome-invariant4
     - the checks of syndrome-invariant on all four carriers at once, looped back at 4.0e-3, 12 window boundaries each
     - runs
   * - latency4
     - four carriers with different line offsets and justification patterns, 4 clean blocks and then 5 at 4.0e-3, clients always ready: every delivered block on every carrier has the latency 5,850 + K_OUT. The isolation case checks the same on carrier 0 beside the aggressors.
     - runs
   * - rate
     - carrier 0 alone at 4.0e-3 with skipping off from lock through 65 delivered blocks. Reports validated results per cycle (kb_supd release port 1), cycles with credit_ok low, flip toggles per cycle and the fewest slots in an interval, and fails when an interval has fewer than 2,550 slots while the carrier's toggles in it average no more than 2 per cycle
     - runs
   * - rx-reconfig
     - carrier 1 on a clean line beside three carriers looped back at 4.0e-3, clients always ready. RX_CFG written with SKIP_OFF in the middle of a block is PENDING in an access 16 cycles after the next marker word of carrier 1 and clear in an access 18 cycles after it, flushes nothing, and raises the slots of carrier 1 from below 2,550 to at least 2,550 per interval. A disable written while locked is PENDING 15 cycles after the next marker word and clear 17 cycles after it, which together with the first change pins the apply at 16 cycles, and flushes carrier 1 alone (LOCK_LOSS 1, HUNT, at most one block cut, which is a clean prefix closed by one zero word with tlast and tuser), and a later enable applies at the next interval start. Carrier 1 relocks and delivers two clean blocks at the latency 5,850 + K_OUT, and the other carriers deliver 22 blocks clean at the same latency with exact corrected-bit counts and LOCK_LOSS 0. Their snapshots are taken while the client has taken 476 to 880 words of a block, where BLOCKS equals the whole blocks out on the client port
     - runs
   * - weights-in-service
     - four saturated carriers (skipping off, clean lines) with weights 1, 2, 5 and 8. WEIGHT of carrier 1 is written to 16 in the middle of an interval, is PENDING until the next interval start and clear within 8 cycles after it. Over 24 intervals before the change and 24 intervals from the interval after the apply (fewer than the 64 of the sharing target, to keep the run short), the spare slots of each carrier (from the SLOTS counters at snapshots taken in interval start cycles) are within 5% of 24 x 5,400 W_c / (W_0 + W_1 + W_2 + W_3) for the weights then applied, and every carrier meets its floor in every interval
     - runs
   * - sharing-after-light
     - carrier 0 looped back at 4.0e-3 with skipping on for 34 blocks after its priming blocks, then on a clean line, beside three saturated carriers (skipping off, clean lines), all of weight 255. Carrier 0 stays below 2,550 slots in every interval of the light work, and its deficit (read through VPI at kb_sched_arb) is at most 4 x 255 when the errors stop. RX_CFG of carrier 0 is then written with SKIP_OFF, and over the 64 intervals that start two intervals after it applies the spare slots of every carrier are within 5% of 64 x 5,400 / 4, and the floor rule holds
     - runs
   * - miscorrection-retired
     - carrier 0 on a clean line with injected patterns. Row r of block 5 after lock holds five errors whose syndrome decodes to a pattern in rows 0 to 15 of block 4 (a delivered block) and a sixth error x that keeps the decode rejected. The five bits are held by a 5 x 3 stall with block 6, and x is freed by a three-level chain of four-error rows through blocks 6 to 8 that resolves only when set 9 becomes active, after block 4 has become the retiring block. The row is then decoded while block 4 retires (issues observed at kb_supd) and no corrected result of it leaves kb_supd. Block 4 is delivered clean, blocks 5 and 6 keep exactly the 5 and 15 stuck bits (the three chain bits in row x of block 6 are corrected), CORR_ONES and CORR_ZEROS equal the corrected errors, and NONZERO equals the model (9). The model run of the same pattern gives the residual bits and NONZERO, and the stuck bits the case expects must match its residual counts. With +trace the case prints the model's validated results beside the design's issues, engine results, judged candidates and flip toggles
     - runs
   * - three-flip-victim
     - carrier 0 with skipping off on a line whose blocks from one after lock carry three errors in every row, in distinct columns, so that each correction flips three bits and the carrier applies one block of such rows per interval. Carriers 1 to 3 run random payload with skipping off, so their miscorrections stream through kb_supd. The model corrects the same pattern with the floor budget. Carrier 0 delivers 20 blocks clean at the latency 5,850 + K_OUT with exact CORR_ONES and CORR_ZEROS, more than 2.5 flips per applied result, and at least 2,550 slots in every completed interval from the slot increments. The case reports flips per cycle, flips per applied result and positions per corrected result of carrier 0 and the flips per cycle of the aggressors
     - runs
   * - guard-boundary
     - all four carriers on clean lines with different offsets and skipping on. From the block after lock, rows 1 to 15 and 494 to 509 of every block hold two errors in columns 0 to 15 and one in the parity columns 494 to 509, so each set corrects them as it becomes active and its crossing deltas reach rows 0 to 15 and 494 to 509 of the forming set while those rows arrive. The model corrects every delivered block of the same pattern fully. Every carrier delivers 12 blocks clean at the latency 5,850 + K_OUT, with CORR_ONES and CORR_ZEROS equal to the errors received as 1 and as 0 and NONZERO 0. Corrections validated while their rows retire are not forced here, because the pattern resolves as each set becomes active; test-wmem-guard-carry drives them at the unit
     - runs

Slot-counting cases after the fix of finding 46
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot-counting cases were run again on the RTL of commit 79de9e8, which removes the candidates of a leaving set at its strobe, with the binary of ``make test-top-<case>`` and, for the three sharing cases, ``+trace``, whose model of kb_sched gave the same grants as the unit in all 73,141 cycles of each. Spare slots are over 64 intervals (24 for weights-in-service) against the weights' share, and the floor is the fewest slots of a carrier in a completed interval while active.

.. list-table::
   :header-rows: 1

   * - case
     - result
     - figures
   * - sharing
     - 26 passed
     - weights 1, 2, 5, 8: 21,591 (-0.04%), 43,246 (+0.11%), 107,987 (-0.01%), 172,776 (-0.01%). Floor 2,838, 3,174, 4,184, 5,176
   * - sharing-extreme
     - 26 passed, 1 failed
     - weights 0, 255, 8, 32: 1 (owed 0), 298,726 (-0.00%), 9,368 (-0.04%), 37,505 (+0.04%). Floor 2,550, 7,166, 2,688, 3,112
   * - sharing-weights-1-255
     - 26 passed
     - weights 1, 255, 1, 255: 700 (+3.70%), 172,097 (-0.02%), 672 (-0.44%), 172,105 (-0.01%). Floor 2,550, 5,177, 2,550, 5,189. 245 spare grants without another ranked carrier's checked head, against 734 before the fix
   * - sharing-after-light
     - 23 passed
     - weight 255 each: 86,429 (+0.03%), 86,386 (-0.02%), 86,410 (+0.01%), 86,375 (-0.03%). Floor where owed 3,858, 3,849, 3,842, 3,850
   * - weights-in-service
     - 26 passed
     - weights 1, 2, 5, 8: +0.10%, +0.35%, +0.00%, -0.10%. Weights 1, 16, 5, 8: -0.21%, +0.05%, -0.19%, +0.04%. Floor 2,694, 3,190, 3,406, 3,949
   * - isolation
     - 24 passed
     - carrier 0 floor 10,801, 65 blocks clean
   * - isolation-random
     - 24 passed
     - carrier 0 floor 9,985, 65 blocks clean
   * - isolation-saturated
     - 22 passed, 2 failed
     - carrier 0 floor 2,550, 9 of 65 blocks with 29 residual bits, NONZERO 42. Aggressors floor 4,299, 4,298, 4,295
   * - isolation-saturated-skip
     - 25 passed
     - carrier 0 65 blocks clean. Aggressors floor 4,518, 4,484, 4,496
   * - three-flip-victim
     - 23 passed
     - carrier 0 floor 2,894
   * - contention
     - 57 passed, 1 failed
     - carrier 0 floor 10,171, one same-bit meeting, with the lower lane stale. On the final tree of this list (commit 4284903, with the pipelined kb_supd) the CI run of the case has one meeting that shows the lane order, and it passes (58 passed). The case now plants its meetings, and its figures are in its row above
   * - line-stop
     - 56 passed
     - every carrier clean
   * - relock
     - 60 passed
     - carrier 3 floor 7,804
   * - rx-reconfig
     - 61 passed
     - carrier 1 floor where owed 12,319
   * - correct4
     - 72 passed
     - 65 blocks clean on every carrier

Last run
~~~~~~~~

Every top-level case was run once on the RTL and testbench of commit 79de85f, with the binary of ``make test-top-<case>``, six at a time beside other builds on the shared eight-core machine, so the wall times are only a guide. The failing top-level cases were isolation-saturated, sharing-weights-1-255 and sharing-extreme.

.. list-table::
   :header-rows: 1

   * - case
     - result
     - wall time (s)
   * - tx-match
     - 15 passed
     - 21
   * - correct
     - 23 passed
     - 49
   * - correct-202
     - 23 passed
     - 50
   * - correct-203
     - 23 passed
     - 51
   * - stall
     - 15 passed
     - 12
   * - syndrome-invariant
     - 8 passed
     - 12
   * - reset
     - 37 passed
     - 18
   * - latency
     - 12 passed
     - 14
   * - bp-limit
     - 52 passed
     - 25
   * - tx-underrun
     - 42 passed
     - 22
   * - uncorr-irq
     - 44 passed
     - 20
   * - snapshot
     - 77 passed
     - 20
   * - tx-disable
     - 51 passed
     - 28
   * - rate-100g
     - 50 passed
     - 33
   * - reset-traffic
     - 38 passed
     - 25
   * - carrier-disable
     - 50 passed
     - 36
   * - flush-full
     - 39 passed
     - 30
   * - correct4
     - 72 passed
     - 85
   * - isolation
     - 24 passed
     - 120
   * - isolation-random
     - 24 passed
     - 117
   * - isolation-saturated
     - 22 passed, 2 failed
     - 116
   * - isolation-saturated-skip
     - 25 passed
     - 70
   * - sharing
     - 24 passed
     - 111
   * - sharing-extreme
     - 23 passed, 1 failed
     - 109
   * - sharing-weights-1-255
     - 23 passed, 1 failed
     - 121
   * - weights-in-service
     - 26 passed
     - 71
   * - sharing-after-light
     - 23 passed
     - 90
   * - contention
     - 58 passed
     - 37
   * - syndrome-invariant4
     - 20 passed
     - 18
   * - latency4
     - 32 passed
     - 16
   * - line-stop
     - 56 passed
     - 18
   * - rate
     - 21 passed
     - 86
   * - relock
     - 60 passed
     - 50
   * - relock-lol
     - 16 passed
     - 74
   * - rx-reconfig
     - 61 passed
     - 38
   * - reset-relock
     - 52 passed
     - 20
   * - miscorrection-retired
     - 15 passed
     - 18
   * - three-flip-victim
     - 23 passed
     - 46
   * - guard-boundary
     - 45 passed
     - 21

Coverage
--------

``make coverage`` measures Verilator line and branch coverage of the shipped RTL over the unit tests, and checks that the cover points below are hit. For this, every unit test model is built with ``--coverage-line --coverage-user`` into ``build/coverage``, and the top-level model with ``--coverage-user`` alone, because its line-instrumented build takes several times as long as the plain one. Line and branch figures therefore come from the unit tests, and cover points from the unit and top-level tests. In each model a module bound to its top writes the counters of the model from its final block. The models do not depend on the files in ``dv/coverage`` in make, so a change there needs a clean ``build/coverage``. ``scripts/coverage.py`` merges the files with ``verilator_coverage`` and prints line and branch figures per unit and in total. Shipped RTL is every file named in ``rtl/*/*.f``. Bound checkers, testbenches and models are not counted, and a file named in the lists of several units is reported as shared.

``make coverage`` runs the instrumented tests itself. Given ``COVERAGE=1`` on the same command line as ``test`` (as in CI), it merges the data of that test run instead, so the tests are built and run once. ``make coverage-report`` reports the data already in ``build/coverage/data``. ``TEST_TARGETS`` limits a run to a list of test targets.

The target fails when any of the following holds:

* line coverage of the shipped RTL, in total, is below 90%;
* branch coverage of the shipped RTL, in total, is below 90%;
* a shipped file has no coverage data, because no test that ran built it;
* a line of an exclusion has no reason, names a function that is not found, or excludes a file that is not shipped RTL;
* a shipped file contains a Verilator ``coverage_off`` pragma;
* a cover point of the table is missing from its checker or was not hit.

Lines count from the ``DA`` records that ``verilator_coverage --write-info`` gives, and a line holding several points counts as hit when any of them is. Verilator places line points on the statements of procedural blocks and on conditional expressions, so a continuous assignment without ``?:`` carries none. Branches are Verilator's branch points (each arm of an ``if`` and of a ``?:``), merged over instances and parameter sets.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every excluded file, line range or function with its reason, and the script applies it. A function is named rather than its lines, so the exclusion follows it when the file changes, and a name that is no longer found fails the check. ``dv/coverage/coverage.vlt`` leaves the tables uninstrumented to keep the builds short, and the script fails when a file left out there is not excluded whole.

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``rtl/tables/kb_rom_cube_root.v``, ``kb_rom_cubic_pair.v``, ``kb_rom_h.v``, ``kb_rom_inv.v``, ``kb_rom_log.v``
     - Generated constant tables. tables-check compares every entry with the generator, and a case item is reached only by its own address.
   * - functions ``times_alpha``, ``square`` and ``columns`` of kb_bch_frobenius, ``fold_rows`` of kb_gf_mul, ``gf_times_alpha`` and ``right_mask`` of kb_syn, ``exists_mask`` of kb_sched_lane
     - Constant functions that only set localparams at elaboration. Verilator instruments their bodies, which never run in simulation.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` of the named bound checker, and ``dv/coverage/cover_points.txt`` lists them for the script.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - event
   * - cov_floor_grant
     - kb_sched_chk
     - a slot granted in the floor group of its lane
   * - cov_spare_grant
     - kb_sched_chk
     - a spare slot granted by deficit
   * - cov_unranked_credit
     - kb_sched_chk
     - an active carrier with ready work left unranked for lack of credit
   * - cov_leave_removes_queued
     - kb_sched_lane_chk (kb_sched_chk.sv)
     - a leave strobe while a candidate of the leaving slot is queued behind the head
   * - cov_flip_credit_hold
     - kb_supd_chk
     - a head result held by the flip credit
   * - cov_stale_discard
     - kb_supd_chk
     - a result discarded as stale
   * - cov_cross_forming
     - kb_supd_chk
     - a crossing delta into the forming set
   * - cov_cross_out
     - kb_supd_chk
     - a left-half flip with no crossing because set s-1 has left
   * - cov_same_bit
     - kb_supd_chk
     - two results of one carrier that correct the same bit judged in one cycle
   * - cov_flush_in_flight
     - kb_supd_chk
     - a flush with results of the carrier in flight
   * - cov_multi_validate
     - kb_supd_chk
     - three or more results of one carrier validated in one cycle
   * - cov_reject_retired
     - kb_bch_chk
     - a rejection whose roots agree with the locator and its parity, with a root at or above the position limit
   * - cov_reject_shortened
     - kb_bch_chk
     - a rejection whose roots agree with the locator and its parity, with a root in a shortened position (2 ROWS or above)
   * - cov_reject_degree
     - kb_bch_chk
     - a rejection because the root count disagrees with the degree of the locator
