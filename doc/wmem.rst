Window memory (kb_wmem)
=======================

kb_wmem holds the window of one carrier: the data plane and flip plane of its six block slots, the syndrome store of its six syndrome slots, and the window control that decides which sets are forming, active or leaving. There is one instance per carrier, and it shares no state with the other carriers. The unit is split into the window control (``kb_wmem_ctrl``), one syndrome lane bank per lane (``kb_wmem_synbank``), one flip bank per block slot and row modulo 4 (``kb_wmem_flipbank``), and the data plane RAMs in ``kb_wmem`` itself.

Parameters and constants
------------------------

===============  ==================  ===========================================================
name             default             meaning
===============  ==================  ===========================================================
ROWS             KB_ROWS (510)       block dimension
LANES            KB_LANES (16)       lane banks of the syndrome store, a power of two
GUARD            KB_GUARD (16)       rows ahead of the next retirement read that count as retired
SD_CREDITS       4                   queue entries per lane bank for kb_supd deltas
FT_CREDITS       4                   queue entries per flip bank for kb_supd toggles
ADDR_W           derived             SLOT_W + Q_W, must not be overridden
===============  ==================  ===========================================================

The derived wid ths are Q_W = ceil(log2(ceil(ROWS / LANES))), RPL = 2^Q_W rows per lane and ADDR_W = SLOT_W + Q_W. A syndrome bank address is a = RPL s + q = {s, q} for slot s and row within lane q, so row r = LANES q + lane. At full size RPL is 32 and ADDR_W is 8, which is the address 32 s + q of the specification. Addresses whose row is ROWS or more are never used.

==========  === ==  ==================================================================================
constant    val ue  meaning
==========  === ==  ==================================================================================
RET_LAT     2       cycles from ret_valid to ret_data and ret_flip
RD_LAT      2       cycles from rd_valid to rd_data
L_FT        9       most cycles from ft_valid to the cycle in which the toggle is written
CLEAR       6 R PL  cycles of the syndrome store clear (192 at full size)
==========  === ==  ==================================================================================

L_FT is 2 FT_CR EDITS + 1 for an even FT_CREDITS and 2 FT_CREDITS + 2 for an odd one.

Ports
-----

Vectors per lan e bank hold bank b in slice b. Vectors per flip bank hold bank k = 4 s + (r mod 4) for block slot s and row r in slice k. Widths use the names of ``kb_defs.vh`` (SYN_W 32, GEN_W 4, EPOCH_W 4, SLOT_W 3, ROW_W 9).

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
win_retire_slot  out    SLOT_W               block slot of the retiring block
win_retire_ng    out    ROW_W + 1            min(ROWS, N + GUARD) for the retiring block
win_leave        out    1                    win_forming becomes active and, when five sets are active, win_oldest leaves
win_clearing     out    1                    the syndrome store clear is running
===============  =====  ===================  ======================================================================

All outputs except row_ready and win_leave come from registers. row_ready depends on row_index and row_block0 in the same cycle. win_leave is high in the cycle in which the delta of the last row of the forming block is written, while win_forming, win_oldest and win_gen still show the old window. The new window shows from the next cycle. A flush in the same cycle cancels it.

Window control
--------------

The window control counts blocks from the rows that move. A row with row_index 0 starts a block: block 0 when row_block0 is set, the next block otherwise. Block n is written to block slot n mod 6, and the first six blocks after a flush go into slots that hold nothing to retire.

The forming slot is 1 after reset and after a flush, because block 0 has no set of its own. The generation of a slot is incremented when the slot starts forming, which is at the flush for slot 1 and at each activation for the slot that leaves. The activation happens in the cycle in which the delta of the last row of the forming block is written (win_leave). In that cycle the forming slot is marked active, the oldest active slot is marked inactive when five sets were active, and the slot after the forming one becomes the new forming slot. Up to five sets are active.

From the move of the last row of a block (other than block 0) until the activation, row_ready is low. The next row would otherwise be tagged by kb_syn with the old forming slot, which at that point still holds the oldest active set. With a kb_syn latency of L cycles from the row move to syn_valid, the first row of the next block can move L + 2 cycles after the last row of the previous one, 5 cycles with the kb_syn latency of 3.

Each block slot keeps the number of rows read by retirement (ret_row + 1 of the last read of that slot). The count is cleared when the set whose right half is the next block of that slot becomes active, which falls after the last read of the previous block of the slot and before the first read of the new one. An arriving row r of block n (n of 6 or more) waits until the count of its slot exceeds r, so the read of row r happens at least one cycle before the write.

The retiring block is the oldest block of the window that has not been read completely. kb_wmem follows it from the reads: a read of row r of slot s makes s the retiring slot with N = r + 1 rows read, and a read of row ROWS - 1 moves the retiring slot on to s + 1 modulo 6 with N = 0. After reset and after a flush the retiring slot is 0 with N = 0. win_retire_slot and win_retire_ng = min(ROWS, N + GUARD) are registers and reflect the reads made up to the cycle before.

Data plane
----------

The data plane is one 1R1W RAM of ROWS words of ROWS bits per block slot. The arriving row is written in the cycle it moves, and the retirement read uses the read port, so the two never meet. The row read in cycle t is registered after the slot multiplexer and leaves on ret_data in cycle t + 2.

Flip plane
----------

The flip plane is split into 24 banks, one per block slot and row modulo 4, each a 1R1W RAM of ceil(ROWS / 4) words of ROWS bits. A row word at address floor(r / 4) is read and written as a whole.

Each bank has three users. Retirement reads the row with the data plane, in the same cycle and with the same latency. The arriving row writes an all-zero word two cycles after it moves. Toggles from kb_supd enter a queue of FT_CREDITS entries and are applied as read-modify-writes: the word is read in one cycle and written back with the column inverted in the next. A toggle that follows a toggle of the same row by one cycle takes the column of the earlier toggle as well, because the word it read does not hold the earlier write yet. ft_credit is returned in the cycle after an entry leaves the queue.

Retirement reads and arrival clears own the ports. The head of the queue issues in a cycle in which the bank has no retirement read and no arrival clear is due in the next cycle. Rows of one block are read in order and arrive in order, at most one per cycle, so each of the two users takes a bank in at most one cycle of four. A toggle therefore issues within 2 FT_CREDITS cycles of ft_valid and is written one cycle later (L_FT). kb_supd must send no toggle for a row whose retirement read or arrival falls within L_FT cycles, which the guard of the specification covers with a margin.

Syndrome store
--------------

Each lane bank holds 6 RPL entries of {epoch, generation, syndrome} (40 bits). An entry reads as zero when its epoch differs from win_epoch or its generation from the current generation of its slot. The bank keeps two copies in 1R1W RAMs. Both are written by the read-modify-write pipeline and by the clear. The first copy is read by that pipeline and the second by issue reads.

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

Clear and flush
---------------

After reset and after each flush the clear writes every entry of every lane bank, in both copies, with a zero syndrome, the current epoch and the current generation of its slot. It takes 6 RPL cycles, one address per cycle in all banks at once, starting in the cycle after the reset or flush. win_clearing is high and row_ready is low while it runs. A flush during the clear starts it again.

A flush increments the epoch and the generation of slot 1, clears the active mask, sets the forming and oldest slots to 1, restarts the block count and clears the read counts. Queued kb_supd deltas and toggles are marked dead and leave their queues one per cycle, each returning its credit, without reaching a RAM. Deltas and toggles that arrive during the clear are dropped the same way, and a kb_syn delta during the clear is dropped at once. kb_supd must send no delta or toggle of the old epoch after win_clearing falls. A delta that does arrive later carries a generation that no longer matches (slot 1) or names a slot outside the window, and it is dropped.

Testbench view
--------------

The top-level testbench reads the window of carrier c through VPI. ``dv/tb/top/top.vlt`` marks the signals below ``public_flat_rd``, so the view needs no change to the RTL. Names are relative to ``kb_top.g_carrier[c].u_wmem``, except the reservation lists, which sit in ``kb_top.u_supd.g_carrier[c].u_carrier.u_bank``. In the table, s is a block or set slot, r a row, l a lane bank (r mod LANES), q = floor(r / LANES) and k = 4 s + (r mod 4) a flip bank.

===================================================  ===================  =================================================================================================
name                                                 width                content
===================================================  ===================  =================================================================================================
``g_data[s].u_ram.mem[r]``                           ROWS                 data plane row r of block slot s, column C in bit C
``g_flip[k].u_bank.u_ram.mem[floor(r / 4)]``         ROWS                 flip plane row r of block slot s
``g_lane[l].u_bank.u_update_ram.mem[RPL s + q]``     40                   syndrome entry of row r of set slot s: syndrome in bits 31:0, generation in 35:32, epoch in 39:36
``g_lane[l].u_bank.u_issue_ram.mem[RPL s + q]``      40                   second copy of the entry, equal to the first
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
``g_lane[l].u_bank.queue_valid_reg``                 SD_CREDITS           occupied entries of the kb_supd delta queue
``g_lane[l].u_bank.queue_live_reg``                  SD_CREDITS           live entries, not marked dead by a flush
``g_lane[l].u_bank.queue_addr_reg``                  SD_CREDITS x ADDR_W  bank address of each entry
``g_lane[l].u_bank.queue_gen_reg``                   SD_CREDITS x GEN_W   generation of each entry
``g_lane[l].u_bank.queue_delta_reg``                 SD_CREDITS x SYN_W   delta of each entry
``g_lane[l].u_bank.modify_valid_reg``                1                    a delta is in the modify step and is written at the end of the cycle
``g_lane[l].u_bank.modify_addr_reg``                 ADDR_W               its bank address
``g_lane[l].u_bank.modify_gen_reg``                  GEN_W                its generation
``g_lane[l].u_bank.modify_delta_reg``                SYN_W                the delta
``g_flip[k].u_bank.queue_valid_reg``                 FT_CREDITS           occupied entries of the toggle queue
``g_flip[k].u_bank.queue_live_reg``                  FT_CREDITS           live entries
``g_flip[k].u_bank.queue_addr_reg``                  FT_CREDITS x 7       floor(r / 4) of each entry
``g_flip[k].u_bank.queue_col_reg``                   FT_CREDITS x ROW_W   column of each entry
``g_flip[k].u_bank.modify_valid_reg``                1                    a toggle is in the write stage and is written at the end of the cycle
``g_flip[k].u_bank.modify_addr_reg``                 7                    its floor(r / 4)
``g_flip[k].u_bank.modify_col_reg``                  ROW_W                its column
``g_flip[k].u_bank.zero_valid_reg``                  1                    the arrival clear of the bank is written at the end of the cycle
``ret_valid``, ``ret_slot``, ``ret_row``             ports                retirement read of this cycle
``ret_data``, ``ret_flip``                           ports                rows of the retirement read made RET_LAT cycles earlier
``sd_valid``, ``sd_addr``, ``sd_gen``, ``sd_delta``  ports                kb_supd deltas of this cycle
``ft_valid``, ``ft_row``, ``ft_col``                 ports                kb_supd toggles of this cycle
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

The bound checker ``kb_wmem_chk`` asserts that credits never go negative or above their start, that every accepted delta is written or dropped (a per-bank count that must be zero whenever the bank is idle), that no toggle is written to a row already read by retirement or written by the arriving block, that every toggle is written within L_FT cycles of ft_valid, that addresses stay within the carrier's store, that the clear lasts CLEAR cycles, that win_retire_ng follows the read count of the retiring slot, and that every issue read of an active slot returns exactly RD_LAT cycles later the XOR of all deltas accepted for the entry, from a shadow model of the store.

The testbench in ``dv/tb/wmem`` drives the unit with a C++ model of its specified behaviour: window state, syndrome entries with their generations, data plane and flip plane. It checks every output in every cycle, every issue read and retirement read against the model, and at quiet points the last write report of every entry against the model syndrome. It runs from random RAM contents at three sizes: ROWS 64 with 16 lanes (all cases), ROWS 510 with 16 lanes (the flush and toggle cases) and ROWS 8 with 4 lanes (all cases). The cases are listed below.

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
==============  ==========================================================================================
