Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. Each finding below was shown with a concrete failing case, and the architecture was changed to fix it. A second reading of the plan added findings 14 to 17. Findings 18 to 22 come from a review of the later change to the update network, the scheduler pipeline and the memory macros, made after the first build measured one carrier at about 0.7 validated results per cycle and both units short of 400 MHz. Findings 23 to 27 come from a review of the change to the guard, the floor grants, the result queue and the release paths, and finding 28 was found in the built four-carrier design. Findings 29 to 34 come from a review of the design as built after that change: the refill rule of kb_sched, the release turns and result credits of kb_supd and the hold stage of the client buffer. The last column names the test or run that covers each finding, or says that it is not yet written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A set leaves and its syndrome slot becomes the forming slot while it still holds nonzero syndromes, or a crossing delta validated just before the boundary lands after it. New deltas are XORed onto stale values and clean data is miscorrected.
     - high
     - Each entry stores the epoch and generation it was written under. An entry of an older generation reads as zero and a delta of a stale generation is dropped.
     - make test-wmem (stale, clear from random RAM contents), make test-supd (late crossing before a set boundary, stalled set leaving and its slot forming again), make model (crossing delta accepted in the last cycle before a leave). make test-top-syndrome-invariant (every syndrome of every active set against H times the stored bits at 12 window boundaries, and of every leaving set in the cycle it leaves).
   * - 2
     - A crossing delta still in a bank queue marks codeword X dirty, X is issued and reads the old syndrome, its result is discarded as stale, and X stays nonzero without being dirty.
     - high
     - A discarded result sets dirty again, and a set beats a clear of the same dirty bit in one cycle.
     - make model (discarded result setting dirty, set and clear in one cycle), make test-sched (sets and clears aimed at the cycle of an issue), make test-supd (stale discard setting dirty again)
   * - 3
     - A forming entry written as zero early is made nonzero later by a miscorrection's crossing delta and never becomes ready.
     - high
     - Every syndrome write in kb_wmem sets or clears dirty by its result.
     - make test-wmem (every write reports its result), make test-supd (same-cycle double crossing into the forming set)
   * - 4
     - Two results in one cycle both cross into row c of the next set, or a kb_syn and a kb_supd delta meet one cycle apart, and a read-modify-write loses one delta.
     - high
     - Syndrome changes are XOR deltas through one read-modify-write pipeline per bank with forwarding and merging.
     - make test-wmem (back_to_back, syn_merge, read_race), make test-supd (same-cycle double crossing), make model and make model-plan (forwarding removed loses a delta)
   * - 5
     - One serial validation order for all carriers lets a carrier on a bad fiber stall the others through full bank queues.
     - high
     - Validation order per carrier, and a result enters validation only with credits for all its writes, so nothing after validation waits.
     - make test-supd (credit exhaustion, flip sharing of at least 2 per waiting carrier, kb_supd_chk credit and write-slot assertions), make test-top-isolation and test-top-isolation-random (carrier 0 at 4.0e-3 with skipping off delivers clean and keeps at least 2,550 slots in every interval beside carriers on random payload, slipping markers and a stopped line)
   * - 6
     - A flip validated just ahead of retirement lands after the arriving row has been written and inverts a bit of the new block. Old flips were also never cleared.
     - high
     - The arriving row write clears its flip row, the guard covers the longest time from validation to the flip plane, and a toggle into a retired row is an assertion failure.
     - make test-wmem (arrival_race, toggle_run, kb_wmem_chk assertion that no toggle reaches a read or rewritten row), make test-model (a result validated one cycle before the guard reaches its row is applied, one validated in that cycle is held)
   * - 7
     - A disabled or unlocked carrier has no block boundaries, so shadowed settings never apply and the carrier cannot be brought up.
     - high
     - While a direction is disabled or unlocked, its settings apply at the next scheduling interval, with a pending bit.
     - make test-regs (pending_apply: settings written while disabled or unlocked apply at the next interval)
   * - 8
     - The first block after lock has no predecessor and keeps uncorrectable columns, yet was to be delivered.
     - high
     - Priming blocks are not delivered and are counted (see also 16).
     - make ber (priming blocks, first delivered block), make test-rx (priming blocks retired, counted and not delivered), make test-top-correct4 (three priming blocks counted and the first delivered block clean on each of four carriers at 4.0e-3). The relock case at the top is not yet written.
   * - 9
     - With skipping off, readiness still needed a nonzero syndrome, so the isolation target could not be measured.
     - medium
     - With skipping off, every active codeword not in flight is ready.
     - make test-sched (saturation with skipping off), make test-model (skip-off issues on every lane and cycle), make test-top-sharing and test-top-sharing-extreme (four saturated carriers with skipping off), make test-top-rate and test-top-isolation (slots per interval of a carrier with skipping off at 4.0e-3)
   * - 10
     - The floor proof at two carriers and four engines cannot hold at full size and would need a depth of 975 cycles.
     - high
     - Block dimension, lanes, interval and floor are parameters, and the proof runs at two carriers, four lanes, 8 rows, a 24-cycle interval and a floor of 40.
     - make formal-sched (the floor of each carrier at the proof size, bounded at depth 28, one interval plus the pipeline) and make formal-supd (no flip or delta lost or duplicated, bounded at depth 6). kb_sched, kb_supd, kb_wmem, kb_syn and kb_bch pass their tests at the proof size.
   * - 11
     - kb_syn, kb_enc and kb_sched are each over 100,000 cells at full size, and unit layout would need more than 30 GB.
     - high
     - Layout runs at a reduced block dimension and the full size goes through synthesis only.
     - make syn-syn (kb_syn at full size through placement). make pnr at a reduced size is not yet written.
   * - 12
     - A block is 812.8125 line words, so retirement paced by arrival gives two latencies one word apart.
     - high
     - A retirement timer per carrier armed at each marker, a fixed delay of 5,850 cycles plus a constant, an ingress row buffer and a rate alarm.
     - make test-rx (every retirement read on schedule, marker word to first client word constant at 5,860 cycles), make test-top-latency4 (every delivered block on four carriers, clean and at 4.0e-3) and make test-top-isolation (carrier 0 beside three aggressors)
   * - 13
     - A model that retires whole blocks after a full pass gives an optimistic error rate.
     - medium
     - The reference model retires row by row on the same schedule and guard and spends its floor budget in the same scan order.
     - make ber and make test-model (row-by-row retirement, guard and floor budget in scan order)
   * - 14
     - A locked line that stops sending valid leaves old rows in the arriving slot, the timer delivers them as data, and a disable waits for a block boundary that never comes.
     - high
     - A line stop (no row for 64 cycles in lock) raises an alarm and flushes the carrier, after which pending settings apply at the next interval.
     - make test-rx (a line that stops in LOCK is flushed 64 cycles after its last row, with LINE_STOP), make test-regs (pending settings apply at the next interval once unlocked)
   * - 15
     - Reset restores epoch and generation counters but not the syndrome RAM, so old or random entries can match them and corrupt the first sets after relock.
     - high
     - The syndrome store of a carrier is cleared after reset and after each flush before the carrier takes rows.
     - make test-wmem (clear after reset and after each flush, from random RAM contents, reads return zero)
   * - 16
     - With only one priming block, about a fifth of the rows of the first set keep four or more errors from the priming block, and the first delivered block often has residual errors.
     - high
     - The first blocks after lock are priming blocks and are not delivered. Two were not enough (the first delivered block kept errors for 13 of 600 seeds), so there are three.
     - make ber (first delivered block with errors for 600, 13 and 0 of 600 seeds with one, two and three priming blocks), make test-rx (the priming blocks are counted and not delivered)
   * - 17
     - 952 words in 975 cycles carry 99.984 Gb/s, less than a 100 Gb/s client supplies.
     - high
     - Transmit blocks start every 975, 975, 975, 975 and 974 cycles (100.005 Gb/s), and a justification bit lets a block carry one word less.
     - make test-tx (constant 100 Gb/s client with no underrun, slow client with justification), make test-tx-long (240 blocks at exactly 100 Gb/s)
   * - 18
     - A flip toggle on a one-port bank is a read and a write, and the bank also owes retirement reads and arrival clears, so eight queued toggles take about 40 cycles. A toggle validated just outside a guard sized for one write per cycle lands after its row was read and inverts a bit of the next block.
     - high
     - G is derived from the worst drain of a flip bank (read-modify-write beside retirement reads and arrival clears), toggles to one word are merged, and each queued toggle carries its block generation and is dropped, with an assertion, when its row has been rewritten.
     - make test-wmem (guard_edge: one flip bank's queue filled with toggles into the rows just outside the guard while retirement reads run; stale_toggle: toggles into rewritten rows are dropped), kb_wmem_chk assertions that no toggle lands on a read or rewritten row and that ft_gen follows its definition, the derivation of the guard L in doc/interface.rst
   * - 19
     - A syndrome bank on one 1R1W macro must serve the issue read and the read-modify-write read in one cycle, so with one carrier granted every cycle on a lane either its deltas never drain or a granted slot reaches the engine without a syndrome.
     - high
     - Each syndrome bank is two 1R1W macros written together, one read port for issue and one for the read-modify-write.
     - make test-wmem (issue_drain: one lane bank read for issue in every cycle while its deltas drain), make test-ram (the macro models and tiling). The macro report of make synth has not yet been produced.
   * - 20
     - A held scheduler candidate outlives its set. The set leaves, its slot forms again, and the candidate is granted later, so an engine decodes a forming-set entry and its flips cross into an unrelated codeword. The same happens after a flush and relock.
     - high
     - Candidates carry the epoch and set generation they were found under, a grant takes one only if they still match, its set is active and it is still ready, and the result carries the stamped values.
     - make test-sched (candidate held across a set leave is dropped, candidate held across a flush is never granted), kb_sched_chk assertions that no grant names an inactive slot, an old generation or an old epoch, cover point cov_candidate_dropped
   * - 21
     - X's result toggles bit b and its crossing delta into Y drains. Y's result, computed before that delta and still queued, is validated later and passes a tag check that only looks at queued writes, so it toggles b back.
     - high
     - Staleness is a changed-since-issue bit per codeword in flops, set when a delta is accepted and cleared by an issue only when no accepted delta for the codeword still waits to be written.
     - make test-supd (stale result queued behind a burst while the crossing drains, the Murphi counterexamples change-own, change-queued and same-cycle), make model (a planted early clear flips a bit twice), make formal-supd (no flip duplicated, bounded at depth 6)
   * - 22
     - With a plain flip guarantee of 2 per cycle per carrier and three carriers always using their shares, a 3-flip result at the head of the fourth carrier is never admitted, its credits run out and it stops decoding.
     - high
     - A flip credit per carrier accrues 2 per cycle while flips wait and banks at least one whole result, and a carrier whose head is held by the flip budget is served first.
     - make test-supd (three carriers stream 3-flip results and a 3-flip result waits at the head of the fourth), make model (a credit capped below one whole result holds the head past the bound), make test-top-isolation and test-top-isolation-random (carrier 0 keeps its floor beside three aggressors)
   * - 23
     - A guard counted in rows from the read position stands still in the gap between two blocks' reads, so a result validated in the gap for an early row of the next block lands after that row's read. A gap longer than the guard leaves the first rows of the next block unprotected.
     - high
     - The guard is stated in cycles. Row r of a block counts as retired from L = 27 cycles before its scheduled read, for every block whose timer is armed, so it moves through read gaps and across the block boundary. kb_out sends a guard strobe for each row L + 1 cycles before its read, kb_wmem shows the guard block and its retired rows from the strobes, and the model uses the same rule.
     - make test-wmem-guard-carry (toggles for rows 0 to 25 of the next block validated in every cycle from the last rows of a block's reads through read gaps of 0, 20 and 200 cycles), make test-supd at full size (guard carry cases: results for rows 0 to 25 of the next block validated in every cycle of read gaps of 0, 20 and 200 cycles, each applied exactly when its row is not yet retired), the kb_wmem_chk assertions toggle_before_read and read_retired_in_time in every test that binds the checker, the kb_out_chk assertion reads_follow_guard, make test-model (guard cases). make test-top-guard-boundary (errors packed into the first and last rows of consecutive blocks on four carriers, delivered bits and corrected-bit counts against the model).
   * - 24
     - The exact check only relabels grants. The lane choice still uses the lagging rank, so in the crossing cycle the remaining lanes and the next one or two cycles still go to the carrier that just met its floor, now charged as spare, and a weight-0 or weight-1 carrier takes 10 to 42 spare slots per interval at floor priority.
     - medium
     - A floor-remaining count per carrier updated by the grant stage itself. In the crossing cycle a carrier is in the floor group only in its first remaining candidate lanes (a prefix count over its registered queue valid bits), its other lanes go to the deficit order, and from the next cycle it ranks by deficit. The deficit saturates at both ends.
     - make test-sched at three sizes and make test-sched-sharing-mid (spare slots alone against weights, 5%), kb_sched_chk assertions a_floor_exact and a_weight_zero_last, make test-top-sharing-extreme (weights 0, 255, 8 and 32) and make test-top-sharing-weights-1-255
   * - 25
     - If the result RAM fills one entry per return cycle with a correction while credits count results, or the credit check sits in the lagging ranking, a carrier is granted into a full RAM. Entries are overwritten or the pointers wrap, results never release their in-flight bits, and those codewords are never decoded again.
     - high
     - One credit is one RAM entry, taken for every issue cycle of the carrier and returned when the return cycle writes nothing to the RAM or when its entry is read out of it. ENTRIES covers the grant-to-credit round trip plus a backlog of 10 entries. The credit register is in kb_supd, one cycle behind the grant stage of kb_sched, and credit_ok keeps one credit for the decision of the current cycle.
     - kb_supd_chk assertions that the credits, the entries in the RAM and the issue cycles in flight add up to ENTRIES and that no entry is written to a full RAM, run by make test-supd; make test-supd-credit (a carrier held by its flip credit while three others stream 3-flip miscorrections runs out of credits and recovers)
   * - 26
     - One prefetch register after a synchronous macro cannot deliver an entry every cycle. The read of the next entry must be issued before the judge's take is known, which either puts the judge decision on the macro address path or halves the drain rate below the arrival rate.
     - medium
     - A two-entry skid FIFO between the RAM and the judge. Reads are issued while its entries plus the read in flight are fewer than two, the word read is the head entry when the skid FIFO is empty, and a new entry bypasses the RAM when the RAM is empty.
     - make test-supd (validation rate of one carrier, at least 3 results per cycle), make test-top-rate (judged results per cycle and cycles without credit). The timing of the read path (make syn-supd) has not been measured.
   * - 27
     - Claimed: results enter the 8-flip budget whole, so at most two 3-flip results fit in a cycle, and a victim whose corrections are all 3-flip gets 1.5 flips per cycle against aggressors and falls below its floor.
     - none as built
     - No change. Each carrier's flip credit accrues 2 per cycle on its own and banks a whole result, so the budget is a rate per carrier and the remainder of a cycle is not lost.
     - make test-top-three-flip-victim (carrier 0's corrections all 3-flip at about 1.5 flips per cycle beside three aggressors streaming with skipping off, its floor rule checked in every interval)
   * - 28
     - The second release port of a lane was shared by the carriers in rotation. A judged result waits in its lane's release register until the port is free, so the releases of other carriers delayed a carrier's judging, release and next issue by up to three cycles, depending on their traffic.
     - medium
     - Port 1 of lane l belongs to carrier (t + l) mod CARRIERS in cycle t, a fixed rotation that no carrier's state changes, so a carrier's judging waits only on its own release register. A port per carrier and lane at kb_sched would remove the wait for the turn.
     - make test-supd (judged releases of one carrier leave at the same offsets from their issue beside idle carriers and beside three carriers streaming corrections), kb_supd_chk and kb_supd_top_chk assertions that a judged result waits only for its own release register and that the turns follow the rotation
   * - 29
     - Carrier A has ready work in every lane while B, C and D have none in lane 15. A takes lane 15 in every cycle, its result RAM fills with one-result entries of lane 15, and each needs a release turn that comes once in 4 cycles. Judging is serial, so A judges about 1.66 results per cycle with 70% single-flip corrections, its credits run out, and it gets 2,237 to 2,467 slots per interval with its flips inside its share. Sparse entries in every cycle give the same 1.66 judged per cycle against the 3 the architecture requires.
     - high
     - Not yet fixed. A judged release port per carrier and lane at kb_sched (CARRIERS x LANES ports), so a release leaves in the cycle after its judgment.
     - Not yet written: the lane-15 case above at the top with the floor rule, and a kb_supd case of sparse entries in every cycle that expects at least 3 judged results per cycle. make test-top-three-flip-victim fails with credit_ok low in the intervals below the floor.
   * - 30
     - Carrier 0 has light work (about 1,000 slots per interval) beside three saturated carriers of equal weight. It takes every refill but spends none, because all its grants are floor grants, and its deficit reaches 32,767 after about 20 intervals. When it becomes saturated it takes all 5,400 spare slots of the next six intervals, and over 64 intervals it gets +28.7% of its share and the others -9.6%.
     - high
     - Not yet fixed. Cap the refills of a carrier in the floor group at CARRIERS x M x W_c.
     - Not yet written: a carrier below its floor for 32 intervals, then saturated, with the shares of the next 64 intervals within 5%, and an assertion of the cap.
   * - 31
     - Weights 255, 1, 2 and 4, carrier 0 below its floor with work in two lanes, carriers 1 to 3 saturated. M is formed with carrier 0's weight, so a refill gives the eligible carriers 7 slots while they spend 14 per cycle, a refill falls due every cycle, and the spare shares of carriers 1 to 3 become 0.208, 0.302 and 0.490 against 0.143, 0.286 and 0.571.
     - medium
     - Not yet fixed. Form M from the weights of the eligible carriers only.
     - Not yet written: this case in test-sched with shares within 5% and no deficit at its clamp.
   * - 32
     - The Ranking section left a carrier unranked below 16 free result credits, while Issue and results and doc/supd.rst keep credit_ok while one credit is left for the current decision, so a model written from Ranking would unrank a carrier that the RTL still grants.
     - medium
     - Ranking now refers to credit_ok as Issue and results states it, and doc/sched.rst no longer names a lag of LANES per cycle.
     - make test-supd-credit (credit exhaustion and recovery); the model has no credit case yet.
   * - 33
     - The client stalls and the 64-word buffer fills, then a loss of lock flushes the carrier. The zero word with tlast and tuser that closes the cut block finds the buffer full, so the block is never closed, and after relock the first delivered block follows its kept words as one packet.
     - medium
     - kb_out already held the closing word in a close-pending flag until a place freed, ahead of every later word. Working the case through the RTL found two holes of the same kind, because the flag followed the offered block: a last word still in the hold stage at the flush was discarded and no closing word followed, and a block whose last word was dropped left the packet open into the next lock. The close is now owed to the open client packet (the last admitted word has no tlast), and the specification states when the closing word enters a full buffer and which later words are dropped.
     - make test-rx (cases flush_full, with the client stalled through the relock into the first delivered block, and flush_edges, with a flush in every cycle around the last word of a block and after a dropped last word); make test-top-flush-full; the kb_out_chk assertions that the first word admitted after such a flush is the closing word and that a closing word is admitted only when owed and never dropped.
   * - 34
     - A 300-cycle stall drops about 300 words of a block, whose last word still reaches the buffer at its fixed time, so BLOCKS counts the block while the client has taken about 588 of its words, against the bound of 888 that the specification gave.
     - low
     - The bound is now stated for blocks with no dropped word, and a block whose last word is dropped is counted in the cycle after that word reached the buffer.
     - Not yet written: BLOCKS read in make test-top-bp-limit.
