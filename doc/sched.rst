Scheduler and syndrome calculator
=================================

Scheduler (kb_sched)
--------------------

kb_sched is the one shared unit that decides, every cycle and for every lane, which codeword the lane's engine decodes. It keeps three bitmaps for each carrier and lane (dirty, in flight and nonzero), ranks the carriers once per cycle, lets each lane take the highest-ranked carrier with ready work in that lane, reads the chosen syndrome from the carrier's kb_wmem and hands it to the lane's kb_bch with its sideband. It also counts slots per interval and the nonzero codewords of each leaving set for kb_stat.

A lane can issue in every cycle. The bitmaps, the scan pointers and the slot counts are updated at the end of the cycle in which a decision is made, so a codeword issued in cycle t is in flight, and not ready, in cycle t + 1.

Parameters
~~~~~~~~~~

==========  ==================  ================================================================
name        default             meaning
==========  ==================  ================================================================
CARRIERS    KB_CARRIERS (4)     carriers, at least 2
LANES       KB_LANES (16)       lanes and engines
ROWS        KB_ROWS (510)       block dimension
INTERVAL    KB_INTERVAL (975)   cycles per scheduling interval
FLOOR       KB_FLOOR (2550)     floor per active carrier and interval
RD_LAT      2                   cycles from rd_valid to rd_data, as kb_wmem gives it
==========  ==================  ================================================================

The derived widths are parameters too and must be left at their defaults: CARRIER_W = ceil(log2(CARRIERS)), ADDR_W = SLOT_W + Q_W with Q_W = ceil(log2(ceil(ROWS / LANES))), SIDE_W = CARRIER_W + EPOCH_W + GEN_W + ADDR_W, COUNT_W = ceil(log2(LANES INTERVAL + 1)), USED_W = ceil(log2(LANES + 1)) and NONZERO_W = ceil(log2(ROWS + 1)). The lane bank holds RPL = 2^Q_W positions per slot, the same address map as kb_wmem.

Ready codewords and scan
~~~~~~~~~~~~~~~~~~~~~~~~

Position p of a carrier and lane is the bank address {s, q}, so p = RPL s + q and the scan runs from 0 to 6 RPL - 1 before it wraps. At full size this is the numbering of the specification (p = 32 s + q, 192 positions). A position exists when its row 16 q + lane (LANES q + lane in general) is below ROWS. Position p is ready when it exists, its slot is active, it is not in flight, and it is dirty or the carrier has SKIP_OFF set.

A slot is active when its bit of win_active is set, except that the slot of win_oldest stops being active in the cycle of a leaving strobe. kb_wmem raises win_leave at every activation, so the oldest set leaves only when win_leave comes while five slots are active. In that cycle the leaving slot's dirty and nonzero bits are cleared.

The bitmaps change at the end of each cycle as follows.

========================================  =====================  ==========  ==============
event in the cycle                        dirty                  in flight   nonzero
========================================  =====================  ==========  ==============
issue of p                                clear                  set         unchanged
wr_valid for p, wr_nonzero high           set                    unchanged   set
wr_valid for p, wr_nonzero low            clear                  unchanged   clear
release of p                              unchanged              clear       unchanged
release of p with rel_dirty, slot active  set                    clear       unchanged
leaving strobe, p in the leaving slot     clear                  unchanged   clear
flush of the carrier                      clear                  clear       clear
========================================  =====================  ==========  ==============

A set of a dirty bit beats a clear of it in the same cycle. A leaving slot or a flush beats every other event on the dirty and nonzero bits, because any report or release for the leaving slot in the strobe cycle belongs to the old generation. A release with rel_dirty for a slot that is not active does not set dirty, because its set has left the window. In-flight bits of a leaving set are kept until their releases arrive. A flush also returns the carrier's scan pointers to 0. Write reports of the old epoch can still arrive in the two cycles after a flush. They mark codewords of slots that are not active, and kb_syn writes every row of a forming set, which rewrites those bits before the set becomes active.

Each carrier and lane has a scan pointer. When the lane issues for the carrier, it takes the first ready position at or after the pointer, wrapping, and the pointer moves to the position after it.

Ranking
~~~~~~~

A carrier is active while rx_enable and rx_lock are both high. It is ranked in a cycle when it is active, credit_ok is high and flush is low. Ranked carriers are ordered in two groups:

1. carriers whose slot count in the interval is below FLOOR at the start of the cycle, in a rotation that starts with carrier 0 after reset and moves on by one carrier every cycle;
2. the other ranked carriers. Carriers with a nonzero weight come before carriers with weight 0, then the larger deficit comes first, and a tie goes to the lower carrier number.

Each lane issues for the first carrier in this order that has a ready codeword in the lane. Putting weight-0 carriers last keeps them off spare slots that a weighted carrier can use, even when one cycle of sixteen spare slots has pushed a weighted carrier's deficit below the weight-0 carrier's.

The deficit is a signed 16-bit value that saturates at -32768. A spare slot (one issued while the carrier's count was at or above FLOOR at the start of the cycle) subtracts one. A carrier is eligible for a refill when it is ranked, at or above its floor and has ready work in any lane. When every eligible carrier holds a deficit of zero or less, each eligible carrier adds M times its weight at the end of the cycle, together with that cycle's spare slots. M is the smallest power of two for which M times the sum of the eligible carriers' weights reaches LANES, and it is 1 whenever that sum is LANES or more. An inactive carrier's deficit is held at zero. An unranked carrier (no credit) neither blocks nor receives a refill, so a carrier without credit cannot stall the spare slots of the others.

The factor M matters only for small weights. A lane gives one carrier up to LANES spare slots in a cycle, so with a refill of less than LANES the refill condition holds in every cycle, every deficit falls by the shortfall each cycle, and the spare slots would go round evenly instead of by weight (weights 1, 2, 3 and 4 at full size would otherwise end with carrier 0 taking every spare slot once the deficits saturate). The first carrier to reach its floor in an interval is eligible alone for a while and takes one refill on its own, which is worth up to one cycle of spare slots in that interval (0.3% of the spare slots at full size).

Slot counts and the interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interval counter starts at reset. The first interval begins in the first cycle after reset, and interval_start is high in the first cycle of every later interval. In that cycle interval_slots holds each carrier's slot count of the interval that has just ended, and interval_active is high for a carrier that was active in every cycle of it (kb_stat takes SLOTS_MIN over those intervals). slots_used gives the slots of each carrier one cycle after they were decided, in the cycle of the reads.

Timing
~~~~~~

=========================  ==========================================================================
cycle                      what happens for a decision in cycle t
=========================  ==========================================================================
t                          ranking, scan and grant from the registered state and the carrier inputs of t
t + 1                      rd_valid and rd_addr to kb_wmem, iss_valid, iss_carrier and iss_addr to kb_supd, slots_used
t + 1 + RD_LAT             rd_data is taken, and the position limit is judged against win_retire_slot and win_retire_ng of this cycle
t + 2 + RD_LAT             eng_valid, eng_syndrome, eng_limit and eng_side (t + 4 at RD_LAT 2)
=========================  ==========================================================================

A leaving strobe in cycle t gives the nonzero count of the leaving set on leave_nonzero in cycle t + 3, and leave_nonzero is zero in every other cycle. The count is taken from the nonzero bits at the start of cycle t. The first three sets that leave after reset or a flush are sets 1, 2 and 3, which hold a priming block, and their count is not given.

Write reports, releases and leaving strobes of cycle t change the bitmaps at the end of t and never change the decisions of t. credit_ok of cycle t gates the decisions of t, whose issue events reach kb_supd in t + 1, so kb_supd must count as in flight every issue that can be decided before its credit_ok reflects it (up to LANES per cycle of that lag).

Engine sideband
~~~~~~~~~~~~~~~

eng_side packs {carrier, epoch, slot, generation, q}, with the fields below from the least significant bit. The epoch and generation are those of win_epoch and win_gen in the decision cycle. The position limit goes separately on eng_limit and follows from win_retire_slot (the block slot b of the retiring block) and NG = win_retire_ng of the cycle in which the syndrome returns:

* 2 ROWS - NG for a codeword in syndrome slot b + 1 (modulo 6), whose left half is the retiring block;
* 0 for a codeword in syndrome slot b whose row LANES q + lane is below NG, and ROWS for the other codewords of slot b, whose right half is the retiring block;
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

Per-carrier vectors hold carrier c in slice c. Vectors per carrier and lane hold carrier c, lane l in slice c LANES + l. The release ports hold port k of lane l in slice k LANES + l, where port 0 carries results without a correction and port 1 validated results.

===============  =====  ==========================  ==============================================================
port             dir    width                       description
===============  =====  ==========================  ==============================================================
clk              in     1                           clock
rst_n            in     1                           synchronous reset, active low
flush            in     CARRIERS                    flush of the carrier's receive side
rx_enable        in     CARRIERS                    applied RX_CFG.ENABLE
rx_lock          in     CARRIERS                    receiver in LOCK
skip_off         in     CARRIERS                    applied RX_CFG.SKIP_OFF
weight           in     CARRIERS x WEIGHT_W         applied WEIGHT
credit_ok        in     CARRIERS                    kb_supd holds enough free result entries
win_epoch        in     CARRIERS x EPOCH_W          window state of each kb_wmem
win_gen          in     CARRIERS x 6 x GEN_W
win_active       in     CARRIERS x 6
win_oldest       in     CARRIERS x SLOT_W
win_retire_slot  in     CARRIERS x SLOT_W
win_retire_ng    in     CARRIERS x (ROW_W + 1)
win_leave        in     CARRIERS
wr_valid         in     CARRIERS x LANES            syndrome write report of kb_wmem
wr_addr          in     CARRIERS x LANES x ADDR_W
wr_nonzero       in     CARRIERS x LANES
rel_valid        in     2 x LANES                   release of an in-flight codeword
rel_carrier      in     2 x LANES x CARRIER_W
rel_addr         in     2 x LANES x ADDR_W
rel_dirty        in     2 x LANES                   the release also sets dirty
rd_valid         out    CARRIERS x LANES            syndrome read of the issued codeword
rd_addr          out    CARRIERS x LANES x ADDR_W
rd_data          in     CARRIERS x LANES x SYN_W    syndrome, RD_LAT cycles after rd_valid
eng_valid        out    LANES                       request to the lane's kb_bch (s_valid)
eng_syndrome     out    LANES x SYN_W               s_syndrome
eng_limit        out    LANES x POS_W               s_limit
eng_side         out    LANES x SIDE_W              s_side
iss_valid        out    LANES                       issue event to kb_supd, with rd_valid
iss_carrier      out    LANES x CARRIER_W
iss_addr         out    LANES x ADDR_W
interval_start   out    1                           first cycle of an interval after the first
interval_slots   out    CARRIERS x COUNT_W          slots of the interval just ended
interval_active  out    CARRIERS                    the carrier was active for all of it
slots_used       out    CARRIERS x USED_W           slots of the carrier per cycle
leave_nonzero    out    CARRIERS x NONZERO_W        nonzero codewords of a leaving set
===============  =====  ==========================  ==============================================================

Structure
~~~~~~~~~

kb_sched_lane holds the bitmaps and the pointer of one carrier and lane and finds its candidate: the lowest ready position at or above the pointer, else the lowest ready position, found with a two's-complement isolate of the lowest set bit. kb_sched_arb holds the interval counter, the rotation, the slot counts and the deficits, and turns the ready flags of all carriers and lanes into grants through a pairwise order of the carriers. kb_sched registers the reads, carries the sideband for RD_LAT cycles, picks the returned syndrome of the issuing carrier and counts the nonzero bits of a leaving set in two pipelined adder stages.

Checker
~~~~~~~

kb_sched_chk is bound to kb_sched and kb_sched_lane_chk to every kb_sched_lane, and both live in ``kb_sched_chk.sv``. The checkers keep their own record of dirty and in-flight codewords and of the slot counts, built from the ports. The lane checker reads only the unit's pointer and dirty bits.

============================  ===================================================================
assertion                     property
============================  ===================================================================
a_one_issue_per_lane          at most one carrier reads in a lane per cycle
a_issue_event(_fields)        the issue event matches the read
a_single_in_flight            a read never targets a codeword that is in flight, by the checker's own record of reads, releases and flushes
a_uncredited_never_issued     a grant goes only to an active, credited carrier that is not flushing
a_floor_first                 a grant to a carrier at or above its floor never passes over a ranked carrier below its floor with ready work in the lane
a_work_conserving             a lane with ready work for a ranked carrier issues
a_read_after_grant            rd_valid follows the grant by one cycle
a_ready_matches               the lane's ready flag equals the checker's own model of dirty and in-flight bits
a_issued_was_ready            the issued position is ready in that model
a_scan_order                  no ready position lies between the pointer and the issued one
a_pointer_moves_past          the pointer moves to the position after the issued one
a_set_beats_clear             a set and a clear of one dirty bit in the same cycle leave it set
============================  ===================================================================

Verification
~~~~~~~~~~~~

``make test-sched`` builds the unit at three sizes: the proof size (2 carriers, 4 lanes, ROWS 8, interval 24, floor 40), a middle size (4, 16, 64, 100, 320) and the full size. The testbench drives random write reports, releases after a random latency, credit drops, leaving strobes and flushes, and compares every output in every cycle with a cycle-level C++ model of this section written from the specification (``dv/tb/sched/sched_model.h``). Part of the traffic is aimed at the codewords issued in the same cycle to produce sets and clears that meet. The saturation cases (every carrier active with SKIP_OFF) check that each active carrier gets at least FLOOR slots in every whole interval, that a carrier that joins a saturated pool reaches its floor in its first whole interval, that a weight-0 carrier gets no spare slots, and, at four carriers, that each carrier's slots over 64 intervals are within 5% of FLOOR + (LANES INTERVAL - CARRIERS FLOOR) W_c / sum(W).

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
