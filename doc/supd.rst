Update network (kb_supd)
========================

kb_supd applies the engine results of all carriers to their windows. Each carrier has its own apply path (``kb_supd_carrier``), and the paths share nothing except the flip budget (``kb_supd_flip``). An apply path holds the carrier's corrected results in a result queue, judges up to four of them per cycle in the serial order, and puts every write of an applied result into a per-bank write queue in kb_supd, from which the writes leave for kb_wmem one per bank and cycle. Every lane bank and flip bank of an apply path is one ``kb_supd_bank``, which routes the writes of the apply stage for its bank into its queue, keeps the kb_wmem credits of the bank and gives the judgment the room left in it. Only a lane bank also reports a delta for the issued codeword that is still on its way (see Change bits). Results without a correction release their codeword on port 0 two cycles after res_valid, and the release marks the codeword dirty when its carrier has skip_off set in the cycle after res_valid.

Parameters and constants
------------------------

===============  =========================  ==============================================================
name             default                    meaning
===============  =========================  ==============================================================
CARRIERS         KB_CARRIERS (4)            carriers
LANES            KB_LANES (16)              lanes and lane banks
ROWS             KB_ROWS (510)              block dimension
SD_CREDITS       KB_SD_CREDITS (6)          kb_wmem queue entries per lane bank, as kb_wmem is built
FT_CREDITS       KB_FT_CREDITS (6)          kb_wmem queue entries per flip bank, as kb_wmem is built
ENTRIES          KB_RESULT_ENTRIES (24)     result queue entries per carrier
CARRIER_W, Q_W   derived                    carrier and row-within-lane widths, must not be overridden
ADDR_W, SIDE_W   derived                    bank address and engine sideband widths, must not be overridden
===============  =========================  ==============================================================

===============  =====  ===================================================================
constant         value  meaning
===============  =====  ===================================================================
KB_JUDGE         4      results of one carrier judged per cycle
KB_FLIPS         8      flip budget per cycle, shared by all carriers
KB_FLIP_SHARE    2      flip credit that a carrier with flips waiting accrues per cycle
KB_FLIP_BANK     4      largest flip credit of a carrier, and its flips per cycle
KB_WRITE_DEPTH   4      writes held per bank and carrier in kb_supd
KB_S_LAT         7      budget from the judging cycle to the last write on sd_valid or ft_valid
===============  =====  ===================================================================

Ports
-----

Vectors per carrier hold carrier c in slice c. Per-carrier bank vectors hold lane bank l of carrier c in slice c LANES + l and flip bank k = 4 s + (r mod 4) (block slot s, row r) in slice 24 c + k.

==================  =====  =============================  ==========================================================
port                dir    width                          description
==================  =====  =============================  ==========================================================
clk                 in     1                              clock
rst_n               in     1                              synchronous reset, active low
res_valid           in     LANES                          engine result
res_status          in     2 LANES                        0 clean, 1 corrected, 2 rejected
res_count           in     2 LANES                        positions of a corrected result
res_pos0..2         in     LANES x POS_W                  corrected positions
res_side            in     LANES x SIDE_W                 {carrier, epoch, slot, generation, q} of the issue
iss_valid           in     LANES                          issue of kb_sched, with iss_carrier and iss_addr
win_*               in     per carrier                    window state of every carrier (see the specification)
skip_off            in     CARRIERS                       applied RX_CFG.SKIP_OFF
sd_valid            out    CARRIERS x LANES               syndrome delta, with sd_addr, sd_gen and sd_delta
sd_credit           in     CARRIERS x LANES               one credit per delta that left a kb_wmem queue
ft_valid            out    CARRIERS x 24                  flip toggle, with ft_row, ft_col and ft_gen
ft_credit           in     CARRIERS x 24                  one credit per toggle that left a kb_wmem queue
rel_valid           out    LANES                          release of a result without a correction (port 0)
rel_carrier         out    LANES x CARRIER_W              carrier of the release
rel_addr            out    LANES x ADDR_W                 codeword of the release
rel_dirty           out    LANES                          the release also marks the codeword dirty (skip_off of its carrier)
judged_rel_valid    out    CARRIERS x LANES               release of a judged result (port 1), carrier c lane l in slice c LANES + l
judged_rel_addr     out    CARRIERS x LANES x ADDR_W      codeword of the judged release
judged_rel_dirty    out    CARRIERS x LANES               the judged result was discarded while its set was in the window
credit_ok           out    CARRIERS                       the carrier may be ranked
rejected            out    CARRIERS x log2(LANES + 1)     rejected results of the carrier in the previous cycle
result_backlog      out    CARRIERS x KB_BACKLOG_W        judging backlog of the carrier, for the leave cutoff of kb_sched
==================  =====  =============================  ==========================================================

Result queue
------------

A return cycle with at least one corrected, current result of a carrier makes one entry of LANES slots and a slot mask. Each slot holds q, slot, generation, count and the three positions. Entries wait in a 1R1W RAM of ENTRIES words through ``kb_ram_1r1w`` (LANES (RESULT_W + 1) bits wide, 720 bits at full size, which maps to sixteen fakeregfile_32x46 macros per carrier), so the queue has one write port and one read port.

A two-entry skid FIFO sits between the RAM and the judge. A read of the oldest RAM entry is issued in every cycle in which the skid entries plus the read in flight number fewer than two, so the read address never depends on what the judge takes in that cycle. The word read arrives one cycle later and joins the skid FIFO, and when the skid FIFO is empty it is the head entry in that cycle. A new entry goes straight into the skid FIFO, without a RAM write, when the RAM is empty and the skid FIFO and the read in flight leave room for it. The head entry hands its next four results in lane order to the candidate registers, and it leaves the skid FIFO once every slot has left it. The queue therefore delivers one entry per cycle while the judge takes one per cycle, whether or not new results arrive.

The two skid entries stay in fixed slots behind a head pointer. A word is written into a slot only in the cycle it arrives, and the head entry leaving moves only the pointer, so no skid data waits on the judgment. The number of results that the candidate registers take from the head entry is worked out for every count of judged results and picked by the judged results, and the change bit of every slot of the head entry is looked up while its lanes are ranked.

One result credit is one RAM entry. Each issue cycle of the carrier takes a credit, and the credit comes back when its return cycle writes nothing to the RAM (no corrected, current result, or an entry that bypassed the RAM), or when its entry is read out of the RAM. A flush empties the RAM and the skid FIFO and returns the credits of the dropped entries, and issue cycles still in flight return theirs as their results come back. The credits, the entries in the RAM and the issue cycles in flight always add up to ENTRIES, so no return cycle finds the RAM full.

Issue events come one cycle after the grant decision that saw credit_ok, so credit_ok is asserted while the credit register, less the issue event of this cycle, holds at least one credit for the decision of this cycle. From a grant to the credit_ok that sees its credit again takes 13 cycles when the return cycle bypasses the RAM or has nothing to queue (the issue event, RD_LAT, the engine, the result stage and the credit register), and 14 cycles through the RAM. ENTRIES = 24 covers that round trip and leaves a backlog of 10 entries in the RAM before a carrier granted in every cycle loses credit_ok.

For the leave cutoff of kb_sched, kb_supd counts the judging backlog of each carrier on result_backlog, the queue served at KB_JUDGE results and KB_FLIP_SHARE flips per cycle. A register takes the corrected current results n that enter the carrier's queue in a cycle and their flips f, and in the next cycle the backlog becomes max(backlog - 1, 0) + max(ceil(n / 4), ceil(f / 2)), saturated at 63 and cleared by a flush. The count is formed from the result stage alone, beside the queue, and waits for bank room are not in it (doc/interface.rst, Scan order).

The skid FIFO, the candidate registers, the release registers and the change bits are flops. The change bits are 3,072 bits per carrier at full size, below the 4,096 bits from which arrays go to macros, and every cycle sets up to 16 of them at arbitrary addresses and clears up to 16, which no macro port can serve. No other array of kb_supd exceeds 4,096 bits.

Judging
-------

The candidates are judged in the serial order (return cycle, then lane). Candidate i is judged when every earlier candidate of the cycle was judged, its lane is above the lane of candidate i - 1, and, if it would be applied, its writes fit the room of each bank and its flips fit the flip credit. Room and flip credit are counted against every earlier candidate of the cycle that would be applied. A judged result is applied when

* in the cycle before the judgment, its set was active with the generation of its issue and was not leaving,
* its change bit is clear, after every delta validated before it, including those of earlier candidates of this cycle,
* none of its bits was retired in the cycle before the judgment.

Otherwise it is discarded, and its release sets dirty while its set is still in the window.

The window state reaches the judgment through a register in ``kb_supd_judge``, which holds for every slot whether its set is in the window and not leaving, its generation, whether the block in it is retired whole, whether it is the guard block, and the generation of the block that owns its bits, together with NG. The judgment therefore sees the window of the cycle before it. This register keeps the window arithmetic and the port budget off the bank checks, and the guard covers the extra cycle (doc/interface.rst, Guard). The change bits and the flush act in the cycle of the judgment.

Releases
--------

Every carrier has its own judged release port in every lane, and kb_sched takes each of them into the bitmaps of that carrier and lane beside port 0. A judged result is written into the release register of its carrier and lane at the end of its judging cycle and is on the port in the next cycle, for one cycle. The judged candidates of a cycle lie in strictly increasing lanes, so a release register never holds two results, and judging never waits for a release. A judged result therefore leaves in the cycle after its judgment whatever the other carriers do. The other carriers still reach a carrier through the flip budget, which holds its head for at most two cycles (see Flip credit), and through the ranking of kb_sched, which decides its next issue in a lane.

judged_rel_dirty is set when the result was discarded while its set was active, with the generation of its issue, and not leaving in the cycle before the judgment. kb_sched sets dirty only for a slot that is still active in the release cycle, so a set that leaves between the judgment and the release takes the mark with it. A flush drops the release of the cycle in which the carrier sees the new epoch.

Change bits
-----------

Every codeword has a change bit in flops, 6 RPL bits per lane and carrier (192 at full size). The bit is set by every delta that an applied result sends to the codeword, in the cycle of judging. An issue of the codeword clears it, unless a delta for it is still in the apply stage or a write queue of kb_supd, because the issue read would miss that delta. A set wins over a clear in the same cycle, and a flush clears every bit. kb_syn deltas need no change bit, because they only reach the forming set, which is never issued.

Flip credit
-----------

Each carrier holds a flip credit of 0 to 4. At the end of every cycle, each carrier with a candidate to apply in that cycle accrues 2, and the rest of the budget of 8 goes in rotation among those carriers, first to the ones whose head was held by the flip credit in the cycle before and then to the others, up to 4 each. A result is applied only when its flips fit what is left of the credit. A head is held by the credit for at most two cycles whatever the other carriers do, so a 3-flip result is never starved. Over any N cycles the carriers apply at most 8 N + 16 flips, and one carrier at most 4 per cycle.

Apply stage and write queues
----------------------------

The cycle after judging, the apply stage holds the applied results of the carrier: up to four own deltas and up to four flip lanes, each with its toggle and its crossing. Each flip lane looks up h(j) and h(j') in ``kb_rom_h``. The own delta of a result is the XOR of the columns of its flip lanes, and it is sent as one write. At the end of the cycle every write enters the queue of its bank.

A bank queue holds at most 4 writes and offers its head to kb_wmem in every cycle. A write is judged only with room in its bank: the writes held in the queue and the apply stage, plus those of the cycle, must not exceed 4 or the credits left toward kb_wmem. Every held write therefore has its kb_wmem credit, and a queue never waits. The last write of a result applied in cycle t leaves at t + 5 at the latest, within S_LAT. A credit is taken when a write leaves and returned by kb_wmem. Counted from the judgment, a write holds bank room for five cycles when nothing delays it (the judging cycle, the apply stage, the queue, the kb_wmem queue and the credit register of kb_wmem). At one write per cycle five of the six credits of a bank are in use. The sixth absorbs one cycle in which kb_wmem gives the bank to a kb_syn delta, a retirement read or an arrival clear. After that the kb_wmem queue keeps one more entry, so each further such cycle leaves the next write without room and stops the judging of the carrier for a cycle. A bank therefore takes one kb_supd write in each cycle that kb_wmem leaves it free, and a carrier whose results all fall in one lane is judged at one per cycle less one cycle per kb_syn delta of that lane (about 0.967 per cycle while a block arrives at the nominal rate). The right-half flips of a result lie in its own row, so they all go to one flip bank, one toggle and one credit each. Results of one lane that each flip two bits of their row are judged at one per two cycles. A flush empties the apply stage and the queues of the carrier without taking credits. The room of a bank counts the writes of the apply stage also in a flush cycle, which judges nothing, so the flush stays off the bank checks.

Toggles carry ft_gen, the generation of the block that holds the bit: win_gen of the block slot, or win_gen - 1 when the block slot is the forming slot, taken from the window of the cycle before the judgment.

Testbench view
--------------

Every write of a result applied by the end of a cycle is in the apply stage, a queue of kb_supd or kb_wmem, so the RAMs and the queues of both units hold each applied result whole at every cycle. The top-level syndrome invariant reads the signals below through VPI (marked ``public_flat_rd`` in ``dv/tb/top/top.vlt``). Names are relative to ``kb_top.u_supd.g_carrier[c].u_carrier``. A delta entry is {delta, generation, address} with the address in the low ADDR_W bits, and a toggle entry is {generation, column, row} with the row in the low ROW_W bits.

=================================================  =========================  ==============================================================
name                                               width                      content
=================================================  =========================  ==============================================================
``g_lane[l].u_bank.u_queue.entry_valid_reg``       4                          occupied entries of the delta queue of lane bank l
``g_lane[l].u_bank.u_queue.entry_data_reg``        4 x (ADDR_W + GEN_W + 32)  delta entries
``g_flip[k].u_bank.u_queue.entry_valid_reg``       4                          occupied entries of the toggle queue of flip bank k
``g_flip[k].u_bank.u_queue.entry_data_reg``        4 x (GEN_W + 2 ROW_W)      toggle entries
``u_apply.own_valid_reg``                          4                          applied results in the apply stage
``u_apply.own_lane_reg``                           4 x LANE_W                 lane of each result
``u_apply.own_addr_reg``                           4 x ADDR_W                 bank address of each result
``u_apply.own_gen_reg``                            4 x GEN_W                  generation of each result
``u_apply.flip_valid_reg``                         4                          flip lanes in use
``u_apply.flip_owner_reg``                         4 x 2                      result of each flip lane
``u_apply.flip_pos_reg``                           4 x POS_W                  position j of the flip in its result's codeword
``u_apply.flip_bank_reg``                          4 x 5                      flip bank of the toggle
``u_apply.flip_row_reg``, ``flip_col_reg``         4 x ROW_W                  row and column of the toggle
``u_apply.flip_cross_reg``                         4                          the flip has a crossing delta
``u_apply.flip_cross_pos_reg``                     4 x POS_W                  position j' of the bit in the crossing codeword
``u_apply.flip_cross_lane_reg``                    4 x LANE_W                 lane of the crossing codeword
``u_apply.flip_cross_addr_reg``                    4 x ADDR_W                 bank address of the crossing codeword
``u_apply.flip_cross_gen_reg``                     4 x GEN_W                  generation of the crossing codeword
=================================================  =========================  ==============================================================

The delta of an apply stage entry is h(j) of every flip lane of the result for an own delta, and h(j') for a crossing. A delta applies to its entry when its generation is the slot's current one.

Checks
------

``kb_supd_chk`` is bound to every apply path. It recomputes the writes of each applied result from its positions and the window state of the cycle before the judgment, which it registers itself, with its own h(j), and follows each to its port. It asserts that every judged result is counted in or out of the window as that state gives, that every write offered to kb_wmem was sent by a result of the same carrier and leaves within S_LAT, that no write is lost, that the writes held per bank equal those validated and not yet offered, that no bank ever holds more writes than credits, that no flip lands on a retired bit or twice on one bit in a cycle, that every judged result leaves on its own port in the next cycle whatever the other carriers do and that nothing else leaves on it, that the flip credit is never overspent and holds a head for at most two cycles, that the result credits, the entries in the result RAM and the issue cycles in flight add up to ENTRIES, that no entry is written to a full RAM or read from an empty one, that a candidate held by the judgment waits for the lane order behind the candidate before it, for the flip credit or for the room of a bank of its carrier, counted against the earlier candidates of the cycle, and that the carrier loses credit_ok only when such a wait, a return cycle with more results than one cycle judges or its own flush has occurred since its result queue was last empty. ``kb_supd_top_chk`` asserts one decode in flight per codeword and one release per decode, over port 0 and the judged ports of every carrier. The cover points of the specification (cov_flip_credit_hold, cov_stale_discard, cov_cross_forming, cov_cross_out, cov_same_bit, cov_flush_in_flight, cov_multi_validate) sit in ``kb_supd_chk``.

Four more checkers hold the invariants that the proof of the apply path rests on, and they run in every Verilator build of the unit. ``kb_supd_carrier_chk`` asserts that the flip credit never passes FLIP_BANK, that the candidates are a prefix of the serial order and each flips exactly as many bits as it counts, that no bank holds more writes than its credit register or has more credits than SD_CREDITS or FT_CREDITS, that the take from the head entry equals the one computed from the count of judged results, that the skid entries and the read in flight never exceed two, that a word read or a bypassed entry is written only into a free skid slot, and that the change bit looked up for every valid head result is the one at its own address. ``kb_supd_judge_chk`` asserts that the judged results are a prefix of the valid candidates and judge_count counts them, that only judged results are applied, that every crossing belongs to a flip, and that the results applied in one judgment fit the room of every bank and the flip credit. ``kb_supd_apply_chk`` asserts that the flips of the applied results fit the flip lanes, that one cycle later the apply stage offers exactly as many toggles and deltas to each bank as the applied results sent there, and that it offers nothing in a flush cycle or in the cycle after a reset or a flush. ``kb_supd_wqueue_chk`` asserts for every write queue that a push never passes the free entries, that the valid entries run from the read pointer to the write pointer, and that the entry count follows the pushes and the head that leaves.

Formal
------

``make formal-supd`` proves at the proof size (two carriers, four lanes, 8 rows per set, 4 result queue entries) that kb_supd neither loses nor duplicates a flip or a syndrome delta, for every reachable state (``dv/formal/supd``). The proof is assume-guarantee. Every part of an apply path and the flip budget is proved alone, and a part assumes only properties of its inputs that the proof of the part driving them asserts. The properties of the whole apply path are then proved with every part replaced by what its own proof asserts. The carriers share only the flip budget and kb_supd passes the inputs of every carrier through unchanged, so the properties hold for every apply path of the unit. The column table is replaced by a stand-in, because the proofs count writes and never read a delta.

The properties of the whole apply path sit in ``kb_supd_proof_chk``, which is bound to the apply path in the proofs only:

=====================  ===================================================================================
assertion              property
=====================  ===================================================================================
a_one_for_one          every bank holds exactly the flips and deltas of the applied results that have not yet left on its port, one for one
a_within_depth         no bank holds more than KB_WRITE_DEPTH writes
a_flips_within_bank    the results applied in one cycle flip at most KB_FLIP_BANK bits
=====================  ===================================================================================

The harness of each bank proof asserts the credits of the bank toward kb_wmem: kb_wmem never holds more writes of the bank than its credits (a_credits_held), and every credit is either in the credit register of the bank or held by kb_wmem (a_credits_balanced).

========  ==========================================================  ============================================================================================================  ====================
task      part                                                        asserted                                                                                                      method
========  ==========================================================  ============================================================================================================  ====================
apply     kb_supd_apply                                               ``kb_supd_apply_chk`` without a_flips_fit                                                                     k-induction, depth 2
judge     kb_supd_judge                                               ``kb_supd_judge_chk``                                                                                         PDR
flip      kb_supd_flip at two carriers                                ``kb_supd_flip_chk``                                                                                          PDR
carrier   kb_supd_carrier with the judgment and the result RAM cut    ``kb_supd_candidate_chk``                                                                                     PDR
room      kb_supd_carrier with the judgment and the result RAM cut    a_flips_fit, a_flips_within_bank and a_bank_room_kept of every bank                                           k-induction, depth 2
lanebank  kb_supd_bank with 8 sources (a lane bank), any bank number  ``kb_supd_bank_chk`` without a_bank_room_kept, ``kb_supd_wqueue_chk``, a_credits_held and a_credits_balanced  PDR
flipbank  kb_supd_bank with 4 sources (a flip bank), any bank number  as lanebank                                                                                                   PDR
glue      kb_supd_carrier with the judgment and the result RAM cut    a_one_for_one and a_within_depth                                                                              k-induction, depth 2
backlog   kb_supd with the carrier slices and the flip budget cut     a_backlog_rule                                                                                                PDR
========  ==========================================================  ============================================================================================================  ====================

The backlog task checks result_backlog against the harness's own count by the rule of Scan order in doc/interface.rst (a_backlog_rule of ``kb_supd_backlog_part.sv``), from the engine results and the epochs at the ports. The carrier slices and the flip budget are black boxes with free outputs, except the flush of each slice, which is assumed to be its epoch compare (win_epoch against the epoch of the cycle before, 0 after reset), the one line of kb_supd_carrier that the count reads. ``kb_supd_backlog_chk`` asserts the same count in simulation, but the Yosys front end does not read its integer arrays, so the harness counts again in vectors.

The apply stage holds a result only when its flips fit the flip lanes, so a_flips_fit is the condition of the routing assertions of ``kb_supd_apply_chk`` in the apply task and is proved in the room task. In the carrier, room and glue tasks the outputs of the judgment (judged, applied, judge_count and, in room and glue, cross_exists) and the word read from the result RAM are cut free. The judgment and the word read are then constrained only by the assumptions below, and the proofs hold for any content of the RAM.

=====================================================================================================================================================================================  ===================  =================================================================================
assumption                                                                                                                                                                             assumed in           discharged by
=====================================================================================================================================================================================  ===================  =================================================================================
the judged results are a prefix of the valid candidates, judge_count counts them and every applied result is judged                                                                    carrier, room, glue  a_judged_prefix, a_judge_count and a_applied_judged (judge)
every crossing belongs to a flip, and the applied results fit the flip credit and the room of every bank                                                                               room, glue           a_crossing_flips, a_flips_credited, a_lane_room_kept and a_flip_room_kept (judge)
the flip credit never passes KB_FLIP_BANK                                                                                                                                              carrier, room, glue  a_flip_bank (flip)
the head results and the candidates are prefixes, and every candidate flips as many bits as it counts                                                                                  room, glue           a_head_prefix, a_cand_prefix and a_cand_flips_counted (carrier)
the apply stage holds and offers what the results applied in the cycle before sent to each bank, holds nothing after a reset or a flush, and offers a held write unless a flush comes  room, glue           ``kb_supd_apply_chk`` without a_flips_fit (apply)
the applied flips fit the flip lanes                                                                                                                                                   glue                 a_flips_fit (room)
the apply stage offers a held write unless a flush comes                                                                                                                               lanebank, flipbank   a_held_offered (apply)
the apply stage holds for a bank no more than the room the bank gave in the cycle before, and nothing after a reset or a flush                                                         lanebank, flipbank   a_bank_room_kept (room)
the bank counts and credits                                                                                                                                                            glue                 ``kb_supd_bank_chk`` (lanebank, flipbank)
kb_wmem returns a credit only for a write it holds or takes in the same cycle                                                                                                          lanebank, flipbank   no proof (see below)
=====================================================================================================================================================================================  ===================  =================================================================================

kb_wmem has no proof, so its credit return is assumed and not discharged by a proof. The same rule is asserted in simulation by ``kb_wmem_chk`` (a lane or flip bank whose credits, counted from the writes sent and the credits returned, would exceed SD_CREDITS or FT_CREDITS fails with "credit returned twice"), which runs in every build of ``make test-supd``.

The write queues store the data of a source only in a cycle in which its valid is high, and the probe for pending deltas reads only valid entries and pushed writes. a_valid_data_only and a_probe_valid_only of ``kb_supd_wqueue_chk`` and a_pending_valid_only of ``kb_supd_bank_chk`` assert this, and the lanebank and flipbank tasks prove it for every reachable state.

Every assertion of the parts is a concurrent assertion of a bound checker that runs in every Verilator build of the unit. ``kb_supd_proof_chk`` is written the same way but is read by the proofs only, and the bank harness counts the writes held by kb_wmem itself. In simulation, ``kb_supd_chk`` checks the same properties of the whole path against its own record of the validated writes: every bank holds exactly the writes validated and not yet offered, no bank holds more than KB_WRITE_DEPTH, and no bank has more writes out than credits. ``kb_supd_candidate_chk`` states a_candidates_prefix and a_flips_counted of ``kb_supd_carrier_chk`` in a form that the proofs can read, because Yosys does not elaborate the loops of ``kb_supd_carrier_chk``. A task that fails, times out (15 minutes, ``SUPD_FORMAL_TIMEOUT``) or ends undecided fails the target.

Each task runs on one core. ``make formal-supd`` took 182 s of CPU time (175 s user and 8 s system) and 3 minutes 7 seconds of wall time, with a load average near 11 on the machine's eight cores. The solver and Yosys processes of the tasks took apply 13 s, judge 25 s, flip 2 s, carrier 28 s, room 38 s, lanebank 11 s, flipbank 6 s, glue 48 s and backlog 4 s. The glue task runs on bitwuzla, which took about a quarter less CPU time than yices there.

The reach task of ``dv/formal/supd/supd.sby`` runs the glue configuration in cover mode (``sby -f dv/formal/supd/supd.sby reach``, outside ``make formal-supd``) and shows that its assumptions are not vacuous: under them carrier 0 holds a toggle in step 5 and has a full lane queue and a full flip queue in step 6, counted in cycles from the reset cycle.

``dv/formal/supd/reject.sh`` applies the deliberate test bug of ``dv/formal/supd/lost_toggle.reject`` to a copy of the tree and passes only when the flipbank task finds a counterexample. The bug keeps the entry of the last source of a push invalid while the write pointer moves past it, so a flip queue loses the toggle of the fourth flip lane. PDR found a counterexample in step 4 that fails a_bank_one_for_one, a_count_tracked and a_contiguous, in 6 s of wall time. The script runs outside ``make formal-supd``.

The move of the bank queues of kb_supd_carrier into ``kb_supd_bank`` was shown not to change the carrier by an equivalence check in Yosys outside make, which flattens the old and the new carrier, pairs their flip-flops by name and proves by SAT that equal states and inputs give equal outputs and next states, at the proof size (8 rows, four lanes, 4 result queue entries) and at 64 rows with 16 lanes and 4 entries.

