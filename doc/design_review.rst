Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. Each finding below was shown with a concrete failing case, and the architecture was changed to fix it. A second reading of the plan added findings 14 to 17. Findings 18 to 22 come from a review of the later change to the update network, the scheduler pipeline and the memory macros, made after the first build measured one carrier at about 0.7 validated results per cycle and both units short of 400 MHz. Findings 23 to 27 come from a review of the change to the guard, the floor grants, the result queue and the release paths, and finding 28 was found in the built four-carrier design. Findings 29 to 34 come from a review of the design as built after that change: the refill rule of kb_sched, the release turns and result credits of kb_supd and the hold stage of the client buffer. Findings 35 to 39 come from a review of the change to the refill rule and the ranking of kb_sched that fixes findings 30 and 31, worked through with the cycle-level model of kb_sched at full size (weights 1, 255, 1 and 255; 255, 1, 2 and 4 with carrier 0 below its floor; 0, 255, 255 and 255; one carrier idle for an interval and then saturated; one carrier with light work and then saturated). Findings 40 to 44 come from a review of the change to the refill rule and the ranking by a reviewer who had no part in it, worked with the cycle-level model of kb_sched at full size. The fixes of findings 40 and 42 were worked through the review's cases in the model and have had no review of their own. Finding 45 was found in the built design by a unit test of one lane. Findings 47 to 50 come from a review, by a reviewer who had no part in it, of the judged release port per carrier and lane and the six bank credits, worked with the credit round trip, the guard and the queue depths of the specification. Finding 46 was found in the built design, by tracing the spare grants of test-top-sharing-weights-1-255 that no other carrier contested and working the case through the cycle-level model of kb_sched. Findings 51 and 52 come from a review of the fix of finding 46, by a reviewer who had no part in it, worked cycle by cycle and with a copy of the cycle-level model of kb_sched. Findings 53 to 55 come from a review, by a reviewer who had no part in it, of the pipelining of kb_supd for 2.5 ns (the window registered at the judgment, the bank room before the flush gate, the skid entries moved by pointer, the queue take precomputed for every judged count and the change bits of the head entry looked up per lane), worked through set leaves, guard edges, flushes, resets and every skid fill. Finding 56 is the loss of the checked head that findings 46 and 51 left in the strobe cycle of a leave, found in the built design by make test-sched-leave and test-top-sharing-extreme. Findings 57 and 58 come from a review of its fix (the candidates of a leaving slot removed one cycle ahead, on a notice from kb_wmem), by a reviewer who had no part in it, worked cycle by cycle through the queue, the scan, the stamps and the window of kb_wmem. Findings 59 and 60 are findings B and C of the architecture review of the sharing, leave and toggle-entry change. Findings 61 to 64 come from a review of the leave cutoff that fixes them, by a reviewer who had no part in it, worked with the round trip of the units and a cycle model of a carrier's result queue. Findings 65 to 68 come from a review of the lane deficits that fix finding 41, by a reviewer who had no part in them, worked with the cycle-level model of kb_sched alone at full and middle size. The last column names the test or run that covers each finding, or says that it is not yet written.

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
     - make test-wmem (stale, clear from random RAM contents), make test-supd (late crossing before a set boundary, stalled set leaving and its slot forming again), make model (crossing delta into a set judged in the cycle the set leaves). make test-top-syndrome-invariant (every syndrome of every active set against H times the stored bits at 12 window boundaries, and of every leaving set in the cycle it leaves).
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
     - make test-supd (credit exhaustion, flip sharing of at least 2 per waiting carrier, kb_supd_chk credit and write-slot assertions), make test-supd-own-flips (credit_ok falls while the head is judged in every cycle and the result behind it waits for the carrier's own flip credit), make test-top-isolation and test-top-isolation-random (carrier 0 at 4.0e-3 with skipping off delivers clean and keeps at least 2,550 slots in every interval beside carriers on random payload, slipping markers and a stopped line)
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
     - make formal-sched (the floor of each carrier at the proof size in every interval, by k-induction, with lane readiness assumed at the candidate level) and make formal-supd (no flip or delta lost or duplicated, proved for every reachable state in the apply stage, the judgment and the write queues alone, and bounded at depth 6 for the whole unit, which reaches the first deltas but no toggle and no full queue). kb_sched, kb_supd, kb_wmem, kb_syn and kb_bch pass their tests at the proof size.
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
     - make test-supd (stale result queued behind a burst while the crossing drains, the Murphi counterexamples change-own, change-queued and same-cycle), make model (a planted early clear flips a bit twice), make formal-supd (the apply stage offers each flip of an applied result exactly once, for every reachable state, and the whole unit bounded at depth 6, which reaches no toggle)
   * - 22
     - With a plain flip guarantee of 2 per cycle per carrier and three carriers always using their shares, a 3-flip result at the head of the fourth carrier is never admitted, its credits run out and it stops decoding.
     - high
     - A flip credit per carrier accrues 2 per cycle while flips wait and banks at least one whole result, and a carrier whose head is held by the flip budget is served first.
     - make test-supd (three carriers stream 3-flip results and a 3-flip result waits at the head of the fourth), make model (a credit capped below one whole result holds the head past the bound), make test-top-isolation and test-top-isolation-random (carrier 0 keeps its floor beside three aggressors)
   * - 23
     - A guard counted in rows from the read position stands still in the gap between two blocks' reads, so a result validated in the gap for an early row of the next block lands after that row's read. A gap longer than the guard leaves the first rows of the next block unprotected.
     - high
     - The guard is stated in cycles. Row r of a block counts as retired from L = 27 cycles before its scheduled read, for every block whose timer is armed, so it moves through read gaps and across the block boundary. kb_out sends a guard strobe for each row L + 1 cycles before its read, kb_wmem shows the guard block and its retired rows from the strobes, and the model uses the same rule.
     - make test-wmem-guard-carry (toggles for rows 0 to 25 of the next block validated in every cycle from the last rows of a block's reads through read gaps of 0, 20 and 200 cycles), make test-supd at full size (guard carry cases: results for rows 0 to 25 of the next block validated in every cycle of read gaps of 0, 20 and 200 cycles, each applied exactly when its row was not yet retired in the cycle before its judgment), the kb_wmem_chk assertions toggle_before_read and read_retired_in_time in every test that binds the checker, the kb_out_chk assertion reads_follow_guard, make test-model (guard cases). make test-top-guard-boundary (errors packed into the first and last rows of consecutive blocks on four carriers, delivered bits and corrected-bit counts against the model).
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
     - Every carrier has its own judged release port (port 1) in every lane of kb_sched. A judged result leaves on it in the cycle after its judgment whatever the other carriers do, so judging never waits for a release. The other carriers still reach a carrier through the flip budget, which holds its head for at most two cycles, and through the ranking of kb_sched, which decides its next issue in a lane. This replaced a fixed rotation of a shared port 1, which still made a release wait up to three cycles for its carrier's turn.
     - make test-supd (judged releases of one carrier leave at the same offsets from their issue beside idle carriers and beside three carriers streaming corrections, and in the guard carry cases at full size every release leaves in the cycle after its judgment), kb_supd_chk assertions a_release_next_cycle, a_release_fields and a_release_one_per_lane, and the assertion that the flip budget, the one resource the carriers share, holds a head for at most two cycles, kb_supd_top_chk (one release per decode over port 0 and the judged ports of every carrier)
   * - 29
     - Carrier A has ready work in every lane while B, C and D have none in lane 15. A takes lane 15 in every cycle, its result RAM fills with one-result entries of lane 15, and each needs a release turn that comes once in 4 cycles. Judging is serial, so A judges about 1.66 results per cycle with 70% single-flip corrections, its credits run out, and it gets 2,237 to 2,467 slots per interval with its flips inside its share. Sparse entries in every cycle give the same 1.66 judged per cycle against the 3 the architecture requires.
     - high
     - The judged release port per carrier and lane of row 28, so a release leaves in the cycle after its judgment and no longer holds back judging, and six credits per lane bank and flip bank (row 45), so one lane takes a corrected result of a carrier in every cycle that kb_wmem leaves its banks free (rows 47 and 48 give the limits that remain).
     - make test-supd-one-lane (one corrected result per cycle in lane 15, each released at the same offset from its issue with credit_ok high), the case of sparse entries in make test-supd (three corrected results per return cycle, judged at 3 per cycle at 64 rows and at full size). Not yet written: the lane-15 case at the top with the floor rule.
   * - 30
     - Carrier 0 has light work (about 1,000 slots per interval) beside three saturated carriers of equal weight. It takes every refill but spends none, because all its grants are floor grants, and its deficit reaches 32,767 after about 20 intervals. When it becomes saturated it takes all 5,400 spare slots of the next six intervals, and over 64 intervals it gets +28.7% of its share and the others -9.6%.
     - high
     - A refill raises a deficit to at most CARRIERS M W_c and never lowers one. The cap binds only carriers in the floor group, because an eligible carrier has a deficit of zero or less whenever a refill is due. The model of the case gives +0.7% and -0.2% with weights of 255.
     - make test-sched and test-sched-sharing-mid (refill cap, carrier 0 light for 32 intervals: banked deficit within the cap, shares of the next 64 intervals within 5%), kb_sched_arb_chk assertions a_refill_cap and a_deficit_next, make test-top-sharing-after-light (carrier 0 at 4.0e-3 with skipping on for 34 blocks beside three saturated carriers, all of weight 255, then saturated: banked deficit at most 1,020 and shares of the next 64 intervals within 5%)
   * - 31
     - Weights 255, 1, 2 and 4, carrier 0 below its floor with work in two lanes, carriers 1 to 3 saturated. M is formed with carrier 0's weight, so a refill gives the eligible carriers 7 slots while they spend 14 per cycle, a refill falls due every cycle, and the spare shares of carriers 1 to 3 become 0.208, 0.302 and 0.490 against 0.143, 0.286 and 0.571.
     - medium
     - M is formed from the weights of the carriers eligible in the cycle before. The model of the case gives shares within 0.1% at full size.
     - make test-sched (weights 255:1:2:4, carrier 0 below its floor: shares of carriers 1 to 3 within 5% and no deficit at its clamp), kb_sched_arb_chk assertion a_refill_scale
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
   * - 35
     - Weights 1, 255, 1 and 255 under saturation. A carrier at the head of the deficit order takes every lane in which it has a head for the three cycles before its spare slots reach its deficit and the fourth before the ranking sees them, so a weight-1 carrier whose deficit reaches the top takes about 64 slots against refills of 1. Its 675 spare slots of 64 intervals come in about ten such bursts, and the count lands on 640 or 704 (-5.2% or +4.3%) by the phase of the bursts. The same bursts put a weight-10 carrier at the middle size anywhere from -11% to +0.1% of its share with the phase of the measurement.
     - medium
     - A carrier outside the floor group ranks first, in the deficit group, only in as many lanes as its positive deficit, and the deficit order ranks by the deficit plus the carrier's refill, so a small weight whose deficit sits near zero does not rank above heavier carriers while they wait for the refill. The model gives -3.4% for both weight-1 carriers at full size, and the weight-10 carrier of the middle size stays within 4.4% at every measurement phase tried.
     - make test-top-sharing-weights-1-255, make test-sched-sharing-mid (weights 10:255:60:31 at the middle size), kb_sched_arb_chk assertions a_deficit_lanes and a_deficit_lane_held, cover point cov_deficit_grant
   * - 36
     - Claimed: refills only to carriers past their floor would remove the banking of finding 30 without a cap. With M formed from the eligible weights, the carrier that crosses its floor first in the crossing cycles is eligible alone, and a weight-1 carrier then takes refills of 16 or 32 that the others never see. With weights 1, 255, 1 and 255 the weight-1 carriers get 908 and 782 spare slots against 675 (+34.5% and +15.9%), and 847 and 683 (+25.5% and +1.2%) when a refill also waits for a spare grant.
     - none as built
     - Not built. Carriers in the floor group keep their refills, under the cap of finding 30.
     - make test-top-sharing-weights-1-255
   * - 37
     - Weights 255, 1, 2 and 4, carrier 0 below its floor with work in two lanes for 32 intervals, then saturated. In the crossing cycles in which the weight-1 carrier alone is eligible M is 16, so the cap of carrier 0 is 4 x 16 x 255 = 16,320 and carrier 0 banks all of it. Once saturated it takes about three intervals of spare slots, and over the next 64 intervals the weight-1 carrier gets -5.1% and the others -3.9% and -3.8% of their shares at full size (-65% to -80% at the middle size, where an interval has 320 spare slots).
     - medium
     - Fixed by the clear of finding 42. The cap still follows M of each refill, so a heavy carrier in the floor group beside light eligible carriers can bank up to 64 W_c within an interval, but a carrier that ends an interval short of its floor keeps no positive deficit, so a bank built below the floor is never spent. A cap formed with the M of all backlogged carriers bounds the bank at 1,020, but in the model at the middle size it gives the weight-1, 2 and 4 carriers +65% to +111% under plain saturation.
     - make test-sched at full size (weights 255:1:2:4, carrier 0 in two lanes for 8 intervals, then saturated: -3.19%, -1.67% and +0.15%). The case of 32 intervals below the floor has no test.
   * - 38
     - Weights 0, 255, 255 and 255. The weight-0 carrier crosses its floor first and is eligible alone, with a deficit of zero or less that no refill raises, so a refill falls due in every cycle of the crossing until the others cross, and every weighted carrier in the floor group takes one each cycle.
     - none as built
     - No change. The three weighted carriers bank the same number of refills of the same size, up to the cap of finding 30, so their shares stay equal (within 0.1% in the model), and the weight-0 carrier receives no spare slot.
     - make test-sched (weights 0:255:255:255 at the middle and full size, no spare slot to carrier 0, the others within 5%), make test-top-sharing-extreme
   * - 39
     - One carrier active without ready work for an interval, then saturated again. While idle it is not backlogged, takes no refill and keeps its deficit, and the others share its spare slots.
     - none as built
     - No change. The carried deficits settle within a few refills. Over the next 64 intervals the model gives weights 1, 2, 3 and 4 within 5%, and a weight-1 carrier beside weights of 255 within -7.4% to +2.2% depending on which carrier was idle, the spread that the refills of 1 leave at 675 slots.
     - make test-sched (weights 1:2:3:4, carrier 3 idle for an interval: shares of the next 64 intervals within 5%)
   * - 40
     - Weights 255, 1, 255 and 1 under saturation, changed at an interval boundary to 1, 255, 1 and 255. The deficits built at the old weights are carried over, and over the next 64 intervals carrier 0 gets 2,165 spare slots against a share of 675 (+221%) and carrier 2 +223%. A carrier of weight 0 is charged for the spare slots it takes but never refilled, so its deficit falls to -32,768. With weight 0 saturated beside three carriers with work in two lanes each, then weights 1, 255, 255 and 255 all saturated, carrier 0 gets no spare slot in 64 intervals (-100%), and with weights 255 on all four it gets -27.6% and the others +9.2%.
     - high
     - A carrier whose weight is 0, or differs from its weight in the cycle before, ends the cycle with a deficit of 0. At full size make test-sched gives the new weight-1 carriers of the swap +1.04% and +1.33%, and the carrier of weight 0 then 1 -1.59%. In the model weight 0 then 255 gives -0.2%, and the steady saturation cases of the review are unchanged.
     - make test-sched at full size (weights 255:1:255:1 changed to 1:255:1:255; weight 0 with spare slots, then 1:255:255:255), kb_sched_arb_chk assertions a_deficit_next and a_deficit_weight_zero, cover point cov_weight_restart. At the middle size the same cases run as make test-sched-transition-mid, which misses 5% (doc/known_issues.rst).
   * - 41
     - Weights 1, 255, 1 and 1. Carrier 1 has work in lanes 0 to 7 only for 16 intervals and is then saturated. The weight-1 carriers take the spare slots of lanes 8 to 15, which carrier 1 cannot use, and their deficits fall to about -670. Once carrier 1 is saturated they repay that debt for tens of intervals, and over the next 64 intervals each gets -44.8% of its share (-31.6% when carrier 1 has lanes 0 to 11).
     - high
     - Fixed. Every carrier keeps a deficit per lane in units of 1/1,024 slot, refilled per lane by the weights times the power of two that makes the refill of the lane's eligible carriers one to two slots, charged for a spare slot in the lane and cycle of its grant, never below -2 slots, and cleared when the carrier is ranked and has no work in the lane (doc/interface.rst, Ranking). The weight-1 carriers are charged only in lanes 8 to 15, against each other, and that debt does not follow them into the lanes where carrier 1 has work. Before the fix three bounds of the single deficit were tried in the model and each broke another case (a lower clamp at a refill, no charge in uncontested lanes, a clamp at the end of an interval).
     - make test-sched-debt (full size, against the RTL: +0.03%, -0.00%, +0.03% and +0.48%, against -45.13%, +0.53%, -45.43% and -44.83% before the fix), make test-sched (every sharing, refill and transition case at full size), kb_sched_arb_chk assertions a_deficit_next and a_deficit_idle_lane
   * - 42
     - A refill is capped at 4 M W_c, but M is 16 in the cycles in which a weight-1 carrier is the only eligible one, so a carrier held in the floor group banks up to 4 x 16 x 255 = 16,320. Weights 255, 1, 2 and 4 with carrier 0 in lanes 0 and 1 for 8 intervals, then saturated, give carriers 1 to 3 -4.6%, -5.2% and -5.4% over the next 64 intervals. Weights 1, 255, 1 and 1 with carrier 1 credited in one cycle of 8 for 8 intervals give carriers 2 and 3 -6.7% and -5.3%, so a carrier throttled by its own flips takes slots from the others once its credit returns.
     - medium
     - In the second-last cycle of an interval, a positive deficit of a carrier whose floor grants of the interval are fewer than the floor is cleared to zero. A carrier keeps a bank only from the interval in which it reaches its floor. At full size make test-sched gives carriers 1 to 3 of the first case -3.19%, -1.67% and +0.15%, and the weight-1 carriers of the second -0.64%, -3.77% and -2.43%. The steady saturation cases are unchanged. The same clear bounds the case of finding 37.
     - make test-sched at full size (weights 255:1:2:4, carrier 0 in two lanes, then saturated; weights 1:255:1:1, carrier 1 credited one cycle in 8), kb_sched_arb_chk assertions a_deficit_next and a_deficit_short_floor, cover point cov_deficit_clipped. At the middle size the same cases run as make test-sched-transition-mid, which misses 5% (doc/known_issues.rst).
   * - 43
     - The specification said a spare slot decrements the deficit two cycles after its grant, where doc/sched.rst gives the end of cycle t + 2, visible from t + 3. The deficit group did not say in which cycle the deficit is taken. Backlogged meant having ready work in the specification, a term defined under the floor as a checked candidate in every lane, and a ready codeword in any lane in doc/sched.rst.
     - low
     - The Ranking section of the specification states each once, by cycle: the spare slots of cycle t are charged at the end of t + 2 and first seen at the start of t + 3, the deficit group uses the deficit at the start of the cycle, and a carrier is backlogged when it holds a ready codeword in at least one lane. doc/sched.rst uses the same terms.
     - kb_sched_arb_chk assertions a_deficit_next (charge cycle and backlog) and a_deficit_lanes (deficit of the cycle)
   * - 44
     - doc/sched.rst claimed that the refill cut adds no adder, but a comparison of D against (CARRIERS - 1) M W_c needs a multiple of the refill that is not a shift.
     - low
     - The RTL already registers CARRIERS M W_c and (CARRIERS - 1) M W_c beside M W_c when it is formed (cap_reg and cap_margin_reg of kb_sched_arb), so no adder sits before the comparisons. doc/sched.rst now says so.
     - kb_sched_arb_chk assertion a_deficit_next. The full-size timing of kb_sched has not been measured (doc/known_issues.rst).
   * - 45
     - Carrier A returns one corrected result per cycle, all in lane 15. The own delta of each result holds one of the 4 credits of the lane-15 bank from its judgment until kb_supd sees the credit again, five cycles in all (judgment, apply stage, write queue of kb_supd, queue of kb_wmem, credit register). The bank therefore takes at most 0.8 writes per cycle, the fifth result of every five waits a cycle, A fills its result RAM and loses credit_ok. The toggles of the rows of one lane meet in one flip bank per block slot and have the same limit.
     - high
     - SD_CREDITS and FT_CREDITS are 6, so a lane bank and a flip bank take one kb_supd write in every cycle that kb_wmem leaves them free, with one credit to spare for the first cycle that kb_syn, a retirement read or an arrival clear takes (row 47 gives what follows a second one). The queues of kb_wmem hold six entries, L_FT becomes 13 cycles, within the 19 of the guard, and kb_wmem_chk checks both. The two extra entries of every queue add about 2,600 flops per carrier at full size (two delta entries of 44 bits in each of 16 lane bank queues and two toggle entries of 20 bits in each of 24 flip bank queues, with their valid, live and pointer bits), and the issue read of a lane bank compares six queued addresses instead of four. Neither the area nor the timing of this change has been measured.
     - make test-supd-one-lane (eight results of lane 15 in eight cycles, all released 16 cycles after their issue), kb_wmem_chk configuration checks of L_FT and the credits, kb_supd_chk bank room assertions. The case of sparse entries in make test-supd (three results per cycle, judged at 3 per cycle) does not cover this finding: its writes load no bank above 0.75 per cycle, and it also gave 3.00 per cycle with 4 credits in a probe on a copy of the design.
   * - 46
     - Four saturated carriers with skipping off and weights 1, 255, 1 and 255, whose oldest sets leave once per block. Blocks of 974.8 cycles against intervals of 975 keep the leaves within a few cycles of the same interval cycle (about 970 in test-top-sharing-weights-1-255). After a leave the scan resumes at the first position of the new oldest set, and a saturated carrier sweeps close to a whole number of windows per block, so at the next leave the pointer and both held candidates of every lane are in the leaving set again. The head check drops one of them per cycle, and the take of the cycle after the strobe comes from a search over the window before the leave, so the carrier has no checked head in any lane for three cycles. Whichever carrier still holds a current head takes those lanes as spare slots charged to its deficit. In test-top-sharing-weights-1-255 the leaves of the 64 intervals fall between interval cycles 962 and 2, and a trace of win_leave of each kb_wmem beside the head checks of kb_sched_arb shows carriers 1 and 3 without a checked head in any lane in the cycle of each of their leaves and the two after it. 439 of the 728 spare slots of carrier 0 (weight 1) are taken in lanes where no other ranked carrier holds a checked head, and carrier 0 ends the 64 intervals at +7.85% with a deficit of -49. The statement of doc/sched.rst that DEPTH + 1 ready codewords per lane keep a checked head in every cycle does not hold in those cycles.
     - medium
     - Fixed. At the end of the strobe cycle every held candidate of the leaving slot leaves the queue, whether or not its carrier is ranked, and the slot's held bits are cleared. Neither the take of the strobe cycle nor that of the next cycle comes from the leaving slot, and the held candidates of the leaving slot still count for the floor and deficit groups in the strobe cycle (doc/interface.rst, Scan order). A carrier whose head lies in the leaving slot now has no checked head in that lane in the strobe cycle only, and doc/sched.rst states that exception. In kb_sched_lane the take of a leave cycle is formed from registers, with a registered copy of win_oldest, and the search stage runs for every outcome of the take, so the strobe only selects at the registers and stays off the head check, the grant and the search. On the RTL of commit de1bfd9 ``make syn-sched`` gives 527,174 cells and a worst setup slack of +360.3 ps (win_active to u_arb/deficit_reg) and +465.2 ps from register to register, where the RTL of commit 26f8720 before the change gave 499,500 cells and +230.4 ps. The 64 lanes account for the added cells (467,848 before, 495,408 after). Before the fix, a run of the cycle-level model with one leave per interval near interval cycle 970 gave the weight-1 carriers +0.3% to +4.0% and up to 505 uncontested spare slots of carrier 0, so the leave alone does not account for the whole +7.85% of the top-level case.
     - make test-sched-leave (four saturated carriers leaving once per interval in the same cycle, lane-cycles without a checked head counted), make test-sched-mid (every output against the model, with leaves and flushes), kb_sched_lane_chk assertions a_leave_removes, a_take_not_leaving and a_oldest_steady. make test-top-sharing-weights-1-255 and test-top-sharing-extreme have not been run on the fix.
   * - 47
     - Carrier A is granted lane 15 in every cycle at full size, and every result is corrected with one left-half flip whose crossing lies outside lane 15, so lane bank 15 takes one own delta per cycle. A's next block arrives at the nominal rate, and kb_syn writes lane bank 15 once in about 31 cycles. At one write per cycle five of the six credits are in use, the first kb_syn cycle takes the spare, and each later one leaves a write without room and stops A's judging for a cycle in every lane. A is judged at about 0.967 per cycle, its result RAM gains an entry about every 30 cycles, passes its backlog of 10 after about 340 cycles, and from then on credit_ok drops about once in 30 cycles. The specification claimed one per cycle in one lane.
     - medium
     - The specification now states the rate as the design gives it: a bank takes one kb_supd write in each cycle that kb_wmem leaves it free, the sixth credit absorbs one such cycle, and the average load of a bank counts kb_syn deltas, retirement reads and arrival clears. The design is unchanged, and the shortfall is listed as a known issue. The carrier still issues at most one codeword per cycle in that lane, so the lost cycles cost it about one grant cycle in 30 and not its floor, which is an argument and was not run.
     - make test-supd-one-lane-full (93 corrected results of lane 15 with a block arriving, judged in 95 cycles, 0.979 per cycle, while three rows of lane 15 arrived, credit_ok high throughout), make test-supd-one-lane (eight results at 64 rows). Not run: the 1,000-cycle stream, because the testbench decodes real syndromes and lane 15 holds 31 codewords per set, so the case runs out of corrections after about 100 cycles and credit_ok never dropped in it.
   * - 48
     - Carrier A's results of lane 15 each correct two bits of their own row c in the right half. Row c = 16 q + 15 gives c mod 4 = 3, so both toggles go to flip bank (s, 3) of the set, one toggle and one credit each, and the bank takes one toggle per cycle. A is judged at most one result per two cycles whatever the credit count, and lanes 3, 7 and 11 load the same bank when their pointers are in slot s.
     - low
     - Not fixed. Merging the right-half flips of one result into one toggle entry of up to three columns (about 40 bits instead of 20) would take one credit and one read-modify-write, but it changes kb_supd, kb_wmem and both checkers and did not fit in the time with its tests. The specification now states that the right-half flips of a result take one cycle each in its flip bank, and the rate is listed as a known issue.
     - make test-supd-one-lane-full (31 two-flip results of lane 15 in one set, judged in 61 cycles, 0.508 per cycle)
   * - 49
     - Carrier A's head is a 3-flip result and its flip credit is 2, while B, C and D have flips waiting. They take their shares and the rest of the budget, so A's head waits a cycle, and with B, C and D idle it is judged at once. A's next issue after a release also depends on where the others rank in that lane. The specification said that no state of another carrier can delay the judging, the release or the next issue of a carrier, and a test written from it would fail.
     - low
     - The specification, the kb_supd page and row 28 now claim only that a judged result leaves in the cycle after its judgment whatever the other carriers do, and name the flip budget (a head held at most two cycles) and the ranking of kb_sched as the effects of the other carriers.
     - make test-supd (judged releases of one carrier keep their timing beside three loaded carriers, the flip budget case of three carriers streaming 3-flip results beside a 3-flip head), kb_supd_chk assertions of the release in the next cycle and of the two-cycle hold
   * - 50
     - With SKIP_OFF set, codeword X returns clean or rejected, and SKIP_OFF is cleared at the next block boundary. The architecture, the specification and the reference model mark X dirty on its port 0 release, so it is decoded once more, while kb_supd drove rel_dirty low on port 0 and had no skip_off input, so X stayed clean and the slot counts of the design and of the model differ.
     - low
     - One rule, the one of the architecture: a port 0 release sets dirty when its carrier has SKIP_OFF applied in the cycle after the result. kb_supd takes the applied skip_off of every carrier and registers rel_dirty from it. The reference model already follows the rule, and the cycle-level model of kb_sched takes rel_dirty from its port, so neither changed.
     - make test-supd (every port 0 release checked against the skip_off driven in the cycle before it, and the case of a clean result released with skip_off set and clear), make test-supd-reduced
   * - 51
     - The fix of finding 46 as first planned let the strobe cycle take only when the queue held fewer than two candidates at its start, so a full queue took nothing there and the carrier also had no checked head in the cycle after the strobe. With slot 4 leaving and the queue [s4:11, s4:12] at the start of the strobe cycle, s4:11 is dropped, s4:12 is removed, nothing is taken and the queue is empty in the next cycle. With slot 3 leaving and [s1:31, s3:0], s1:31 is granted, s3:0 is removed and the queue is again empty. In a copy of the cycle-level model (weights 1, 255, 1 and 255, blocks of 974.8 cycles, 64 intervals) the weight-255 carriers lost 574 and 446 lane-cycles in the cycle after the strobe and had no checked head in any lane there at 32 and 26 of the 64 leaves.
     - medium
     - In the strobe cycle the scan takes when fewer than two candidates outside the leaving slot are held at the start of the cycle, and the position taken goes behind the candidates that stay (doc/interface.rst, Scan order). In the copy of the model the losses in the cycle after the strobe fell to 0 for every carrier. kb_sched_lane counts that room over the entries outside its registered oldest slot, from registers, beside the usual room.
     - make test-sched-leave, kb_sched_lane_chk assertions a_push_needs_room and a_scan_not_idle, which count the room over the candidates that stay
   * - 52
     - The plan of the fix of finding 46 left out what it changes in the tests and the checks. The test-sched case "candidate held across a set leave is dropped" (a covering test of row 20) expects the held candidates to be dropped for a new generation once credit returns, but they are now removed at the strobe. a_scan_order and a_scan_not_idle of kb_sched_lane_chk would fire in the strobe cycle on the intended behaviour, and a_push_needs_room and the checker's record of held codewords lacked the removal. test-sched-leave expects a checked head in every cycle, which the specification no longer owes in the strobe cycle of a leave whose slot holds the head.
     - low
     - kb_sched_lane_chk is restated: its record of held codewords and its view of the scan drop the leaving slot, the take may choose only outside a slot that leaves in that cycle, and the room counts the candidates that stay. The test case is restated to the removal at the strobe in the testbench, with its check that no stale candidate is granted, and test-sched-leave stays in dv/known_failures.txt with its figures. The epoch and generation compare of the head check stays as a safety check. With candidates removed at the strobe and the queue emptied by a flush, no head can now fail it through a leave or a flush, and ``make COVERAGE=1 test-sched`` no longer hits cov_candidate_dropped at any size, so cov_leave_removes_queued takes its place among the cover points that ``make coverage`` requires (doc/sched.rst).
     - kb_sched_lane_chk assertions a_taken_was_open, a_push_needs_room, a_scan_order, a_scan_not_idle and a_head_held in make test-sched-mid
   * - 53
     - kb_supd now judges against the window state of the cycle before the judgment, but the specification still stated the judgment in the cycle of the judgment. Set s is the oldest, and result R of set s with a right-half flip in an open row is judged in the cycle of win_leave for s: the specification discards R, the design applies it (toggle in block s, crossing into s + 1, own delta dropped by kb_wmem). Result Q of set s + 1 judged in that cycle with a left-half flip sends a crossing to slot s, where the specification had none.
     - medium
     - The specification states every window condition of a judgment in cycle t (the leave, the retired positions, the crossing into set s - 1, the dirty mark, ft_gen and the crossing generation) against the window state of cycle t - 1, and the epoch and change bits in cycle t. The guard keeps L = 27 with the budgets unchanged, and a row not retired in cycle t - 1 is read in cycle t + 27 or later.
     - make test-supd (the guard-carry cases judge each result against the guard of the cycle before its judgment, the window-edge cases judge results from two cycles before win_leave to two after), kb_supd_chk assertion that every judged result is counted in or out of the window by the window of the cycle before, make model (covers of a result of a set applied in the cycle the set leaves, a crossing delta into a set judged in that cycle and a flip of a block applied in the cycle after the block retired), make test-model (the leave case and the guard cases of the reference model)
   * - 54
     - The plan put a bypassed entry into the skid slot after the one of the word read. With the RAM empty, no read in flight and entry A at the skid head with results left, a bypassed entry B would go two slots past the head, which is A's slot, and A's results would never be judged or released.
     - medium
     - The word read goes to the slot at the head plus the skid count, and a bypassed entry to the head plus the count plus one when a word is read in the same cycle, else to the head plus the count.
     - make test-supd, kb_supd_carrier_chk assertion that a word read or a bypassed entry is written only into a free skid slot
   * - 55
     - The plan checked the registered window facts against $past of the live inputs. Verilator evaluates $past of a wire declared in a generate loop with the value of its first iteration, and in the first cycle after reset the facts hold their reset values, so the check could fire on a correct design.
     - low
     - kb_supd_chk keeps its own registered copy of the window inputs at module level and starts checking in the second cycle after reset.
     - make test-supd (kb_supd_chk window assertions at every size)
   * - 56
     - Four saturated carriers with skipping off leave their oldest sets in one cycle L. Every candidate of the leaving slot is removed at the end of L, and the head checked in L is the head before the removal, so a carrier whose head lies in the leaving slot has no checked head in that lane in L. make test-sched-leave counted 544 lane-cycles without a checked head at the middle size and 692 at full size, all in strobe cycles. In test-top-sharing-extreme (weights 0, 255, 8 and 32) carriers 1 to 3 left slot 3 in cycle 52,648 with every candidate of lane 7 in that slot, and the carrier of weight 0 took a spare slot there, which Ranking does not allow under saturation.
     - medium
     - kb_wmem raises win_leave_next in the cycle before every win_leave, from the kb_syn delta of the last row of the forming block, and only a flush in the strobe cycle cancels the strobe. At the end of that notice cycle kb_sched removes every held candidate of the oldest slot, and its take skips that slot, so no candidate of the leaving slot is held in L and no take of L - 1, L or L + 1 comes from it. The oldest set stays active in L - 1, where its head is checked and can be granted as before, so no decode is lost. The head check uses win_active alone, and the strobe no longer reaches it (doc/interface.rst, Scan order, which now states when a lane holds a checked head).
     - make test-sched-leave (0 lane-cycles without a checked head at the middle and full size), make test-sched (frozen queue in the oldest slot, then a leave, and the case of a candidate held across a set leave, restated to the notice), kb_sched_lane_chk assertions a_depart_removes, a_leave_not_held, a_take_not_leaving and a_checked_head, kb_sched_chk assertions a_leave_noticed and a_notice_leaves, make test-top-sharing-extreme
   * - 57
     - Carrier C with SKIP_OFF is flushed in cycle f while credit_ok is low. kb_wmem clears the window and moves the epoch only at the end of f, so the scan's registered copy took the old full window and the take of f + 2 queued a position stamped with the old epoch. The head then fails the check for good but is dropped only in a ranked cycle, so after the relock C has no checked head in that lane while it stays unranked, although the new statement of Scan order (three ready codewords outside the oldest slot, no flush in four cycles) promises one, and a_checked_head would fire.
     - low
     - kb_sched leaves the window of a flush cycle out of the scan's registered copy, and an open position now also needs its carrier not to have been flushed in the cycle before (doc/interface.rst, Scan order). The model does the same, and the unit testbench now clears its window at the end of the flush cycle, as kb_wmem does, where it had shown the window emptied in the flush cycle itself.
     - make test-sched (unranked through a flush and relock: SKIP_OFF, credit_ok low from before the flush until 50 cycles after the relock, a checked head in every lane from the fourth cycle after the relock), kb_sched_lane_chk assertion a_checked_head
   * - 58
     - The plan said that win_leave would reach only flop inputs, but through the ready flags, the work of the lanes, the eligible carriers and the refill shift it still reaches refill_reg and cap_reg of kb_sched_arb in the same cycle. It also called the path of win_leave_next from the kb_syn registers through kb_wmem into the queue registers of kb_sched close to that of win_leave without a run that times it whole.
     - low
     - doc/sched.rst names the path of win_leave into the refill registers, unchanged by the fix, and says which run times which part: make syn-sched times kb_sched with the input budget of syn/constraints.sdc on win_leave_next, the kb_wmem part is timed only in make synth, and no run times the whole path. win_leave_next keeps the full compare of slot and generation, so it equals the OR of the select_leave of the lane banks by construction, without a further assumption on kb_syn.
     - make syn-sched on the RTL of commit c1b0e9e (533,277 cells, worst setup slack +408.6 ps from head_valid to u_arb remaining, +549.3 ps from an input, win_active to u_arb/cap_reg, against +360.3 ps before the change, with no path from win_leave_next among the worst groups), make lint-kb_wmem
   * - 59
     - A grant of the oldest set in its last cycles before the leave returns after the set has left and is discarded by the window rule of the judgment, so its slot is lost. A carrier in a burst of corrections waits in its result RAM, so a result granted 12 rows before the leave is judged about 30 cycles later and discarded with its correction.
     - low
     - kb_sched closes the oldest set once the forming block has fewer rows left than 18 plus the carrier's judging backlog W (result_backlog of kb_supd): the held candidates of the oldest slot leave the queue, the take skips it, and from the next cycle its codewords are not ready, so no grant of it comes within 16 + W cycles of the leave (doc/interface.rst, Scan order). The cycle model of kb_sched applies the same rule.
     - make test-sched (no grant of a leaving set inside its cutoff, random traffic with kb_syn deltas and a random backlog against the model), make test-sched-leave, kb_sched_chk assertions a_cutoff_rule, a_cutoff_no_grant and a_cutoff_lead, and make test-top-isolation, test-top-isolation-random, test-top-isolation-saturated-skip and test-top-isolation-floor, which require that no result is discarded by the window rule outside flushes and pass on the RTL of commit 8408b7b.
   * - 60
     - At the proof size (8 rows, rows at most one per cycle) a cutoff of 16 cycles covers the whole block, so the oldest set is never granted. After a relock with one active set a carrier below its floor has ready work that cannot be granted, and the floor proof fails. At 64 rows it covers a quarter of every block.
     - medium
     - The cutoff is built only where its largest value, 18 + 63 rows, stays below a quarter of a block (4 x 81 < ROWS: at 510 and 354 rows, not at 126, 64 or 8). At the other sizes a late grant of the oldest set is a lost slot that still counts toward the floor, and the legality rule of doc/sched.rst says so.
     - make formal-sched at the proof size, make test-sched at the middle and proof sizes (no carrier ever closing), kb_sched_chk assertion a_cutoff_rule
   * - 61
     - The plan counted the entries of the result RAM. With one carrier loaded and 8 two-flip results in every return cycle, each entry takes 4 cycles to judge while one arrives per cycle, so an entry count bounds the wait only when every entry is judged in one cycle. The grant of the first closing cycle was judged 56 cycles later, after the leave, and the grants of the nine cycles before it as well.
     - medium
     - The rule counts the judging backlog instead: for every cycle with n corrected results and f flips entering the carrier's queue, max(ceil(n / 4), ceil(f / 2)) cycles, served one per cycle and saturated at 63, formed in kb_supd from its result stage. The backlog cannot see results that are still in the engines when the decision is made, so a burst that starts within about 16 cycles of the leave, as in the case, still loses those grants, and doc/known_issues.rst says so.
     - make test-sched (no grant of a leaving set inside its cutoff, with the backlog walking from 0 to 63), kb_sched_chk assertion a_cutoff_lead, make test-supd. No run measures the backlog against the judging of a real burst.
   * - 62
     - The specification said that every grant of the oldest set in its last 16 + E cycles is a lost slot where the cutoff is not built. At 64 rows with an empty queue a grant 15 cycles before the leave is judged one cycle before it and applied, so a test of the statement would fail.
     - low
     - The specification says that such a grant can be lost, and only when it was made fewer than 14 cycles before the leave plus the judging cycles of the results ahead of it.
     - none needed beyond the text (doc/interface.rst, Scan order; doc/sched.rst, Parameters)
   * - 63
     - The specification said that the take of the cycle after a closing cycle skips the oldest slot. In the cycle after the strobe win_oldest already names the next set, while the design skips the slot that was the oldest in the closing cycle, so a model written from the text would take differently from the design.
     - low
     - The specification names the slot that was the oldest in the closing cycle, which after the strobe is the leaving slot, and counts a flush cycle as a closing cycle.
     - make test-sched (every output against the cycle model at every size, which crosses a leave while closing in every block at full size)
   * - 64
     - The rule needs the judging backlog of kb_supd, and the transaction-level reference model has no result queue, so it had no rule to follow and would grant the oldest set later than the design does.
     - low
     - The reference model takes the largest backlog, 63, in every cycle, so it never grants the oldest set later than the design.
     - make test-model (the leave cutoff keeps every result ahead of its set's leave), make ber (the skip-off rate of the floor budget, run with the cutoff)
   * - 65
     - Weights 1:255:255:255, every carrier saturated, carrier 0 without credit in one cycle of N. The planned lane deficits were cleared in every cycle in which the carrier was not backlogged, credit included, so a cycle without credit wiped the debt of carrier 0 in all 16 lanes, and each such cycle was worth up to 16 slots. In the model carrier 0 received +40.08% of its share at one cycle in 975 and +4,108.57% at one cycle in 8, where the always-credited carriers fell to -5.37%.
     - high
     - A carrier that is not ranked holds its lane deficits, with no refill and no charge. Only a ranked carrier without work in a lane is cleared there, and inactive carriers, weight 0 and a new weight clear every lane as before.
     - make test-sched (weights 1:255:255:255, carrier 0 without credit one cycle in 8 and in 975, full size: -11.34%, +0.02%, +0.02% and +0.01% at one cycle in 8, -0.70%, +0.01%, -0.01% and +0.00% at one cycle in 975), kb_sched_arb_chk assertions a_deficit_next and a_deficit_idle_lane
   * - 66
     - A carrier of weight 255 in its floor group beside a carrier of weight 1 alone eligible banks four refills of 1,024 x 255 in a lane (1,044,480), and its key, the lane deficit plus the refill, reaches 1,305,600. The plan formed the key in 21 bits, where it wraps to a negative value and the carrier with the largest credit ranks last in the lane.
     - low
     - The key is formed in one bit more than the lane deficit (22 bits at four carriers, with the weight bit in front).
     - make test-sched (weight 255 banked beside weight 1, largest keys: keys up to 1,305,600, with 66 lane-cycles at full size and 52 at the middle size in which such a key ranked a carrier holding a candidate outside its floor group, every output compared with the model at the middle and full size)
   * - 67
     - The plan gave about 4,600 new flops, while its own register table gives 64 x 81 + 16 x 12 + 32 = 5,408 at full size.
     - low
     - The plan was corrected. The heavier registers keep both orders of every pair, as before.
     - make syn-sched (flop count of kb_sched at full size)
   * - 68
     - The planned debt bound of 4 slots per lane (64 over 16 lanes) is 14% of the 451 spare slots that a weight-1 carrier is owed in 64 intervals beside three of weight 255, so it does not imply the 5% sharing after a transition, and a carrier of weight 255 that banked refills below its floor while the carriers of weight 1 ran up debt drove them to the clamp (weights 255:1:1:1, -4.00 slots, the weight-1 carriers at -3.70% afterwards).
     - low
     - The clamp is 2 slots per lane (32 slots over the lanes). That is still 7% of the weight-1 share at 1:255:255:255, so the bound alone does not guarantee 5% there, and the effect of a bank followed by saturation is measured instead.
     - make test-sched (weights 255:1:255:255, carrier 0 light for 8 intervals, then saturated: +0.00%, -1.59%, +0.01% and -0.00%, with up to 254.82 slots banked in a lane. Lane deficits reach the clamp of -2 slots in most sharing cases at full size), kb_sched_arb_chk assertion a_deficit_debt
