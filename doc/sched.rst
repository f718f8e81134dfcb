Scheduler and syndrome calculator
=================================

Scheduler (kb_sched)
--------------------

kb_sched is the one shared unit that decides, every cycle and for every lane, which codeword the lane's engine decodes. For each carrier and lane it keeps four bitmaps (dirty, in flight, held and nonzero), a scan pointer and a short queue of held candidates. A scan finds the next ready position ahead of time and holds it as a candidate, stamped with the epoch and set generation it was found under. The ranking of the carriers is formed one cycle ahead from registered slot counts and deficits. Each lane then grants the candidate at the head of the highest-ranked carrier's queue, provided its stamps still match the window and it is still ready. The syndrome is read from the carrier's kb_wmem and handed to the lane's kb_bch with the candidate's stamps. The unit also counts slots per interval and the nonzero codewords of each leaving set for kb_stat.

A lane can grant in every cycle, and one carrier can take a lane in every cycle, because the scan adds one candidate per cycle while the queue has room.

Parameters
~~~~~~~~~~

==========  ========================  ================================================================
name        default                   meaning
==========  ========================  ================================================================
CARRIERS    KB_CARRIERS (4)           carriers, at least 2
LANES       KB_LANES (16)             lanes and engines
ROWS        KB_ROWS (510)             block dimension
INTERVAL    KB_INTERVAL (975)         cycles per scheduling interval, at least 3
FLOOR       KB_FLOOR (2550)           floor per active carrier and interval
RD_LAT      2                         cycles from rd_valid to rd_data, as kb_wmem gives it
DEPTH       KB_SCHED_DEPTH (2)        held candidates per carrier and lane
BACKLOG_W   KB_BACKLOG_W (6)          width of result_backlog, whose largest value sets the largest cutoff
==========  ========================  ================================================================

The derived widths are parameters too and must be left at their defaults: CARRIER_W = ceil(log2(CARRIERS)), Q_W = ceil(log2(ceil(ROWS / LANES))), ADDR_W = SLOT_W + Q_W, SIDE_W = CARRIER_W + EPOCH_W + GEN_W + ADDR_W, COUNT_W = ceil(log2(LANES INTERVAL + 1)), USED_W = ceil(log2(LANES + 1)) and NONZERO_W = ceil(log2(ROWS + 1)). The lane bank holds RPL = 2^Q_W positions per slot, the same address map as kb_wmem. A legal setting keeps FLOOR <= LANES floor(INTERVAL / CARRIERS) (3,888 at full size, 48 at the proof size). The leave cutoff is built only when 4 (CUT + 2^BACKLOG_W - 1) < ROWS, with CUT = RD_LAT + 16 (18), so that the largest cutoff (81 rows) stays below a quarter of a block: at 510 and 354 rows, but not at 126 rows, at the middle size (64) or at the proof size (8). At a size without it, a grant of the oldest set made fewer than 14 cycles before the leave, plus the judging cycles of the results ahead of it, is a lost slot, which still counts toward the floor and toward interval_slots.

Ready codewords
~~~~~~~~~~~~~~~

Position p of a carrier and lane is the bank address {s, q}, so p = RPL s + q, and positions run from 0 to 6 RPL - 1. At full size this is the numbering of the specification (p = 32 s + q, 192 positions). A position exists when its row LANES q + lane is below ROWS. Position p is ready when it exists, its slot is active and not closed (Leave cutoff), it is not in flight, and it is dirty or the carrier has SKIP_OFF set.

A slot is active when its bit of win_active is set, except that the slot of win_oldest stops being active in the cycle of a leaving strobe. kb_wmem raises win_leave at every activation, so the oldest set leaves only when win_leave comes while five slots are active. At the end of that cycle the leaving slot's dirty and nonzero bits are cleared. kb_wmem raises win_leave_next in the cycle before every win_leave, and only a flush in the cycle of the strobe cancels a strobe so announced. A notice is win_leave_next while five slots are active and the carrier is not flushed. At the end of a notice cycle the held bits of the oldest slot are cleared and its held candidates leave the queue (Grant), so no candidate of the leaving slot is held in the strobe cycle.

The bitmaps change at the end of each cycle as follows.

========================================  =====================  ==========  ==========  ==============
event in the cycle                        dirty                  in flight   held        nonzero
========================================  =====================  ==========  ==========  ==============
scan takes p as a candidate               unchanged              unchanged   set         unchanged
grant of the candidate p                  clear                  set         clear       unchanged
drop of the candidate p                   unchanged              unchanged   clear       unchanged
wr_valid for p, wr_nonzero high           set                    unchanged   unchanged   set
wr_valid for p, wr_nonzero low            clear                  unchanged   unchanged   clear
release of p                              unchanged              clear       unchanged   unchanged
release of p marked dirty, slot active    set                    clear       unchanged   unchanged
notice or closing, p in the oldest slot   unchanged              unchanged   clear       unchanged
leaving strobe, p in the leaving slot     clear                  unchanged   unchanged   clear
flush of the carrier                      clear                  clear       clear       clear
========================================  =====================  ==========  ==========  ==============

A set of a dirty bit beats a clear of it in the same cycle. A leaving slot or a flush beats every other event on the dirty and nonzero bits, because any report or release for the leaving slot in the strobe cycle belongs to the old generation. A release marked dirty for a slot that is not active does not set dirty, because its set has left the window. In-flight bits of a leaving set are kept until their releases arrive. A flush also empties the candidate queues and returns the scan pointers to 0. Write reports of the old epoch can still arrive in the two cycles after a flush. They mark codewords of slots that are not active, and kb_syn writes every row of a forming set, which rewrites those bits before the set becomes active.

Scan
~~~~

A position is open in cycle t when it exists, is neither in flight nor held, is dirty or had SKIP_OFF set in cycle t - 1, its slot was active in cycle t - 1 (after the leaving strobe of t - 1), its carrier was not flushed in cycle t - 1, and its slot is not the oldest slot of a notice or a leaving strobe in cycle t. kb_wmem clears the window only at the end of a flush cycle, so kb_sched leaves the window of that cycle out of its registered copy. A position taken from it would carry the old epoch and stay at the head while the carrier is not ranked. The window of the previous cycle is used so that the notice and the leaving strobe are the only inputs of the cycle that reach the scan logic, and they reach it only as late selects (below).

The scan has two stages, so that no search runs across all 6 RPL positions in one cycle. In cycle t the search stage looks at the positions that are open in t, less the one taken in t. For every slot it registers the first of them at or after the pointer of cycle t + 1 (the pointer after the take of cycle t), and the first of them in the slot. In cycle t + 1, when the queue holds fewer than DEPTH candidates at the start of the cycle, the take stage picks the lowest slot with a position at or after the pointer, or else the lowest slot with any position, appends that position to the queue and moves the pointer to the position after it. Together the stages take the first position at or after the pointer, wrapping from 6 RPL - 1 to 0, among the positions that were open in the previous cycle and were not taken in it. In a notice cycle the take skips the oldest slot, and it takes when fewer than DEPTH candidates outside that slot are held at the start of the cycle, so a queue emptied by the removal is refilled in the same cycle. The takes of the strobe cycle and of the cycle after it skip that slot as well, because its positions were not open in the notice cycle or in the strobe cycle. The candidate is stamped with win_epoch and the win_gen of its slot of cycle t - 1, the window under which it was open.

A position taken in cycle t + 1 is held from cycle t + 2. Between the search and the take the only position that can become held is the one taken in cycle t, which the search leaves out, and a position can enter flight only from the queue, so no codeword is queued twice and none is queued while in flight. Positions that become open in cycle t + 1, by a release, a write report or a dropped candidate, are found by the search of t + 1 and taken from t + 2. Reset and flush clear the search registers, so nothing is taken in the first cycle after either.

The notice and the strobe come late in the cycle. win_leave_next is formed in kb_wmem from the last-row flag, slot and generation of the kb_syn delta, and win_leave from the delta pipelines of the sixteen lane banks. In the take both only select among results formed from registers, and neither reaches the head check or the grant. win_leave still reaches the refill registers of kb_sched_arb in the same cycle, through the ready flags, the work of each lane, the eligible carriers and the refill shift, as before the notice. ``make syn-sched`` times kb_sched alone with the input budget of syn/constraints.sdc on win_leave_next, and the part of the path in kb_wmem is timed only when kb_wmem is synthesized (``make synth``). No run times the whole path from the kb_syn registers to the queue registers. The take stage forms two takes, the usual one and the one of a notice cycle, which masks the slot of a registered copy of win_oldest and counts the room over the candidates outside that slot. kb_wmem moves win_oldest only after a leave or a flush, so the copy names the oldest slot in every notice and strobe cycle (a_oldest_steady). The search stage runs once for each outcome of the take (no take, the usual take, the take of a notice cycle), with the first open row of every slot shared and a row search of its own only for the slot of the next pointer and the slot taken from. The notice and the room then select one outcome at the search registers, and the registers of the oldest slot are cleared there at a notice and at a strobe.

Leave cutoff
~~~~~~~~~~~~

A corrected result is judged by kb_supd 14 cycles after its grant when the carrier's result queue is empty, later when results are queued ahead of it, and it is discarded when its set has left by then. kb_sched therefore closes the oldest set of a carrier before its leave, by the rule of Scan order in doc/interface.rst. For every carrier it keeps three registers:

============  ==================================================================================================
register      content
============  ==================================================================================================
rows_reg      N, syn_row + 1 of the latest kb_syn delta (syn_valid), cleared at reset, at win_leave and at a flush
closing_reg   set at the end of a cycle in which five slots are active and ROWS - N < CUT + W, kept until the end of a cycle with win_leave or a flush, which clear it
closed_reg    closing_reg one cycle later, cleared at win_leave and at a flush
============  ==================================================================================================

W is result_backlog of kb_supd, the judging cycles owed to the carrier's queued results, saturating at 2^BACKLOG_W - 1 = 63. CUT = RD_LAT + 16 is the trip to the judgment through an empty queue (2 + RD_LAT + 7 + 3), 2 because closing_reg acts from the cycle after the decision and a grant of that cycle is still possible, and 2 for the results ahead in the grant's own return cycle and the two cycles by which W follows a push. A grant of the oldest set in cycle g thus comes at least 16 + W(g - 2) cycles before the leave, because kb_syn presents at most one delta per cycle and the leave follows the delta of the last row by one cycle.

The lanes of a closing carrier take closing_reg as a notice. Their depart input is the OR of the notice and closing_reg, so in every closing cycle the held candidates of the oldest slot leave the queue, the take skips that slot and counts the room over the other candidates, and the search registers of the slot are cleared, by the logic of the notice and with no logic of its own. closed_reg removes the oldest slot (the registered oldest_reg) from the ready mask, and so from the work flags of kb_sched_arb. The head check and the grant take neither register, because no candidate of the oldest slot is held in a closed cycle (a_closed_not_held). Both registers are formed from registers (rows_reg, result_backlog, win_active) through one adder and one compare against the constant ROWS - CUT, and win_leave and flush only reset them. The OR adds one gate to the path of the notice into the take. kb_wmem moves win_oldest only after a leave or a flush, which end closing, so oldest_reg names the oldest slot in every closing and closed cycle (a_oldest_steady).

At sizes where 4 (CUT + 63) >= ROWS the registers are not built, syn_valid, syn_row and result_backlog are unused, and the scheduler behaves as it did without the cutoff.

Grant
~~~~~

The head of a queue is checked in every cycle against the window of that cycle. It passes when:

* its epoch stamp equals win_epoch and its generation stamp equals the win_gen of its slot;
* its slot is active in this cycle (no candidate of a leaving slot is held in its strobe cycle, so the design checks the slot against win_active and the strobe stays off the check, a_leave_not_held);
* it is dirty or SKIP_OFF is set in this cycle.

A carrier is ranked in a cycle when rx_enable, rx_lock and credit_ok are high and flush is low. Each lane grants the head of the highest-ranked carrier whose head passes the check. The head of every other ranked carrier that fails the check is dropped in that cycle and leaves the queue, and its position becomes open again from the next cycle. A carrier that is not ranked keeps its queues unchanged, except at a leaving strobe.

At the end of a notice cycle every held candidate of the oldest slot leaves the queue, whether or not its carrier is ranked, beside the head that is granted or dropped in that cycle. The candidates that stay keep their order, and the position taken in the cycle goes behind them. The oldest set is still active in the notice cycle, so its head is checked and can be granted there, and its held candidates still count for the floor and deficit groups. In the strobe cycle every head lies outside the leaving slot. No candidate outlives its set, so a candidate held while its carrier has no credit never reaches an engine after its set has left. Write reports, releases and leaving strobes of cycle t change the bitmaps at the end of t and never change the grants of t.

Ranking
~~~~~~~

The rotation and one deficit order per lane are formed as pairwise orders in cycle t - 1 from registers and inputs of t - 1 and used in cycle t. The rotation starts with carrier 0 after reset and moves on by one carrier every cycle. In the deficit order of lane l, carriers with a nonzero weight come before carriers with weight 0, then the larger key comes first, and a tie goes to the lower carrier number. The key of carrier c in lane l is its lane deficit at the start of t - 1 plus its lane refill register, which holds M_l W_c formed in t - 2.

Each carrier has a floor-remaining register R, which is FLOOR after reset. In cycle t carrier c is in the floor group of lane l (floor_lane) when its queue in lane l holds a candidate and fewer than R of its queues in lanes 0 to l - 1 hold one. Only the registered queue valid bits are counted, so the prefix count does not wait for the head check. Outside the floor group, c is in the deficit group of lane l (deficit_lane) when its weight is nonzero, its queue in lane l holds a candidate, and its lane deficit plus the refill of the lane in this cycle is positive. In lane l the carriers in the floor group come first, in the rotation, then the carriers in the deficit group, in the deficit order of the lane, then the others, in the same order. A grant in a floor lane is a floor grant and every other grant is a spare slot. R decreases at the end of cycle t by the floor grants of cycle t, so it never goes below zero and a carrier never receives more than FLOOR floor grants in an interval. Slots are counted in the interval of their read, one cycle after the grant, so R is set to FLOOR at the end of the second-last cycle of an interval, for the grants of its last cycle. Every active carrier therefore starts an interval in the floor group.

Lane deficits
~~~~~~~~~~~~~

Every carrier keeps a signed deficit D for each lane, in units of 1/COST of a slot, with COST the smallest power of two at or above 255 CARRIERS (1,024 at four carriers, 512 at two) and DEFICIT_W = ceil(log2(255 CARRIERS COST + 1)) + 1 bits (21 at four carriers). The key adds a refill of up to 255 COST to a deficit of up to 255 CARRIERS COST, so it is formed in DEFICIT_W + 1 bits. A spare slot costs COST and is charged in the cycle of its grant. Within a lane the charge is one bit, so the datapath forms the charged and the uncharged sum from registers and the grant only picks one, and the deficit at the start of t + 1 includes every spare slot of t. The deficit group therefore never lets a carrier take a slot of a lane that its deficit has already spent.

A carrier is backlogged in lane l when it is ranked and holds a ready codeword there (the lane's work flag), and eligible in lane l when it is backlogged there and has R = 0. Both are registered per carrier and lane. In cycle t - 1 each lane forms M_l, the smallest power of two for which M_l times the weight sum of the carriers eligible in the lane reaches COST (1 when that sum is 0). M_l is picked by the lane's eligible pattern from a shift formed for every pattern from the weights alone, so the late work flags only select. The refill register of carrier c and lane l takes M_l W_c, and CARRIERS M_l W_c and (CARRIERS - 1) M_l W_c are registered beside it. The weight sum is at most 255 CARRIERS, so one refill of the eligible carriers of a lane is worth one to two slots.

In cycle t a refill is due in lane l when at least one carrier was eligible there in t - 1 and every carrier eligible there then has D <= 0 at the start of t. Every carrier backlogged in the lane in t - 1 then adds M_l W_c, cut so that the refill raises D to at most CARRIERS M_l W_c and never lowers it: it adds min(M_l W_c, max(0, CARRIERS M_l W_c - D)). The refill counts for the deficit group in the cycle in which it is due. A carrier with D <= 0 takes the whole refill, because the cap is at least one refill, so the deficit group needs only the test D > -M_l W_c beside D > 0. The datapath forms D + M_l W_c, CARRIERS M_l W_c and D, each with and without the charge of COST, beside the two comparisons of D against the cap registers, and the grant picks one of the two sums so chosen. The result is raised to -2 COST if it is lower. A carrier that is not ranked in cycle t keeps its lane deficits instead, because a cycle without credit must neither pay its debt nor drop its credit. The lane deficit is then cleared to zero when the carrier is ranked and has no work in the lane in cycle t, and in every lane when the carrier is inactive, when its weight is 0 and when its weight differs from the cycle before (a register of the previous weights). In the second-last cycle of an interval a positive lane deficit is cleared to zero in every lane when R differs from the floor grants of the cycle, which is the carrier ending the interval short of its floor. The floor grants never exceed R, so an equality compare stands in for the subtraction.

The clear of a lane without work is the rule of deficit round robin for an empty queue. A carrier that takes the spare slots of lanes in which a heavier carrier has no work is charged for them in those lanes only, against the carriers that have work there, so the debt does not follow it into lanes where the heavier carrier has work. A lane deficit is never below -2 slots (32 slots over the lanes at full size), and an eligible carrier holds at most one refill, less than two slots, after a refill that is due. A carrier in the floor group can bank up to CARRIERS refills in a lane, which is CARRIERS LANES W_c slots over the lanes (16,320 at weight 255) when a carrier of weight 1 alone is eligible. The clear at the end of an interval that it ends short of its floor drops that bank, so only the refills banked in the interval in which a carrier reaches its floor are spent ahead of the others. An unranked carrier neither blocks nor receives a refill, so a carrier without credit cannot stall the spare slots of the others. A carrier of weight 0 comes after every weighted carrier in the deficit order and is never in the deficit group, so it takes a spare slot only in a lane where no weighted carrier has a head that passes the check.

Eligible carriers alone decide when a refill is due and set M_l. A carrier in the floor group takes no spare slot in most cycles and could hold a positive deficit indefinitely, and with its weight in M_l a carrier of weight 255 below its floor would shrink the refill of the eligible carriers beside it to a small part of a slot, so the refill would fall due in every cycle while every deficit of the lane fell by most of a slot. Carriers in the floor group still take every refill, at the same M_l, because the carriers leave the floor group some cycles apart in an interval, and a refill that the first of them took alone would otherwise give it up to two slots of the lane ahead of the others in every interval. The cap is in refills for the same reason: a cap of a fixed number of slots would cut the refill of a heavy carrier in the floor group and not that of a light carrier beside it.

Floor
~~~~~

An active carrier with ready work gets FLOOR slots in every interval. Ready work means here that in every cycle of the interval every lane holds a candidate of the carrier that passes the check. Ready codewords alone do not quite give that. A lane that keeps more than DEPTH ready codewords of a carrier outside its oldest slot holds a checked head of it in every cycle, the strobe cycle of a leave included, because the scan adds one candidate per cycle and the candidates of a leaving slot are gone one cycle before the strobe. Scan order in doc/interface.rst gives the exact condition, and a_checked_head checks it. The only condition that may hold such a carrier below its floor is credit: kb_supd withholds credit_ok when the carrier's own flips exceed its share of the flip budget, and the carrier then throttles only itself. Flushes, leaving sets, write traffic, weights and the behaviour of the other carriers never do. A carrier in the floor group is first in the rotation at least once in every CARRIERS cycles, and then takes every lane in which it holds a candidate, up to its remaining floor, so it reaches FLOOR within an interval whenever FLOOR <= LANES floor(INTERVAL / CARRIERS).

Slot counts and the interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interval counter starts at reset and counts read cycles. The first interval begins in the first cycle after reset, and interval_start is high in the first cycle of every later interval. In that cycle interval_slots holds each carrier's count of the reads of the interval that has just ended (grants of the cycles from one before its start to two before its end), and interval_active is high for a carrier that was active in every cycle of it (kb_stat takes SLOTS_MIN over those intervals). slots_used gives the slots of each carrier two cycles after they were granted, one cycle after the reads.

Timing
~~~~~~

=========================  ==========================================================================
cycle                      what happens for a grant in cycle t
=========================  ==========================================================================
t - 1                      ranking formed; the candidate was taken by the scan in t - 1 or earlier
t                          head check and grant from the queues, the ranking and the carrier inputs of t
t + 1                      rd_valid and rd_addr to kb_wmem, iss_valid, iss_carrier and iss_addr to kb_supd
t + 1 + RD_LAT             rd_data is taken, and the position limit is judged against win_retire_slot and win_retire_ng of this cycle
t + 2                      slots_used
t + 2 + RD_LAT             eng_valid, eng_syndrome, eng_limit and eng_side (t + 4 at RD_LAT 2)
=========================  ==========================================================================

A leaving strobe in cycle t gives the nonzero count of the leaving set on leave_nonzero in cycle t + 3, and leave_nonzero is zero in every other cycle. The count is taken from the nonzero bits at the start of cycle t. The first three sets that leave after reset or a flush are sets 1, 2 and 3, which hold a priming block, and their count is not given.

credit_ok of cycle t gates the grants of t, whose issue events reach kb_supd in t + 1, so kb_supd keeps one credit for the grant decision of the current cycle (doc/supd.rst).

Engine sideband
~~~~~~~~~~~~~~~

eng_side packs {carrier, epoch, slot, generation, q}, with the fields below from the least significant bit. The epoch and generation are the stamps of the granted candidate, which equal win_epoch and win_gen in the grant cycle. The position limit goes separately on eng_limit and follows from win_retire_slot (the block slot b of the retiring block) and NG = win_retire_ng of the cycle in which the syndrome returns:

* 2 ROWS - NG for a codeword in syndrome slot b + 1 (modulo 6), whose left half is the guard block;
* 0 for a codeword in syndrome slot b whose row LANES q + lane is below NG, and ROWS for the other codewords of slot b, whose right half is the guard block;
* 2 ROWS for every other codeword.

===========  ==================================  ===========  ==============
field        bits                                 width        full size
===========  ==================================  ===========  ==============
q            Q_W - 1 : 0                          Q_W          4:0
generation   Q_W + GEN_W - 1 : Q_W                GEN_W        8:5
slot         Q_W + GEN_W + 2 : Q_W + GEN_W        SLOT_W       11:9
epoch        Q_W + GEN_W + 6 : Q_W + GEN_W + 3    EPOCH_W      15:12
carrier      SIDE_W - 1 : SIDE_W - CARRIER_W      CARRIER_W    17:16
===========  ==================================  ===========  ==============

Ports
~~~~~

Per-carrier vectors hold carrier c in slice c. Vectors per carrier and lane hold carrier c, lane l in slice c LANES + l. Port 0 of the releases carries results without a correction, one per lane with the carrier in rel_carrier. Port 1 carries judged results, and every carrier has its own port 1 in every lane (``judged_rel_*``, carrier c, lane l in slice c LANES + l).

==================  =====  ==========================  ==============================================================
port                dir    width                       description
==================  =====  ==========================  ==============================================================
clk                 in     1                           clock
rst_n               in     1                           synchronous reset, active low
flush               in     CARRIERS                    flush of the carrier's receive side
rx_enable           in     CARRIERS                    applied RX_CFG.ENABLE
rx_lock             in     CARRIERS                    receiver in LOCK
skip_off            in     CARRIERS                    applied RX_CFG.SKIP_OFF
weight              in     CARRIERS x WEIGHT_W         applied WEIGHT
credit_ok           in     CARRIERS                    kb_supd holds enough free result entries
win_epoch           in     CARRIERS x EPOCH_W          window state of each kb_wmem
win_gen             in     CARRIERS x 6 x GEN_W
win_active          in     CARRIERS x 6
win_oldest          in     CARRIERS x SLOT_W
win_retire_slot     in     CARRIERS x SLOT_W
win_retire_ng       in     CARRIERS x (ROW_W + 1)
win_leave           in     CARRIERS
win_leave_next      in     CARRIERS                    win_leave follows in the next cycle unless a flush comes then
syn_valid           in     CARRIERS                    kb_syn delta of a row of the forming block
syn_row             in     CARRIERS x ROW_W            its row
result_backlog      in     CARRIERS x BACKLOG_W        judging backlog of the carrier in kb_supd
wr_valid            in     CARRIERS x LANES            syndrome write report of kb_wmem
wr_addr             in     CARRIERS x LANES x ADDR_W
wr_nonzero          in     CARRIERS x LANES
rel_valid           in     LANES                       release of an in-flight codeword on port 0
rel_carrier         in     LANES x CARRIER_W
rel_addr            in     LANES x ADDR_W
rel_dirty           in     LANES                       the release also sets dirty
judged_rel_valid    in     CARRIERS x LANES            release of an in-flight codeword on port 1
judged_rel_addr     in     CARRIERS x LANES x ADDR_W
judged_rel_dirty    in     CARRIERS x LANES            the release also sets dirty
rd_valid            out    CARRIERS x LANES            syndrome read of the issued codeword
rd_addr             out    CARRIERS x LANES x ADDR_W
rd_data             in     CARRIERS x LANES x SYN_W    syndrome, RD_LAT cycles after rd_valid
eng_valid           out    LANES                       request to the lane's kb_bch (s_valid)
eng_syndrome        out    LANES x SYN_W               s_syndrome
eng_limit           out    LANES x POS_W               s_limit
eng_side            out    LANES x SIDE_W              s_side
iss_valid           out    LANES                       issue event to kb_supd, with rd_valid
iss_carrier         out    LANES x CARRIER_W
iss_addr            out    LANES x ADDR_W
interval_start      out    1                           first cycle of an interval after the first
interval_slots      out    CARRIERS x COUNT_W          slots of the interval just ended
interval_active     out    CARRIERS                    the carrier was active for all of it
slots_used          out    CARRIERS x USED_W           slots of the carrier per cycle
leave_nonzero       out    CARRIERS x NONZERO_W        nonzero codewords of a leaving set
==================  =====  ==========================  ==============================================================

Structure
~~~~~~~~~

kb_sched_lane holds the bitmaps, the pointer and the candidate queue of one carrier and lane. Its search stage finds the first open row of each slot, and for each outcome of the take the first open row at or after the next pointer, with parallel-prefix ORs over RPL positions, and registers the outcome that the notice and the room select. The take stage picks among the six slots, once as usual and once with the oldest slot masked, and it checks the queue head against the window. The queue is compacted for a notice with and without the pop of the head, and the pop selects last. kb_sched_arb forms the rotation and the deficit order (registered pairwise orders of the carriers) one cycle ahead, works out the floor lanes and the deficit lanes from the remaining floor, the deficit and prefix counts of the queue valid bits, grants per lane from the checked heads, and keeps the interval counter, the slot counts and the deficits, updated from the registered grants of the previous cycle, and the remaining floor, updated from the grants of the same cycle. kb_sched registers the window state for the scan and the stamps, keeps the rows of each forming block and the closing of its oldest set, registers the reads, carries the sideband for RD_LAT cycles, picks the returned syndrome of the issuing carrier and counts the nonzero bits of a leaving set in two pipelined adder stages.

Checker
~~~~~~~

kb_sched_chk is bound to kb_sched and kb_sched_lane_chk to every kb_sched_lane, and both live in ``kb_sched_chk.sv``. kb_sched_arb_chk (``kb_sched_arb_chk.sv``) is bound to kb_sched_arb and checks the refill rule against its own refill size and deficits. The checkers keep their own record of dirty, in-flight and held codewords, built from the ports and the grant, drop, scan, notice and leave events.

============================  ===================================================================
assertion                     property
============================  ===================================================================
a_one_issue_per_lane          at most one carrier reads in a lane per cycle
a_issue_event(_fields)        the issue event matches the read
a_single_in_flight            a read never targets a codeword that is in flight, by the checker's own record of reads, releases and flushes
a_uncredited_never_issued     a grant goes only to an active, credited carrier that is not flushing
a_grant_current               a grant names an active slot, the current generation of that slot and the current epoch
a_grant_checked               a grant takes a head that passes the check
a_drop_not_grant              a head is never granted and dropped in one cycle
a_floor_first                 a grant outside the floor group of its lane never passes over a ranked carrier in the floor group of the lane with a checked head
a_floor_exact                 the floor grants of a carrier in an interval, counted by the checker, never exceed FLOOR
a_weight_zero_last            a spare slot goes to a carrier of weight 0 only when no ranked carrier with a nonzero weight has a checked head in the lane
a_work_conserving             a lane with a checked head of a ranked carrier grants
a_read_after_grant            rd_valid follows the grant by one cycle
a_read_of_candidate           rd_addr is the address of the granted head
a_interval_aligned            the checker's own interval ends with interval_start
a_leave_noticed               a leave of a carrier follows its notice in the cycle before
a_notice_leaves               a notice of a carrier is followed by its leave, unless the carrier is flushed then
a_floor_met                   a carrier ranked with a checked head in every lane in every cycle of an interval gets at least FLOOR slots in it
a_floor_excused               a carrier active, not flushed and with a checked head in every lane in every cycle of an interval gets at least FLOOR slots in it, less LANES for each of those cycles without credit
a_ready_matches               the lane's ready flag equals the checker's own model of the bitmaps, less the oldest slot while it is closed
a_taken_was_open              the scan takes only a position that was open in the previous cycle and not taken then, outside the oldest slot of a notice now, and never one that is held or in flight
a_push_needs_room             the scan adds a candidate only to a queue with room, counted over the candidates outside the oldest slot of a notice now
a_scan_order                  no position that the take may choose from lies between the pointer and the position taken
a_scan_not_idle               the scan takes a position whenever the take may choose from one and the queue has room
a_take_not_leaving            no take comes from the oldest slot of a notice in the cycle of the take or in the cycle before, nor from a slot that left in the cycle before
a_depart_removes              no held candidate of the oldest slot of a notice in the cycle before is in the queue
a_leave_not_held              no candidate of the leaving slot is held in a strobe cycle
a_oldest_steady               the registered oldest slot names win_oldest in every notice, closing, closed and strobe cycle
a_closed_not_held             no candidate of the oldest slot is held while the set is closed
a_cutoff_rule                 closing_reg and closed_reg follow the checker's own count of the rows of the forming block and the rule of Scan order, and stay low where the cutoff is not built
a_cutoff_no_grant             no grant names the oldest slot of a closed carrier
a_cutoff_lead                 a leave that follows a whole block comes at least CUT - 2 + W(g - 2) cycles after every grant g of its set
a_checked_head                a lane holds a checked head in cycle t when SKIP_OFF was set and no flush came in cycles t - 3 to t, and at t - 2 more than DEPTH positions outside the oldest slot were not in flight and active in t - 3 and t - 2 (at least four cycles after reset)
a_pointer_moves_past          the pointer moves to the position after the one taken
a_head_held                   the head is held and not in flight in the checker's model
a_granted_was_ready           a granted head is ready in the checker's model
a_set_beats_clear             a set and a clear of one dirty bit in the same cycle leave it set
a_refill_scale                the refill register holds M W_c, with M formed from the weights of the carriers eligible in the cycle before (kb_sched_arb_chk)
a_refill_cap                  no refill raises a deficit above CARRIERS M W_c (kb_sched_arb_chk)
a_deficit_next                every deficit follows the checker's own refill, cap, spare charge and saturation (kb_sched_arb_chk)
a_deficit_lanes               a carrier is in the deficit group in at most as many lanes as its positive deficit, and never with weight 0 (kb_sched_arb_chk)
a_deficit_lane_held           a deficit lane holds a candidate and is not a floor lane (kb_sched_arb_chk)
a_deficit_weight_zero         a carrier of weight 0 in the cycle before has a deficit of zero (kb_sched_arb_chk)
a_deficit_short_floor         no positive deficit follows the second-last cycle of an interval that a carrier ended short of its floor (kb_sched_arb_chk)
============================  ===================================================================

kb_sched_arb_chk (``kb_sched_arb_chk.sv``) is bound to kb_sched_arb and holds the invariants of the interval accounting that the floor proof needs. Each is a clocked assertion of one expression, so that SymbiYosys reads the same file.

============================  ===================================================================
assertion                     property
============================  ===================================================================
a_cycle_range                 the interval counter stays below INTERVAL
a_rotate_one_hot              the rotation start is one-hot
a_settled                     in the first cycle after reset the counter is 0 and the rotation starts at carrier 0
a_interval_start              interval_start is high exactly in cycle 0 of every interval but the first
a_rotation_formed             the pairwise rotation order is the one formed from the rotation start of the previous cycle
a_rotate_phase                when INTERVAL is a multiple of CARRIERS, the rotation starts at carrier (cycle mod CARRIERS)
a_remaining_range             the floor left of a carrier never exceeds FLOOR
a_floor_grants_left           the floor grants of a cycle never exceed the floor left
a_count_range                 the slot count of a carrier is at most LANES times the cycle of the interval
a_floor_counted               outside the last cycle of an interval, the slot count, the grants of the issue register and the floor left add up to at least FLOOR
============================  ===================================================================

==========================  ====================================================================
cover point                 event
==========================  ====================================================================
cov_floor_grant             a slot granted in the floor group of the lane
cov_spare_grant             a slot granted outside the floor group of the lane, by deficit
cov_unranked_credit         an active carrier with ready work left unranked for lack of credit
cov_candidate_dropped       a head dropped at a ranked cycle because its epoch or generation changed
cov_leave_removes_queued    a notice while a candidate of the oldest slot is queued behind the head (kb_sched_lane_chk)
cov_refill_capped           a refill cut by the cap of CARRIERS refills (kb_sched_arb_chk)
cov_deficit_grant           a slot granted in the deficit group of the lane (kb_sched_arb_chk)
cov_deficit_clipped         a positive deficit cleared at the end of an interval ended short of the floor (kb_sched_arb_chk)
cov_weight_restart          a nonzero deficit cleared by a new nonzero weight (kb_sched_arb_chk)
==========================  ====================================================================

The tests reached cov_candidate_dropped through a head whose set had left, and the removal of a leaving slot's candidates takes that way away (on the design that removed them at the strobe, ``make COVERAGE=1 test-sched`` hit it 0 times at all three sizes and cov_leave_removes_queued 3,095 times, and on the removal one cycle ahead the coverage build of test-sched-proof, the proof size alone run with the arguments of that target, hit them 0 and 216 times, while the middle and full sizes were not measured again). A candidate taken with the stamps of a flush cycle was a second way, which the flush mask of the scan closes (design review finding 57). Whether any other way reaches it was not worked out, so it stays in the checker but is not one of the cover points that ``make coverage`` requires.

Formal
~~~~~~

``make formal-sched`` proves the floor with SymbiYosys at the proof size (2 carriers, 4 lanes, ROWS 8, interval 24, floor 40, the KB_PROOF_* values of ``kb_defs.vh``). The harness ``dv/formal/sched/kb_sched_floor.sv`` starts from an arbitrary state, holds reset for one cycle and leaves every input of the unit free except for these assumptions on the tested carrier:

* it is enabled and locked, it is never flushed, and it has SKIP_OFF set;
* its window is full as kb_wmem shows it, with five active slots, the forming slot and the oldest slot just after the forming one, and its epoch never changes;
* at the start of every cycle after reset each of its lanes holds at least three ready codewords (Ready codewords), which is the readiness that the floor rule of doc/interface.rst (Decode and update) owes the floor to.

Its credit, write reports and releases on both ports are free, and so is every input of the other carrier. The kb_syn deltas and the judging backlog (syn_valid, syn_row and result_backlog) of both carriers are free as well, which admits every sequence that kb_syn and kb_supd can give. The proof size has no leave cutoff (4 (18 + 63) >= 8, Leave cutoff), so kb_sched leaves these inputs unused and no carrier is ever closing there, which a_cutoff_absent asserts. The checked heads of the tested carrier are not assumed. They are derived from its bitmaps, the scan, the candidate queue and the releases (the lane lemmas below).

The proof asserts at every interval_start that interval_slots of the tested carrier, plus LANES for every cycle of the interval's reads in which the carrier was not ranked, reaches FLOOR. With credit held in every cycle this is interval_slots >= FLOOR. A cycle without credit costs a carrier at most LANES slots, so the assertion is the part of the floor rule that kb_sched owes: a carrier below its floor had at least (FLOOR - S) / LANES cycles without credit in the interval, S being its slots.

The proof has two pairs of tasks, each pair proving the floor for carrier 0 and for carrier 1.

==========  =======================================================================================================
tasks       window of the tested carrier
==========  =======================================================================================================
floor0/1    never moves
leave0/1    a notice may come in any cycle except a strobe cycle and the cycle after it, and its strobe follows in the next cycle. At the end of the strobe cycle the leaving slot becomes the forming slot with its generation incremented, as in kb_wmem
==========  =======================================================================================================

Across a leave three ready codewords per lane do not give a checked head in every cycle, because the notice removes the candidates of the oldest slot and the takes around the leave skip that slot (doc/known_issues.rst). The leave tasks therefore also assume, from the second cycle after reset on, that at least three of them lie outside the oldest slot in slots that were active in the cycle before, which is the condition of Scan order in doc/interface.rst for a checked head across a leave.

Every task is a proof by k-induction (SymbiYosys prove mode, depth 4), on smtbmc with bitwuzla. The induction rests on the interval invariants of ``kb_sched_arb_chk`` (listed above), which hold for any inputs, and on these lemmas of the harness, which hold only under its assumptions. The lane lemmas are asserted for every lane of the tested carrier.

==========================  ===================================================================
lemma                       statement
==========================  ===================================================================
a_cutoff_absent             no carrier is closing or closed
a_window_state              the harness window names a slot as forming, and no strobe follows a strobe
a_scan_window               the registered window of the scan is that of the previous cycle, and the registered SKIP_OFF is set (from cycle 1)
a_search_stamps             the registered epoch and generations of the search equal those of this cycle, except for the forming slot
a_take_stamps               so do the stamps of the take (from cycle 1)
a_queue_compact             a second candidate is held only behind a first
a_queue_held                the held bitmap is exactly the positions of the held candidates
a_queue_distinct            the two candidates name different positions
a_queue_current             every held candidate lies in an active slot and carries the epoch and the generation of its slot
a_held_not_in_flight        no held position is in flight
a_pointer_range             the scan pointer names a position
a_searched_free             the positions searched in the previous cycle (open then, less the one taken and less the oldest slot at a notice or a strobe) are neither held nor in flight and lie in the window
a_wrap_any, a_wrap_row      the wrapped search registers name, for every slot, whether it has a searched position and its lowest row
a_upper_any, a_upper_row    the search registers from the pointer do the same for the searched positions at or after the pointer
a_searched_some             from cycle 2 a searched position exists, in the leave tasks and while the carrier is closing outside the oldest slot unless a strobe came in the previous cycle
a_oldest_copy               the registered oldest slot of the lane is win_oldest, or the leaving slot in the cycle after a strobe
a_strobe_searched           after a notice, or after a closing cycle that was not a strobe cycle, no searched position lies in the oldest slot
a_strobe_held               after the same cycles no held position lies in the oldest slot
a_head_held                 from cycle 3 the queue holds a candidate
a_supplied                  from cycle 3 every lane holds a candidate that passes the check
a_first_steps               in the first interval after reset, the harness step count equals the cycle of the interval
a_later_steps               after the first interval the step count is at least 3
a_first_no_start            interval_start stays low during the first interval
a_uncredited_range          the count of cycles without credit stays within the cycles of the interval
a_floor_served              the floor left is zero, or it is at most FLOOR less LANES for every decision cycle since it was set in which the carrier came first in the rotation, plus LANES for every cycle without credit
a_floor_closed              in the last cycle of an interval, the count plus the slots of the issue register plus LANES per cycle without credit reach FLOOR
a_floor_recorded            after the first interval, interval_slots of the carrier plus LANES per cycle without credit is at least FLOOR
==========================  ===================================================================

A searched position exists in every cycle because a lane holds at least three ready codewords and at most two candidates, and a take needs room, so at most two of the ready codewords are held or taken. The take therefore refills a queue in the cycle in which its last candidate leaves, and the head passes the check because its stamps match the window and SKIP_OFF is set. In a notice cycle the candidates of the oldest slot leave the queue, and the searched position outside the oldest slot refills it.

With two carriers and an even interval the rotation puts the tested carrier first in every second decision cycle, and the harness counts those cycles from the cycle number alone (the function ``favoured``). The floor count is set in the second last cycle of an interval, so the last decision of an interval is counted in the next one. Each such cycle in which the carrier is ranked takes LANES of the floor, or all that is left of it, so carrier 1, whose favoured cycles start latest after reset, reaches its floor in the last decision of the first interval.

The cover tasks reach0 and reach1 (depth 27) run the harness of the leave tasks with the other carrier kept idle (``KB_FLOOR_REACH``), which only narrows the traces. They show two traces to the first interval_start, both reached in step 26: c_first_interval, with no notice in the whole trace, so it is also a trace of the floor tasks, and c_leave_interval, with a leave after cycle 3. A task that fails, times out or ends undecided fails the target, and each task has a time-out of 15 minutes (``SCHED_FORMAL_TIMEOUT``). ``make formal-sched`` runs the six tasks one after another in 242 seconds of CPU time (231 s user and 10 s system) on a machine with a load average near 11 on its eight cores, with floor0 34 seconds, floor1 39, leave0 38, leave1 36, reach0 44 and reach1 45 by the process times of SymbiYosys. The proof reads only the interval part of ``kb_sched_arb_chk``. It defines KB_FLOOR_PROOF, which leaves out the part that checks the refill rule, because the read_slang front end of Yosys takes neither its loop nor its implications. That part runs in Verilator only. The invariants of both parts and the floor itself (a_floor_met and a_floor_excused of ``kb_sched_chk``, the latter in the form of the proof with credit left free) are concurrent assertions in every Verilator build of the unit, while the lemmas of the harness hold only under its assumptions and are checked in the proof alone. The functions that the lane lemmas compare against are formed in wires beside the assertions, because read_slang exhausts its unroll limit when they are called inside them.

The harness reads these internal signals, which a change of kb_sched must keep or rename in the harness: in kb_sched_arb cycle_reg, count_reg, remaining_reg and grant_reg; in kb_sched ranked, head_ok, closing, closed, scan_active_reg, scan_skip_reg, search_epoch_reg, search_gen_reg, stamp_epoch_reg and stamp_gen_reg; and in every kb_sched_lane of the tested carrier ready, open, push_bits, leave_slots, held_reg, inflight_reg, entry_valid_reg, entry_reg, pointer_reg, oldest_reg, upper_any_reg, upper_row_reg, wrap_any_reg and wrap_row_reg. Several lemmas follow details that can change: the rotation register and the cycle that forms the pairwise order from it (a_rotation_formed, a_rotate_phase and ``favoured``), the cycle in which the floor count is set (a_floor_counted and ``favoured``), the issue register that the interval count adds one cycle later (a_floor_counted, a_floor_closed), the search registers and the outcome of the take that they hold (a_wrap_any to a_upper_row and a_searched_free, with the searched positions formed as kb_sched_lane forms its search), the depart input of the lanes, which is the notice or closing (a_strobe_searched, a_strobe_held and a_searched_some), and the candidate entry layout {addr, epoch, generation} with DEPTH 2 (the queue lemmas).

A deliberate test bug shows that the proof catches a floor grant that skips a lane. On a copy of the tree, the floor_lane term of kb_sched_arb was given the factor ``(l != 1)``, so that no carrier is in the floor group of lane 1 and its floor grants skip that lane. floor0 then fails: its induction fails a_floor_served, a bounded check from reset on the same copy (SymbiYosys bmc mode, depth 12) fails a_floor_served in step 6, and a bounded check of a_floor_met alone, with the lemmas of the harness removed (depth 27), fails in step 26 at the first interval_start. floor1 and leave0 fail their induction on the same copy as well. The bug is not a switch of the product and is not in the tree.

Verification
~~~~~~~~~~~~

``make test-sched`` builds the unit at three sizes: the proof size (2 carriers, 4 lanes, ROWS 8, interval 24, floor 40), a middle size (4, 16, 64, 100, 320) and the full size. The testbench drives random write reports, releases after a random latency, credit drops, leaving strobes and flushes, and compares every output in every cycle with a cycle-level C++ model of this section written from the specification (``dv/tb/sched/sched_model.h``), including the scan, the candidate queues, the head check and the ranking formed one cycle ahead. Part of the traffic is aimed at the codewords granted in the same cycle to produce sets and clears that meet. The testbench also fails a grant whose stamps differ from the window of the grant cycle.

The spare slots of a sharing case are counted over the intervals that end after its last change. At the middle size an interval has 320 spare slots, and a carrier of weight 1 beside carriers of weight 255 is owed 27 to 79 of them in 64 intervals, while one slot in each lane, the step of a lane refill, is 16 slots. The case with weights 10:255:60:31 therefore runs there as ``make test-sched-sharing-mid``, and the four cases that follow a change of weight, work or credit run there as ``make test-sched-transition-mid``, which misses 5% (doc/known_issues.rst). The cases without credit one cycle in 8 or 975 and with carrier 0 light beside 255:1:255:255 measure a carrier of weight 1 beside carriers of weight 255 and run at full size only. ``make test-sched`` runs the other cases at the middle size and every case of the table at full size but the case with carrier 1 in lanes 0 to 7, which runs as ``make test-sched-debt``, and the last one. The last case runs as ``make test-sched-leave`` at the middle and full size.

===============================================  ==========================================================================
case                                             checks
===============================================  ==========================================================================
random traffic against the model                 every output against the model, with flushes and leaving sets, each leave announced in the cycle before and preceded by the kb_syn deltas of its block, and a random judging backlog
set and clear in one cycle                       dense write reports and releases on the granted codewords
floor met in every interval under contention     every carrier saturated with SKIP_OFF and moving windows, at least FLOOR in every whole interval
floor within one interval of joining             a carrier that joins a saturated pool gets FLOOR in its first whole interval
weight 0 gets only the floor under saturation    a weight-0 carrier gets exactly FLOOR slots in every interval
candidate held across a set leave is dropped     candidates held without credit while their set leaves are removed in the cycle before its strobe, and none is granted when the slot is active again under a new generation and the credit returns
frozen queue in the oldest slot, then a leave    a carrier without credit holds both candidates of every lane in the oldest slot, its credit returns in the notice cycle, and every lane has a checked head in the strobe cycle. A later notice is cancelled by a flush, which empties every queue
unranked through a flush and relock              a carrier with SKIP_OFF and no credit from before a flush until 50 cycles after its relock, fed the window of the flush cycle as kb_wmem shows it, holds a checked head in every lane from the fourth cycle after the relock
candidate held across a flush is never granted   candidates held without credit across a flush and relock never reach an engine
weights within 5%                                at four carriers, each carrier's spare slots (its slots past FLOOR in each interval) over 64 intervals within 5% of 64 (LANES INTERVAL - CARRIERS FLOOR) W_c / sum(W), for weights 1:2:3:4, 10:255:60:31 and 0:255:255:255, where the carrier of weight 0 takes no spare slot
weights 255:1:2:4, carrier 0 below its floor     carrier 0 keeps work in lanes 0 and 1 only, below its floor in every interval, and the spare slots of carriers 1 to 3 over 64 intervals are within 5% of their own total times W_c / 7, with no deficit at either clamp
refill cap, carrier 0 light for 32 intervals     weights of 4, carrier 0 with one write report per cycle below its floor for 32 intervals banks no lane deficit above 4 x 256 x 4 (M_l is 256 while one saturated carrier alone is eligible), then saturated, and the spare slots of the next 64 intervals are within 5% of the weights
weights 1:2:3:4, carrier 3 idle for an interval  carrier 3 active without ready work for one interval, then saturated, and the spare slots of the next 64 intervals are within 5% of the weights
weights 255:1:255:1 changed to 1:255:1:255       8 saturated intervals, then the weights swap at an interval boundary, and the spare slots of the next 64 intervals are within 5% of the new weights
weight 0 with spare slots, then 1:255:255:255    carrier 0 of weight 0 saturated while the others have work in lanes 0 and 1 for 8 intervals, its deficit stays 0, then all saturated with weights 1:255:255:255, and the next 64 intervals are within 5%
weights 255:1:2:4, carrier 0 in two lanes        carrier 0 with work in lanes 0 and 1 for 8 intervals, then saturated, and the spare slots of the next 64 intervals are within 5% of the weights
weights 1:255:1:1, carrier 1 credited 1 in 8     carrier 1 credited in one cycle of 8 for 8 intervals, then always, and the spare slots of the next 64 intervals are within 5% of the weights
weights 1:255:1:1, carrier 1 in lanes 0 to 7     carrier 1 with one write report per cycle in lanes 0 to 7 only for 16 intervals, then saturated, and the spare slots of the next 64 intervals are within 5% of the weights (``make test-sched-debt``, full size)
carrier 0 without credit one cycle in 8 or 975   weights 1:255:255:255, all saturated, carrier 0 without credit in one cycle of 8 (or of 975) throughout; the other carriers within 5% of their shares and carrier 0 at most 5% above its own (full size)
weights 255:1:255:255, carrier 0 light           carrier 0 with a write report in every lane every second cycle for 8 intervals, banking refills in its floor group, then saturated, and the spare slots of the next 64 intervals are within 5% of the weights (full size)
weight 255 banked beside weight 1, largest keys  carrier 0 of weight 255 in its floor group beside carrier 1 of weight 1 alone eligible, so that its key, the lane deficit plus the refill, passes the largest lane deficit while it holds a candidate outside the floor group, every output against the model
checked head across a set leave                  four saturated carriers, weights 1:255:1:255, whose oldest sets leave once per interval in the same cycle after rows at one per cycle, with the judging backlog walking from 0 to 63, each with a checked head in every lane in every cycle, and at full size no grant of a leaving set within 16 + W(g - 2) cycles of its leave, at the middle size no carrier ever closing (``make test-sched-leave``, middle and full size)
===============================================  ==========================================================================

Synthesis
~~~~~~~~~

``make syn-sched`` (``syn/sched/run.sh``) synthesizes kb_sched at full size through ``syn/synth.sh``, with each distinct lane and the ranking (kb_sched_arb) mapped as units of their own, and times it in OpenROAD at 2.5 ns before placement, with high-fanout nets buffered by gain, no wire load and an ideal clock. Every address of a lane (the head, the take, the write report and the two releases) is decoded once, by a kb_sched_decode instance that crosses a slot one-hot with a row one-hot, and every use shares the decoded vector. The thresholds of the pointer are formed the same way, from the slot and the row of the pointer. Its figures are in the README, and the paths that miss 2.5 ns are listed in doc/known_issues.rst.


Syndrome calculator (kb_syn)
----------------------------

kb_syn makes one pass over each arriving row of a carrier. For row r of block n it computes the row syndrome of the right half, the XOR of h(ROWS - 1 - C) over the set bits C, and adds h(2 ROWS - 1 - r) into the column accumulator of every set bit. The accumulators of block n are complete when its last row has passed, and they hold the left-half syndromes of set n + 1. For every row r of block n >= 1 kb_syn sends the delta colacc(B(n-1))[r] XOR rowsyn(r) to kb_wmem. Rows of block 0 only accumulate.

There are two banks of ROWS x 32 accumulator flops. Block 0 after lock accumulates in bank 0 and each later block in the other bank, so one bank fills while the other holds the previous block's complete columns. The first row of a block overwrites its bank instead of adding to it, so neither a bank swap nor a flush needs a clearing pass. A bank is marked complete when its last row has been added, and a flush marks both banks incomplete.

Pipeline
~~~~~~~~

=======  ===================================================================================
cycle    work for a row that moves in cycle t
=======  ===================================================================================
t        the row is taken with win_forming and the generation of that slot
t + 1    the row syndrome trees reduce 32 columns each (16 partial bits per syndrome bit at full size), and kb_rom_h gives h(2 ROWS - 1 - r)
t + 2    the accumulators of the row's bank are updated, column r of the other bank is read, and the partial bits are reduced
t + 3    the delta, its row, slot, generation and last flag are on the syn_* outputs
=======  ===================================================================================

The delta of a row that moves in cycle t is presented in cycle t + 3. Rows can move on consecutive cycles. The read of the previous bank happens one stage after the write of the current one, so row 0 of a block sees every column of the block before it. A flush removes every row still in the pipeline, and syn_valid is low in the flush cycle itself.

The tree masks are constants from a function that walks alpha^j, alpha^3j and alpha^5j over the right-half positions, so no table is generated.

kb_syn_chk checks that rows move in order from row 0 of block 0 after each flush, that no delta of a set row meets an incomplete bank, the delta timing and row, the last flag, and that no delta leaves in a flush cycle. ``make test-syn`` compares every delta at ROWS 510, 64 and 8 with a syndrome computation in C++ that builds GF(2^10) on its own, with back-to-back rows, random gaps and backpressure, sparse and dense rows, changes of win_forming and win_gen at random moments, and flushes in block 0, in block 1 and right after a block.

Synthesis
~~~~~~~~~

``syn/syn/run.sh`` synthesizes kb_syn at full size with Yosys (``synth -flatten``, ABC against the ASAP7 RVT slow-corner libraries) and times it in OpenROAD after buffering the high-fanout nets.
