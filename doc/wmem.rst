Window memory (kb_wmem)
=======================

kb_wmem holds the window of one carrier: the data plane and flip plane of its six block slots, the syndrome store of its six syndrome slots, and the window control that decides which sets are forming, active or leaving. There is one instance per carrier, and it shares no state with the other carriers. The unit is split into the window control (``kb_wmem_ctrl``), one syndrome lane bank per lane (``kb_wmem_synbank``), one flip bank per block slot and row modulo 4 (``kb_wmem_flipbank``), and the data plane RAMs in ``kb_wmem`` itself. The delta and toggle queues are instances of the shared ``kb_credit_queue``.

Parameters and constants
------------------------

===============  ==================  ===========================================================
name             default             meaning
===============  ==================  ===========================================================
ROWS             KB_ROWS (510)       block dimension
LANES            KB_LANES (16)       lane banks of the syndrome store, a power of two
SD_CREDITS       KB_SD_CREDITS (6)   queue entries per lane bank for kb_supd deltas
FT_CREDITS       KB_FT_CREDITS (6)   queue entries per flip bank for kb_supd toggles
ADDR_W           derived             SLOT_W + Q_W, must not be overridden
===============  ==================  ===========================================================

The derived widths are Q_W = ceil(log2(ceil(ROWS / LANES))), RPL = 2^Q_W rows per lane and ADDR_W = SLOT_W + Q_W. A syndrome bank address is a = RPL s + q = {s, q} for slot s and row within lane q, so row r = LANES q + lane. At full size RPL is 32 and ADDR_W is 8, which is the address 32 s + q of the specification. Addresses whose row is ROWS or more are never used.

==========  ======  ==================================================================================
constant    value   meaning
==========  ======  ==================================================================================
RET_LAT     2       cycles from ret_valid to ret_data and ret_flip
RD_LAT      2       cycles from rd_valid to rd_data
L_FT        13      most cycles from ft_valid to the cycle in which the toggle is written
CLEAR       6 RPL   cycles of the syndrome store clear (192 at full size)
==========  ======  ==================================================================================

L_FT is 2 FT_CREDITS + 1 for an even FT_CREDITS and 2 FT_CREDITS + 2 for an odd one. The specification allows at most 19 cycles (see Guard below), so FT_CREDITS may be raised to 8 without a change to G. Both queues hold six entries because a write holds its credit for five cycles from its judgment in kb_supd when nothing delays it, and one more entry keeps a bank taking one write per cycle across a single cycle taken by kb_syn, a retirement read or an arrival clear. That entry stays in use afterwards, so while kb_supd writes a bank in every cycle each later cycle taken by those users costs kb_supd one write. A flip bank of the block being read or written still loses up to two cycles of four to those users, as counted in L_FT below. kb_wmem_chk checks that L_FT stays within the 19 cycles.

Ports
-----

Vectors per lane bank hold bank b in slice b. Vectors per flip bank hold bank k = 4 s + (r mod 4) for block slot s and row r in slice k. Widths use the names of ``kb_defs.vh`` (SYN_W 32, GEN_W 4, EPOCH_W 4, SLOT_W 3, ROW_W 9).

===============  =====  ===================  ======================================================================
port             dir    width                description
===============  =====  ===================  ======================================================================
clk              in     1                    clock
rst_n            in     1                    synchronous reset, active low
flush            in     1                    flush of the carrier's receive side
row_valid        in     1                    kb_rxsync offers a row
row_ready        out    1                    kb_wmem takes the row
row_data         in     ROWS                 row bits, column C in bit C
row_index        in     ROW_W                row number within its block
row_block0       in     1                    the row belongs to block 0 after lock
ret_valid        in     1                    kb_out reads a row of the retiring block
ret_slot         in     SLOT_W               block slot of the read
ret_row          in     ROW_W                row of the read
ret_data         out    ROWS                 data plane row, RET_LAT cycles after ret_valid
ret_flip         out    ROWS                 flip plane row, RET_LAT cycles after ret_valid
guard_valid      in     1                    kb_out names a row to the guard, L + 1 cycles before its read
guard_slot       in     SLOT_W               block slot of the named row
guard_row        in     ROW_W                the named row
syn_valid        in     1                    kb_syn delta
syn_row          in     ROW_W                row of the delta
syn_slot         in     SLOT_W               syndrome slot (win_forming when the row moved)
syn_gen          in     GEN_W                generation of syn_slot when the row moved
syn_delta        in     SYN_W                syndrome delta
syn_last         in     1                    delta of row ROWS - 1
sd_valid         in     LANES                kb_supd delta per lane bank
sd_addr          in     LANES x ADDR_W       bank address {s, q}
sd_gen           in     LANES x GEN_W        generation of slot s when the delta was made
sd_delta         in     LANES x SYN_W        syndrome delta
sd_credit        out    LANES                one delta left the bank queue
ft_valid         in     24                   kb_supd flip toggle per flip bank
ft_row           in     24 x ROW_W           row of the toggle (row mod 4 equals k mod 4)
ft_col           in     24 x ROW_W           column of the toggle
ft_gen           in     24 x GEN_W           generation of the block that owns the toggled row (see Flip plane)
ft_credit        out    24                   one toggle left the flip bank queue
rd_valid         in     LANES                kb_sched issue read per lane bank
rd_addr          in     LANES x ADDR_W       bank address {s, q}
rd_data          out    LANES x SYN_W        syndrome, RD_LAT cycles after rd_valid
wr_valid         out    LANES                a syndrome entry was written
wr_addr          out    LANES x ADDR_W       address of the written entry
wr_nonzero       out    LANES                the new syndrome is nonzero
win_epoch        out    EPOCH_W              carrier epoch
win_gen          out    6 x GEN_W            generation of each syndrome slot
win_active       out    6                    syndrome slots holding active sets
win_forming      out    SLOT_W               slot of the forming set
win_oldest       out    SLOT_W               slot of the oldest active set
win_retire_slot  out    SLOT_W               block slot of the guard block
win_retire_ng    out    ROW_W + 1            rows of the guard block that count as retired (NG, below ROWS)
win_leave        out    1                    win_forming becomes active and, when five sets are active, win_oldest leaves
win_leave_next   out    1                    win_leave follows in the next cycle unless a flush comes then
win_clearing     out    1                    the syndrome store clear is running
===============  =====  ===================  ======================================================================

All outputs except row_ready, win_leave and win_leave_next come from registers. row_ready depends on row_index, row_block0 and the retirement read (ret_valid, ret_slot, ret_row) of the same cycle. win_leave is high in the cycle in which the delta of the last row of the forming block is written, while win_forming, win_oldest and win_gen still show the old window. The new window shows from the next cycle. A flush in the same cycle cancels it. win_leave_next is high in the cycle before, when the kb_syn delta of the last row of the forming block, with the generation of that slot, is taken into a lane bank outside the store clear and a flush. It is formed from the kb_syn outputs and the window registers, and kb_sched uses it to empty its candidate queues of the leaving slot one cycle ahead.

Window control
--------------

The window control counts blocks from the rows that move. A row with row_index 0 starts a block: block 0 when row_block0 is set, the next block otherwise. Block n is written to block slot n mod 6, and the first six blocks after a flush go into slots that hold nothing to retire.

The forming slot is 1 after reset and after a flush, because block 0 has no set of its own. The generation of a slot is incremented when the slot starts forming, which is at the flush for slot 1 and at each activation for the slot that leaves. The activation happens in the cycle in which the delta of the last row of the forming block is written (win_leave). In that cycle the forming slot is marked active, the oldest active slot is marked inactive when five sets were active, and the slot after the forming one becomes the new forming slot. Up to five sets are active.

From the move of the last row of a block (other than block 0) until the activation, row_ready is low. The next row would otherwise be tagged by kb_syn with the old forming slot, which at that point still holds the oldest active set. With a kb_syn latency of L cycles from the row move to syn_valid, the first row of the next block can move L + 2 cycles after the last row of the previous one, 5 cycles with the kb_syn latency of 3.

Each block slot keeps the number of rows read by retirement (ret_row + 1 of the last read of that slot). The count is cleared when the set whose right half is the next block of that slot becomes active, which falls after the last read of the previous block of the slot and before the first read of the new one. An arriving row r of block n (n of 6 or more) waits until the count of its slot exceeds r, so the read of row r happens at least one cycle before the write.

The guard follows the guard strobes of kb_out, not the reads. A strobe for row r of slot s sets win_retire_slot to s and win_retire_ng to r + 1 in the next cycle, and the strobe of row ROWS - 1 sets them to s + 1 modulo 6 and 0. Both hold their values between strobes. Through a read gap the guard block is therefore the next block with NG = 0, and it never falls behind the oldest block of the window, which the activation that follows the last read of a block moves on. After reset and after a flush the guard slot is 0 with NG = 0. The strobes run L + 1 = 28 cycles ahead of the reads with the same pacing, so a row counts as retired from L cycles before its read.

Data plane
----------

The data plane is two single-port RAMs per block slot, one for the even rows and one for the odd rows, each of ceil(ROWS / 2) words of ROWS bits. Row r is word floor(r / 2) of the RAM of its parity. The arriving row is written in the cycle it moves, and the retirement read takes its RAM in the cycle of ret_valid. The row that arrives in a cycle always has a lower number than the row read in that cycle, because it waits for its own read. When the two rows have the same parity, row_ready is low for that cycle and the row moves later. Consecutive reads of a slot alternate between the two RAMs, so an arriving row loses at most one cycle in two to this rule. The row read in cycle t is registered after the bank multiplexer and leaves on ret_data in cycle t + 2.

Flip plane
----------

The flip plane is split into 24 banks, one per block slot and row modulo 4, each a 1R1W RAM of ceil(ROWS / 4) words of ROWS bits. A row word at address floor(r / 4) is read and written as a whole. The banks are 1R1W because a toggle reads and writes one word, and a single-port bank would spend two port cycles on each toggle besides its retirement reads and arrival clears.

=======  ===================================  ===================================
port     users                                rule
=======  ===================================  ===================================
read     retirement read, toggle issue        the retirement read wins
write    arrival clear, toggle write          a toggle issues only when no clear is due in its write cycle
=======  ===================================  ===================================

Retirement reads the row with the data plane, in the same cycle and with the same latency. The arriving row writes an all-zero word two cycles after it moves. Toggles from kb_supd enter a queue of FT_CREDITS entries and are applied as read-modify-writes: the head is read in one cycle (the issue) and written back with its column inverted in the next. ft_credit is returned in the cycle after an entry leaves the queue. The head issues in a cycle in which the bank has no retirement read and no arrival clear is due in the next cycle.

While a toggle is in its write cycle, a head for the same word and generation leaves the queue in that cycle and its column is inverted by the same write, so two toggles of one bit cancel. A head for the same word with another generation waits one cycle. A word is therefore never read in the cycle in which it is written.

Every toggle carries ft_gen, the generation of the block it was validated for. The owner of row r of block slot s is the block of generation win_gen[s] when s is not the forming slot. In the forming slot it is the arriving block (win_gen[s]) once row r of that block has moved, and the retiring block (win_gen[s] - 1) before. A toggle whose stamp is not the generation of the owner of its row in its write cycle is dropped without a write. The guard makes this impossible, and kb_wmem_chk flags every such drop, so the rule only keeps a late toggle off the rows of the next block.

Rows of one block are read in order and arrive in order, at most one per cycle, so each of the two other users takes a bank in at most one cycle of four and together they hold off the issue in at most two cycles of four. A toggle therefore issues within 2 FT_CREDITS cycles of ft_valid and is written one cycle later (L_FT). A merge takes a head without an issue cycle, and a same-word wait needs two generations in one queue, which the guard excludes, so neither lengthens the bound.

Guard
-----

A row counts as retired from L = 27 cycles before its retirement read, so every toggle of a result judged before that must be written before the read. The time from the judgment of a result to the write of its toggle is made up as follows.

=============================================================  =======================
step                                                           cycles
=============================================================  =======================
the cycle of the judgment                                      1
kb_supd offers the toggle on ft_valid (S_LAT)                  at most 7
kb_wmem writes the toggle (L_FT)                               at most 19 (13 as built)
=============================================================  =======================

A result judged in cycle t has its toggles written by cycle t + 26. kb_supd judges against the window state of cycle t - 1, and a row that is not retired in cycle t - 1 is read in cycle t + 27 or later. The guard is counted in cycles, so it holds across the end of a block and through a read gap of any length. The constants are ``KB_S_LAT``, ``KB_L_FT`` and ``KB_GUARD_CYCLES`` in kb_defs.vh, and kb_out takes its lead of L + 1 cycles from them.

Memories
--------

The RAMs are reached through the wrappers ``kb_ram_1p`` and ``kb_ram_1r1w``. A wrapper keeps an array of 4,096 bits or fewer in flops and tiles a larger one over the platform macros of the right kind (fakeram7 for single-port, fakeregfile for 1R1W) that give the smallest total area. The list of macros a wrapper can use is ``rtl/ram/macros.txt``, and their simulation models are in ``rtl/ram/models``. Both wrappers take the flop limit, the macro table (words, bits and LEF area of each macro) and the choice of macro from ``rtl/include/kb_ram_macros.vh``. The macro fakeram7_64x256 is never chosen, because four fakeram7_128x64 hold the same bits in less area. When the table was moved there from the two wrappers, a Yosys equivalence check (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on each wrapper flattened, with the macros as black boxes whose pins become ports) found the wrappers before and after the move equivalent, with the same macro instances, at 24 parameter sets: every size in kb_top and its units, the sizes of ``make test-ram``, the default size, one address wider than needed and one size for each macro that can be chosen. At full size one carrier uses the arrays below, 24 fakeram7_256x256 and 256 fakeregfile_128x64 in all.

=================================  ===========  ============  ======  =========================
array                              wrapper      words x bits  count   macros per array
=================================  ===========  ============  ======  =========================
data plane bank (slot, parity)     kb_ram_1p    255 x 510     12      2 fakeram7_256x256
flip bank                          kb_ram_1r1w  128 x 510     24      8 fakeregfile_128x64
syndrome copy                      kb_ram_1r1w  192 x 40      32      2 fakeregfile_128x64
=================================  ===========  ============  ======  =========================

No bank needs more ports than its macros have. A data plane bank takes one access per cycle. A flip bank takes one read and one write, as listed above. Each syndrome copy takes one read (the read-modify-write for the first copy, issue for the second) and one write, the same write for both copies. The macros hold no reset, and the read data of a single-port macro after a write is undefined, which the wrapper returns as zero.

Syndrome store
--------------

Each lane bank holds 6 RPL entries of {epoch, generation, syndrome} (40 bits). An entry reads as zero when its epoch differs from win_epoch or its generation from the current generation of its slot. The bank keeps two copies in 1R1W RAMs. Both are written by the read-modify-write pipeline and by the clear. The first copy is read by that pipeline and the second by issue reads, so an issue read in every cycle takes nothing from the pipeline and the deltas of the bank still drain at one per cycle.

Deltas enter the pipeline through one select stage per bank. A kb_syn delta goes straight to the bank of its row (lane syn_row mod LANES) in the cycle it arrives, and it always wins the bank. kb_supd deltas wait in a queue of SD_CREDITS entries and take every cycle that kb_syn leaves free. When the head of the queue names the same entry and generation as the kb_syn delta of the cycle, both leave together and their XOR goes through as one delta. kb_syn takes a bank at most once in LANES cycles at full size, so a kb_supd delta with k entries ahead of it waits at most k + 1 cycles plus one cycle lost to kb_syn, and it is written at most SD_CREDITS + 2 cycles after sd_valid. sd_credit is returned in the cycle after an entry leaves the queue.

=======  ==========================================================================================
cycle    pipeline step
=======  ==========================================================================================
t        select a delta, read the entry
t + 1    check the entry tag, XOR the delta, write both copies with the current epoch and generation
t + 2    wr_valid, wr_addr and wr_nonzero report the write to kb_sched
=======  ==========================================================================================

The read in cycle t does not see the write of the delta selected in cycle t - 1, so the modify step takes the entry written in the previous cycle instead of the RAM word when the addresses match. The modify step drops the delta without a write when its generation is not the current one of its slot, when the slot is neither active nor forming, when the slot leaves in the same cycle (win_leave with the slot after win_forming), during the clear and in the cycle of a flush. A report in the cycle of win_leave can still name the leaving slot.

An issue read in cycle t reads the second copy and, in the same cycle, XORs together the deltas that the copy cannot hold yet: the queue entries, the kb_supd and kb_syn deltas of cycle t and the delta in the modify step, each when it names the read address and carries the current generation of the slot. The sum is added to the tag-checked word in cycle t + 1, and rd_data leaves in cycle t + 2. The value includes every delta accepted in cycle t or earlier that is not dropped as stale. A read of a slot that is not active returns an unspecified value.

Credit queue
------------

``kb_credit_queue`` (``rtl/common``) is the queue behind every credit of kb_wmem, and kb_supd uses it for its own queues of that kind. It holds DEPTH entries of WIDTH bits in flops, takes one push per cycle and offers its oldest entry. A caller never pushes without a credit, so the queue has no full flag.

=============  =====  =============  ====================================================================
port           dir    width          description
=============  =====  =============  ====================================================================
kill           in     1              every entry, and a push in the same cycle, becomes dead
push           in     1              an entry is written
push_data      in     WIDTH          its data
head_valid     out    1              the oldest entry is live and offered (low during kill)
head_data      out    WIDTH          its data
pop            in     1              the offered entry leaves, only with head_valid
drop           out    1              a dead oldest entry leaves in this cycle without being offered
credit         out    1              registered, one pulse for each entry that left in the cycle before
entry_valid    out    DEPTH          occupied entries
entry_live     out    DEPTH          occupied entries that are live
entry_data     out    DEPTH x WIDTH  every entry, entry e in bits WIDTH e and up
=============  =====  =============  ====================================================================

The registers ``valid_reg``, ``live_reg`` and ``data_reg`` hold entry_valid, the live flags and entry_data and are named for testbench views. The bound checker ``kb_credit_queue_chk`` asserts that no push finds its slot occupied, that pop comes only with head_valid, that a dead oldest entry always leaves, that nothing is live after a kill, that credit follows every departure one cycle later and that the occupancy follows pushes and departures.

Clear and flush
---------------

After reset and after each flush the clear writes every entry of every lane bank, in both copies, with a zero syndrome, the current epoch and the current generation of its slot. It takes 6 RPL cycles, one address per cycle in all banks at once, starting in the cycle after the reset or flush. win_clearing is high and row_ready is low while it runs. A flush during the clear starts it again.

A flush increments the epoch and the generation of slot 1, clears the active mask, sets the forming and oldest slots to 1, restarts the block count and clears the read counts. Queued kb_supd deltas and toggles are marked dead and leave their queues one per cycle, each returning its credit, without reaching a RAM. Deltas and toggles that arrive during the clear are dropped the same way, and a kb_syn delta during the clear is dropped at once. kb_supd must send no delta or toggle of the old epoch after win_clearing falls. A delta that does arrive later carries a generation that no longer matches (slot 1) or names a slot outside the window, and it is dropped.

Testbench view
--------------

The top-level testbench reads the window of carrier c through VPI. ``dv/tb/top/top.vlt`` marks the signals below ``public_flat_rd``, so the view needs no change to the RTL. A RAM word is read from the wrapper instance named in the table. An array of 4,096 bits or fewer is ``g_flops.mem``. A larger one is split over the macro chosen by the wrapper (words D and bits W each) in ``g_macros.g_row[i].g_column[j].u_tile.g_macro.u_macro.u_model.mem``, which holds bits W j to W j + W - 1 of wrapper words D i to D i + D - 1. Names are relative to ``kb_top.g_carrier[c].u_wmem``, except the reservation lists, which sit in ``kb_top.u_supd.g_carrier[c].u_carrier.u_bank``. In the table, s is a block or set slot, r a row, l a lane bank (r mod LANES), q = floor(r / LANES) and k = 4 s + (r mod 4) a flip bank.

===================================================  ===================  =================================================================================================
name                                                 width                content
===================================================  ===================  =================================================================================================
``g_data[s].g_parity[r mod 2].u_ram``, word r / 2    ROWS                 data plane row r of block slot s, column C in bit C
``g_flip[k].u_bank.u_ram``, word floor(r / 4)        ROWS                 flip plane row r of block slot s
``g_lane[l].u_bank.u_update_ram``, word RPL s + q    40                   syndrome entry of row r of set slot s: syndrome in bits 31:0, generation in 35:32, epoch in 39:36
``g_lane[l].u_bank.u_issue_ram``, word RPL s + q     40                   second copy of the entry, equal to the first
``u_ctrl.epoch_reg``                                 EPOCH_W              win_epoch
``u_ctrl.gen_reg``                                   6 x GEN_W            win_gen
``u_ctrl.active_reg``                                6                    win_active
``u_ctrl.forming_reg``                               SLOT_W               win_forming
``u_ctrl.clearing_reg``                              1                    win_clearing
``u_ctrl.blocks_reg``                                SLOT_W               blocks started since the flush, saturating at 6
``u_ctrl.arrive_slot_reg``                           SLOT_W               block slot of the arriving block, or of the last one to arrive
``u_ctrl.clear_row_slot_reg``                        SLOT_W               block slot of the last row moved
``u_ctrl.clear_row_addr_reg``                        7                    floor(r / 4) of the last row moved
``u_ctrl.clear_row_phase_reg``                       2                    r mod 4 of the last row moved
``u_ctrl.clear_row_valid_reg``                       1                    the last row moved in the previous cycle
``win_leave``                                        1                    window boundary: the new window shows from the next cycle
``g_lane[l].u_bank.u_queue.valid_reg``               SD_CREDITS           occupied entries of the kb_supd delta queue
``g_lane[l].u_bank.u_queue.live_reg``                SD_CREDITS           live entries, not marked dead by a flush or during the clear
``g_lane[l].u_bank.u_queue.data_reg``                SD_CREDITS x 44      entry e in bits 44 e and up: delta (SYN_W), bank address (ADDR_W), generation (GEN_W)
``g_lane[l].u_bank.modify_valid_reg``                1                    a delta is in the modify step and is written at the end of the cycle
``g_lane[l].u_bank.modify_addr_reg``                 ADDR_W               its bank address
``g_lane[l].u_bank.modify_gen_reg``                  GEN_W                its generation
``g_lane[l].u_bank.modify_delta_reg``                SYN_W                the delta
``g_flip[k].u_bank.u_queue.valid_reg``               FT_CREDITS           occupied entries of the toggle queue
``g_flip[k].u_bank.u_queue.live_reg``                FT_CREDITS           live entries
``g_flip[k].u_bank.u_queue.data_reg``                FT_CREDITS x 20      entry e in bits 20 e and up: floor(r / 4) (7), column (ROW_W), generation (GEN_W)
``g_flip[k].u_bank.modify_valid_reg``                1                    a toggle is in the write stage and is written at the end of the cycle, together with a head that merges into it
``g_flip[k].u_bank.modify_addr_reg``                 7                    its floor(r / 4)
``g_flip[k].u_bank.modify_col_reg``                  ROW_W                its column
``g_flip[k].u_bank.zero_valid_reg``                  1                    the arrival clear of the bank is written at the end of the cycle
``ret_valid``, ``ret_slot``, ``ret_row``             ports                retirement read of this cycle
``ret_data``, ``ret_flip``                           ports                rows of the retirement read made RET_LAT cycles earlier
``sd_valid``, ``sd_addr``, ``sd_gen``, ``sd_delta``  ports                kb_supd deltas of this cycle
``ft_valid``, ``ft_row``, ``ft_col``, ``ft_gen``     ports                kb_supd toggles of this cycle
``g_lane[l].pending_reg`` in kb_supd                 7                    bit j: a kb_supd delta reaches lane bank l j cycles on, bit 0 in this cycle
``g_flip[k].pending_reg`` in kb_supd                 7                    bit j: a kb_supd toggle reaches flip bank k j cycles on
===================================================  ===================  =================================================================================================

An entry reads as its syndrome when its epoch equals epoch_reg and its generation equals the field of its slot in gen_reg, and as zero otherwise. A delta in a queue, in the modify step or on the ports counts for the entry it names when it is valid, live in the queue, and carries the current generation of a slot that is active or forming, while the clear is not running. A toggle counts when it is valid and live. The view of an entry is the tag-checked RAM word with the queued deltas and the delta in the modify step that count for it added, and the view of a flip row is the RAM word with its queued toggles and the toggle in the write stage added. Writes on the ports are added by the testbench as described below.

Block slot s is complete when both planes hold every row of one block. This is the case when blocks_reg is 6 or greater than s and s is not arrive_slot_reg. The arriving slot is complete once the last row moved is row ROWS - 1 of that slot and its flip clear is done (clear_row_valid_reg and the zero_valid_reg of its bank low).

The syndromes equal H times the stored bits (data XOR flip) only over whole corrections. kb_supd writes the toggles and the two deltas of one corrected result in up to four different cycles, so at an arbitrary cycle a result can be partly applied. The testbench therefore takes the view in the cycle after win_leave and adds the kb_supd writes reserved at that instant (the set bits of pending_reg) as they appear on the ports in that cycle and the six after it. Writes reserved later belong to results validated after the instant and are left out. No row of the next block has moved in that cycle, because row_ready stays low until the activation, so the blocks of all active sets are complete and no kb_syn delta is outstanding for an active set. Every row of every active set s is then compared, with its left half in block slot s - 1 and its right half in block slot s, and the two copies of every entry must be equal.

The set that leaves at a boundary is taken one cycle earlier, in the cycle of win_leave, with the kb_supd writes reserved at that instant. A result validated in the cycle of win_leave can already toggle bits of the leaving set's right half without sending it a delta, so a later instant would count such a result in part. In the cycle of win_leave the leaving slot still has its old generation and is still active, so the view of its entries holds every delta accepted for it. kb_wmem drops the deltas for the leaving slot from that cycle on, in the modify step and then by their old generation. The testbench adds the reserved ones as they appear on the ports, although they never reach the store. Every result validated before the instant is then in the comparison whole, and every later result is left out.

The left block of the leaving set has been replaced by the block that has just arrived, because every arriving row waits for the retirement read of its row. The testbench therefore keeps each row that retirement returns (ret_data XOR ret_flip, RET_LAT cycles after ret_valid) and takes the left half from the rows kept for block slot s - 1. The last of them returns before win_leave, because the kb_syn delta of the last arriving row is written at least three cycles after that row moved. These rows are final, because no toggle may reach a row after its retirement read. The right half is still whole in block slot s, because the next block moves no row before the cycle after win_leave. The set is compared only when all ROWS rows of its left half have been kept.

Every set is therefore compared in the cycle after each boundary from the one that activates it to the one before it leaves, and a last time in the cycle of the boundary at which it leaves. The forming set is not compared, because its kb_syn deltas arrive row by row.

Verification
------------

The bound checker ``kb_wmem_chk`` asserts that credits never go negative or above their start, that every accepted delta is written or dropped (a per-bank count that must be zero whenever the bank is idle), that no toggle is written to a row already read by retirement (``toggle_before_read``) or written by the arriving block, that no toggle is dropped for a rewritten row and that every ft_gen names the block of its slot (both waived by the plusarg ``+stale_toggles`` of the stale_toggle case), that every toggle is written within L_FT cycles of ft_valid, that a data plane bank never sees a read and a write in one cycle, that addresses stay within the carrier's store, that the clear lasts CLEAR cycles, that win_retire_slot and win_retire_ng follow the guard strobes, that the guard block is never behind the left half of the oldest set nor more than two blocks ahead of it (``guard_in_window``), that every retirement read finds its row retired since L cycles before (``read_retired_in_time``), and that every issue read of an active slot returns exactly RD_LAT cycles later the XOR of all deltas accepted for the entry, from a shadow model of the store.

The testbench in ``dv/tb/wmem`` drives the unit with a C++ model of its specified behaviour: window state, syndrome entries with their generations, data plane and flip plane. It checks every output in every cycle, every issue read and retirement read against the model, and at quiet points the last write report of every entry against the model syndrome. It runs from random RAM contents at three sizes: ROWS 64 with 16 lanes (all cases), ROWS 510 with 16 lanes (flush, toggle_run, guard_edge and issue_drain) and ROWS 8 with 4 lanes (all cases). The stale_toggle and guard_carry cases run on their own at ROWS 64. The testbench sends a guard strobe for every row 28 cycles before its read, and it sends random toggles only into rows the guard has not reached. The cases are listed below.

==============  ==========================================================================================
case            stimulus
==============  ==========================================================================================
clear           reset and two flushes, one during the clear, every read returns zero
back_to_back    kb_supd deltas to one entry per lane in consecutive cycles, reads of that entry
syn_merge       a kb_supd delta to the entry of every kb_syn delta in the same cycle, rows every cycle
stale           old generations, slots outside the window, deltas to the leaving slot at win_leave
read_race       every lane sends and reads in every cycle
toggle_run      toggles of one row in consecutive cycles, retirement one row per cycle
arrival_race    toggles in the bank of the next arriving row, rows every cycle
gating          retirement far behind arrival, so rows wait for their reads
flush           flushes under full traffic, one during the clear
random          all of the above at lower rates with random flushes
guard_edge      one flip bank of the guard block kept full of toggles for the first row past the guard, each offered 7 cycles after it was chosen, retirement at the specified rate
issue_drain     lane 0 read for issue in every cycle and sent a delta whenever it has a credit, at least nine deltas in ten cycles required
stale_toggle    toggles stamped for the retiring block into rows the arriving block has written, all of which must be dropped
guard_carry     toggles for the lowest open rows of rows 0 to 25 of the next block, chosen in every cycle from the last 34 rows of a block's reads through read gaps of 0, 20 and 200 cycles until the guard has passed row 25, and offered 7 cycles later (target test-wmem-guard-carry)
==============  ==========================================================================================
