Keelback-FEC interface specification
====================================

Keelback-FEC encodes and decodes four independent carriers with a hard-decision staircase code of rate 239/255. Each carrier has a 320-bit line interface toward the DSP and a 256-bit AXI4-Stream interface toward the client in each direction. All carriers share one pool of sixteen syndrome decoders. A carrier that loses lock, is reconfigured or carries only noise never takes the floor slots of the other three or changes their latency, and it never changes the data of a carrier that decodes with skipping on (see Correction target). The block runs on one clock of 400 MHz (2.5 ns) and has one synchronous, active-low reset.

This document fixes everything seen at the ports and registers. Numbers that appear here are also defined in ``rtl/include/kb_defs.vh`` and, for software, in ``sw/kb_regs.h``.

Ports
-----

Carrier c (0 to 3) owns bits [320c+319:320c] of the line buses, [256c+255:256c] of the client data buses and bit c of every per-carrier strobe.

=====================  =====  =========  ==========================================================
port                   dir    width      description
=====================  =====  =========  ==========================================================
clk                    in     1          clock, rising edge
rst_n                  in     1          synchronous reset, active low
s_line_data            in     4 x 320    received hard decisions from the DSP
s_line_valid           in     4          s_line_data of the carrier holds a word
m_line_data            out    4 x 320    coded transmit line words
m_line_valid           out    4          m_line_data of the carrier holds a word
s_axis_tdata           in     4 x 256    transmit client data
s_axis_tvalid          in     4          AXI4-Stream valid
s_axis_tready          out    4          AXI4-Stream ready
m_axis_tdata           out    4 x 256    received, corrected client data
m_axis_tvalid          out    4          AXI4-Stream valid
m_axis_tready          in     4          AXI4-Stream ready
m_axis_tlast           out    4          last payload word of a block
m_axis_tuser           out    4          with tlast: the block was cut short by a flush
s_apb_psel             in     1          APB4 select
s_apb_penable          in     1          APB4 enable
s_apb_pwrite           in     1          APB4 write
s_apb_paddr            in     12         byte address
s_apb_pwdata           in     32         write data
s_apb_pstrb            in     4          write strobes
s_apb_pprot            in     3          protection type, ignored
s_apb_prdata           out    32         read data
s_apb_pready           out    1          transfer done
s_apb_pslverr          out    1          transfer error
irq                    out    1          level interrupt, active high
=====================  =====  =========  ==========================================================

The line interfaces have no flow control. A word is taken on every cycle where its valid is high. The client interfaces follow AXI4-Stream: a word moves on a cycle where valid and ready are both high, and valid never waits for ready. Bit b of a line word is the stream bit 320w + b of word w, and bit b of a client word is payload bit 256n + b of word n, so the first bit of each stream is the least significant bit of the first word.

The line carries at most 128 Gb/s and the client 102.4 Gb/s. A carrier at the nominal rate has line valid on 83.4% of cycles, and its client moves 952 words per block interval.

Code and frame
--------------

Component code
~~~~~~~~~~~~~~

Every row of the concatenation [B(i-1)^T B(i)] of two neighbouring blocks is a codeword of a shortened, extended binary BCH code of length 1020 with 32 check bits, a (1020, 988) code. The code is built over GF(2^10) with the primitive polynomial p(x) = x^10 + x^3 + 1, and alpha is a root of p(x). Its generator is

  g(x) = (x + 1)^2 m1(x) m3(x) m5(x)

where mk(x) is the minimal polynomial of alpha^k. The code corrects every pattern of up to three errors and detects every pattern of four.

Element k of a codeword row (k = 0 is the leftmost element of [B(i-1)^T B(i)], k = 1019 the rightmost) is the coefficient of x^j with j = 1019 - k. For row r of the set whose right half is block B(i):

* the left half holds column r of B(i-1), and its element R (0 to 509) is bit B(i-1)[R][r] at position j = 1019 - R;
* the right half holds row r of B(i), and its element 510 + C is bit B(i)[r][C] at position j = 509 - C.

The 32 parity bits of row r of B(i) are its columns 478 to 509, which are positions 31 down to 0. Encoding is systematic. The 988 message bits sit at positions 32 to 1019 and form the polynomial m(x), and the codeword is c(x) = m(x) + (m(x) mod g(x)), so the parity bits are the remainder of m(x) divided by g(x). Positions 1020 to 1022 belong to the unshortened code and never carry a bit.

The block dimension ROWS is a parameter of the RTL (510 in the product). At a reduced dimension the same rules apply with 2 ROWS in place of 1020: positions run from 0 to 2 ROWS - 1, the right half holds positions ROWS - 1 down to 0, and every position from 2 ROWS upward is shortened.

Syndrome
~~~~~~~~

The 32-bit syndrome of a received row v(x) is laid out as follows.

========  =====  ====================================================
bits      name   value
========  =====  ====================================================
9:0       S1     v(alpha)
19:10     S3     v(alpha^3)
29:20     S5     v(alpha^5)
30        Pe     XOR of the bits at even positions
31        Po     XOR of the bits at odd positions
========  =====  ====================================================

A GF(2^10) element is held as a 10-bit vector whose bit b is the coefficient of alpha^b. A row is a codeword exactly when its syndrome is zero, because (x + 1)^2 divides v(x) exactly when v(1) = 0 and v'(1) = Po = 0. The syndrome is linear. A bit at position j contributes the column

  h(j) = {j odd, j even, alpha^(5j), alpha^(3j), alpha^j}

(bit 31 first), and flipping that bit XORs h(j) into the syndrome. The table of h(j) for j = 0 to 1023 is generated by ``rtl/tables/gen_tables.py`` into ``kb_rom_h``.

Decoding outcome
~~~~~~~~~~~~~~~~

A decode of syndrome S with position limit L has one of three outcomes:

* clean, when S = 0;
* corrected, when S is not zero and an error pattern E of weight 1 to 3 exists with H E = S and every position of E below both 2 ROWS and L. The decoder returns the positions of E;
* rejected, in every other case.

The minimum distance is 8, so the pattern E of a corrected outcome is unique. A syndrome produced by four errors is always rejected. A syndrome produced by five or more errors is rejected or decoded to a wrong pattern (a miscorrection). The engine and the reference model must both match the outcomes computed by ``dv/model/gen_vectors.py``, which builds the code independently.

Block layout
~~~~~~~~~~~~

A block B(i) is 510 rows of 510 bits, sent row by row from row 0, each row from column 0. A block is 260,100 stream bits, and stream bit 510 r + C of a block is B[r][C]. Columns 0 to 477 of each row carry information and columns 478 to 509 carry parity.

=================  ==========================  ===========================================
columns of row 0   content                     notes
=================  ==========================  ===========================================
0 to 47            alignment marker            bit b of 48'hF3A51C6E0B97 in column b
48 to 67           header                      header bit b in column 48 + b
68 to 477          payload bits 0 to 409       scrambled
478 to 509         parity
=================  ==========================  ===========================================

Rows 1 to 509 carry payload in columns 0 to 477, continuing the payload bit count, so a block carries 243,712 payload bits, which are 952 client words. The marker and header are not scrambled.

========  ===========  ==============================================================
header    name         meaning
========  ===========  ==============================================================
15:0      SEQUENCE     transmit block count, modulo 2^16
16        JUSTIFY      client word 951 of this block is a justification word
19:17     (zero)
========  ===========  ==============================================================

The payload is scrambled by adding the sequence of the generator x^31 + x^28 + 1. The generator restarts at every block with all 31 state bits set. Its output bit n, for n from 0, is s(n + 31) where s(0) to s(30) are 1 and s(k) = s(k - 31) XOR s(k - 28), and it is added to payload bit n.

The first block of a transmission is encoded against an all-zero B(-1), and its SEQUENCE is 0.

Transmit path
-------------

The transmitter of a carrier starts a block every 975 or 974 cycles, in the repeating pattern 975, 975, 975, 975, 974. The average interval of 974.8 cycles carries 243,712 payload bits in 2,437 ns, which is 100.005 Gb/s, so a client at exactly 100 Gb/s is never held back for long. The line words of consecutive blocks form one unbroken bit stream. A line word is sent on a cycle chosen by a rate accumulator so that exactly 260,100 bits leave in each block interval on average. The first block starts 16 cycles after the first cycle in which the transmitter is enabled, so that the FIFO can fill, and the first valid line word carries its marker at bit 0. A word whose first bit is at offset o of block k, of length L (975 or 974 cycles), is sent D + ceil(o L / B) cycles after the start of the block, where B = ROWS^2 and D = 10 + ceil(320 x 975 / B), which is 12 at 510 rows and 13 at 354.

Client words enter a 16-word FIFO. A block takes 952 words, or 951 when the framer justifies it. At the start of each block the framer looks at the FIFO level. When fewer than 8 words are waiting, the block is justified: header bit JUSTIFY is set, client word 951 of the block is a fixed fill word (zero before scrambling), and the receiver drops it. This keeps the transmit FIFO near half full for any client between 99.98 and 100.005 Gb/s.

When a payload word must be built into a row and the FIFO is empty, a fill word (zero before scrambling) takes its place, the word is counted in TX_UNDERRUN, and the UNDERRUN alarm is raised. The receiver cannot tell such a word from data. A word is taken from the FIFO no earlier than 64 cycles before the line word that carries its first bit, so a client that keeps its FIFO above one word never underruns.

While the transmitter is disabled, m_line_valid stays low and s_axis_tready is low. A disable takes effect in its first cycle: the block in progress is cut short, the FIFO contents are dropped, and a later enable starts a new transmission with SEQUENCE 0 and an all-zero B(-1). The FIFO level that decides justification is the level at the start of the block, when every word of the previous block has been taken. One justified word per block lets the framer follow a client down to 99.90 Gb/s.

A justified block is counted in TX_JUSTIFY D + 1 cycles after its block start, or D + 2 when its header (column 67 of row 0) ends past the line word that holds bit 0 of the block. At 510 rows this is the cycle after the line word that carries the last bit of the header is sent. A block is not counted when a disable takes effect before the cycle in which it would be counted; at 510 rows that is a disable that cuts the block short before that line word is sent. A disable written to TX_CFG takes effect in the cycle after a block start, so that block is never counted. A fill word is counted in TX_UNDERRUN in the cycle after it is taken, whether or not its row is later sent, so TX_UNDERRUN includes the fill words of a block cut short by a disable. The justification word of a justified block is not counted in TX_UNDERRUN.

Receive path
------------

Marker search and lock
~~~~~~~~~~~~~~~~~~~~~~

The receiver searches for the marker at every bit offset of the line stream. A receiver is in one of three states.

==========  ===================================================================================================
state       behaviour
==========  ===================================================================================================
HUNT        every offset is compared with the marker. An exact match of all 48 bits makes the offset a candidate and moves to CONFIRM.
CONFIRM     the marker is expected 260,100 bits after the previous one. A compare with at most 6 differing bits counts as good. Two good compares in a row move to LOCK; a bad compare returns to HUNT.
LOCK        the marker is expected every 260,100 bits. At most 6 differing bits is good and clears the bad count. A bad compare counts, and the block boundary is kept where it was expected. Four bad compares in a row are a loss of lock.
==========  ===================================================================================================

The block whose marker moved the receiver into LOCK is the first block after lock. It and the two blocks after it are priming blocks (see Window). The receiver leaves LOCK and flushes the carrier on a loss of lock, on a rate alarm, on a line stop, or when the receive direction is disabled. After an enable that applies at the end of cycle A, the hunt covers every marker that ends in a line word taken in A + 1 or later. Whether it finds one that ends in a word taken in the 8 cycles before is free.

Line stop and rate alarm
~~~~~~~~~~~~~~~~~~~~~~~~

In LOCK, a carrier on which no complete 510-bit row has arrived for 64 cycles has a line stop: the LINE_STOP alarm is raised and the carrier is flushed. At the nominal rate a row arrives every 1.91 cycles on average.

Arriving rows wait in an ingress buffer of 8 rows until the row of the same number of the retiring block has been read. When a row arrives to a full buffer, the RATE alarm is raised and the carrier is flushed. This happens when the line runs faster than the transmit pacing of this document allows. A line that runs slower is accepted.

Window
~~~~~~

A receiving carrier keeps six block slots. Block n after lock (n = 0 for the first) is held in slot n mod 6. The set n is the codeword set [B(n-1)^T B(n)] for n >= 1, and its syndromes are held in syndrome slot n mod 6. Block 0 has no set of its own.

Set n is forming while block n arrives, and it becomes active when the last row of block n has been written. At the same moment set n - 5 leaves the window. The scheduler learns of the activation one cycle before it (see Scan order). Up to five sets are active (2,550 codewords). The syndrome slot of the set that leaves becomes the forming slot of the next set.

Blocks 0, 1 and 2 after lock are priming blocks. They are decoded and retired like any block but not delivered to the client, and each is counted in PRIMING. Block 0 is the left half of set 1 and lies in no other codeword, so about a fifth of the rows of set 1 keep four or more errors at the target input error rate, and the residue of block 0 leaves blocks 1 and 2 less protected than later blocks. Block 3 is the first block delivered.

Retirement
~~~~~~~~~~

Retirement runs on a timer per carrier and never waits for decoding. When the line word that holds bit 0 of a block's marker is taken (at cycle T), a timer is armed for that block. Row r of the block is read at cycle T + 5850 + floor(19 r / 10) + K_READ, where K_READ is a fixed pipeline constant of the design of at most 4 cycles. A larger constant would let arriving rows at the nominal rate pile up in the ingress buffer. Row 509 is read 967 cycles after row 0, so the reads of one block end before those of the next begin.

The block whose rows are being read is the retiring block. The read of row r of a retiring block always comes before the write of row r of the block that arrives in the same slot.

The first client word of a block is complete once the row that holds its last bit (payload bit 255) has been read. Row 0 carries ROWS - 100 payload bits and every later row ROWS - 32, so that row is r1 = 0 when ROWS - 100 is at least 256, and otherwise the smallest r1 for which (ROWS - 100) + r1 (ROWS - 32) is at least 256. The first client word of block n is presented at T + 5850 + floor(19 r1 / 10) + K_OUT for every block n >= 2, where K_OUT = 10 is a fixed constant of the design, as long as the client buffer holds no word of an earlier block when that word is due. The delay of 5,850 cycles, the row pacing and K_OUT are the same at every block dimension, so only r1 follows the size.

=====  ==  ==================  ==============================================================================
ROWS   r1  first client word   measured by
=====  ==  ==================  ==============================================================================
510    0   T + 5860            ``make test-top-latency4``
354    1   T + 5861            ``make gl-loop-rtl``
126    3   T + 5865            not built, because kb_rxsync needs 320 rows and kb_txfrm 256 information bits per row
=====  ==  ==================  ==============================================================================

After backpressure the buffer drains by 23 words per block interval (975 - 952) with the client always ready, so a full buffer delays at most the three blocks that follow.

A row counts as retired from a fixed number of cycles before its read. With t_r the read cycle of row r of a block, the row is retired in every cycle t >= t_r - L, with the guard L = 27 cycles given under Guard. This holds for every block whose timer is armed, so the retired rows keep moving through the cycles between the reads of two blocks (about 8 at the nominal rate, more when the DSP holds valid low), and the first rows of the next block become retired while the last rows of the retiring block are still being read. A correction that would flip a retired bit is rejected whole.

Because the reads of one block end before those of the next begin, the retired bits of a carrier are the bits of every block older than the guard block, which is the oldest block with a row not yet retired, and the rows of the guard block below a count NG. When the last row of a block is retired, the guard block becomes the next block with NG = 0, also while a read gap follows. kb_wmem shows the guard block and NG on win_retire_slot and win_retire_ng. kb_supd registers the window state at its ports and judges each result against the values of the cycle before the judgment. After reset and after a flush the guard block is block 0 with NG = 0, and no row is retired until block 0 comes within L cycles of its first read.

Guard
~~~~~

Every toggle of an applied result is written to the flip plane before the retirement read of its row. The guard L is the longest time from the judgment of a result to the write of its toggles:

====================================================  =======================
step                                                  cycles
====================================================  =======================
the cycle of the judgment                             1
kb_supd offers the toggle on ft_valid (S_LAT)         at most 7
kb_wmem writes the toggle (L_FT)                      at most 19 (13 as built)
====================================================  =======================

A result judged in cycle t therefore has written its toggles by the end of cycle t + 26. The judgment sees the window state of cycle t - 1, and a row that is not retired in cycle t - 1 is read in cycle t + L or later, so the write comes first. kb_wmem counts every cycle its flip bank spends on retirement reads, arrival clears and earlier toggles in L_FT (see doc/wmem.rst). The guard is stated in cycles, so it does not depend on the row pacing or on how many rows fall into L.

Client output
~~~~~~~~~~~~~

Each retired row of a delivered block contributes its information columns (478 bits, or 410 for row 0), after correction and descrambling, to the client stream. The 952 client words of a block (951 when its header has JUSTIFY set) are presented in order, and the last has m_axis_tlast set. A corrected bit is the received bit XOR the XOR of all flips applied to it.

The client output has a 64-word elastic buffer, and retirement never waits for it. When m_axis_tvalid has been high without m_axis_tready for more than BP_LIMIT cycles, the BACKPRESSURE alarm is raised. Words enter the buffer one per cycle in stream order, and a word completed in the same cycle as an earlier one waits up to two cycles to enter. A word that enters the buffer in cycle t can be presented from cycle t + 3. A word that finds the buffer full when it enters is dropped and counted in CLIENT_DROP. The buffer is full when it holds 64 words that the client has not taken, the word presented on m_axis_tdata included, and the place of a word taken by the client is free from the next cycle. A stall that fills the buffer therefore drops one run of consecutive words, and every word that enters after the first cycle in which the client takes a word again is kept, as long as the client stays ready. When the last word of a block is dropped, no word of that block carries m_axis_tlast, and the next block follows its kept words directly. When a carrier is flushed while a packet is open at the client, that is while the last word that entered the buffer did not carry m_axis_tlast, one zero word with m_axis_tlast and m_axis_tuser set closes the packet. This also closes a packet left open by a dropped last word. The words of the flushed block that have not entered the buffer before the cycle of the flush are discarded and not counted. The closing word enters the buffer in the first cycle after the flush in which the buffer is not full, ahead of every later word, and a word of a later block that is completed from the cycle after the flush up to and including that cycle is dropped and counted in CLIENT_DROP. A flush while no packet is open sends no closing word.

Decoding pool
-------------

Lanes and slots
~~~~~~~~~~~~~~~

Codeword row r of any set belongs to lane r mod 16, and engine k decodes only lane-k codewords. Each engine takes one syndrome per cycle, so the pool has 15,600 decode slots in each scheduling interval of 975 cycles. The scheduling interval is global, starts at reset, and is independent of every carrier's block timing.

A carrier is active when its receive direction is enabled and in LOCK. An active carrier is guaranteed a floor of 2,550 slots per interval whenever it has that much ready work. Slots left over after the floors (5,400 per interval when all four are active, plus any floor slots that are not used) go to carriers with ready work in proportion to their programmed weights.

Ready codewords
~~~~~~~~~~~~~~~

A codeword is dirty when its syndrome has changed since it was last issued and the change left it nonzero. Every syndrome write sets the dirty bit when the new syndrome is nonzero and clears it when it is zero. Issue clears dirty and marks the codeword in flight. A result that is discarded sets dirty again while the codeword's set is still in the window. When a set and a clear of one dirty bit meet in the same cycle, the set wins.

A codeword is ready when it is in an active set that is not closed (see Scan order), not in flight, and dirty. With skipping turned off for a carrier (RX_CFG.SKIP_OFF), every codeword of an active set that is not closed and not in flight is ready. At most one decode of a codeword is in flight at a time.

Scan order
~~~~~~~~~~

For each carrier and lane the codewords are numbered p = 32 s + q, where s is the syndrome slot (0 to 5) and q = floor(r / 16) is the row within the lane, so row r = 16 q + lane. Positions whose row is 510 or more do not exist. Codewords are found ahead of their grant and held as candidates, up to two per carrier and lane, in a queue. A held candidate is kept out of the scan until it leaves the queue, and a granted one until its release, so no codeword is queued or issued twice.

Each carrier and lane keeps a pointer. A position is open in cycle t when it exists, is neither held nor in flight, is dirty or had SKIP_OFF set in cycle t - 1, its set was active in cycle t - 1, and its carrier was not flushed in cycle t - 1. The scan looks one cycle back. In every cycle t in which the queue holds fewer than two candidates at its start, the scan takes the first position at or after the pointer, wrapping from 191 to 0, among the positions that were open in cycle t - 1 and were not taken in cycle t - 1. The position is added to the queue, and the pointer moves to the next position after it. The candidate carries the epoch and the generation of its slot as they were in cycle t - 2, the window under which it was open. The pointer is 0 and the queue is empty after reset and after a flush, and nothing is taken in the first cycle after either.

The head of a queue is granted only if, in the cycle of the grant, its epoch and generation still match the window, its set is active and it is still ready. In every cycle where its carrier is ranked, a head that fails this check is dropped from the queue and its position is open again from the next cycle. The result of a granted codeword carries the epoch and generation of the candidate.

The set that leaves in cycle L (the strobe of Window) is known inside the design one cycle ahead, because the delta of the last row of the forming block is then on its way into the syndrome store, so the candidates of the leaving slot are removed in cycle L - 1. At the end of L - 1 every held candidate of the oldest slot leaves the queue, whether or not the carrier is ranked, together with the head that is granted or dropped in L - 1, and the slot's positions stop being held. The candidates that stay keep their order. In L - 1 the scan takes a position when fewer than two candidates outside the oldest slot are held at the start of the cycle, and the position taken goes behind them. None of the takes of L - 1, L and L + 1 comes from the leaving slot. Each is the first position at or after the pointer, wrapping, among the positions it would otherwise choose from, less those of the leaving slot. The oldest set is still active in L - 1, so its head is checked, granted or dropped there like any other, and its held candidates still count for the floor and deficit groups (see Ranking). No candidate of the leaving slot is held in L. When the carrier is flushed in L the set does not leave, and the flush empties the queue as usual.

A result that kb_supd judges after its set has left is discarded, so the oldest set is closed some cycles before its leave, as far ahead as the trip from a grant to the judgment of its result needs. The leave follows the kb_syn delta of the last row of the forming block, and kb_syn presents at most one delta per cycle, in row order. Let N be the rows of the forming block whose delta has been presented before cycle t (the row of the latest delta plus one, and 0 after reset, after every activation strobe and after a flush), and W the judging backlog of the carrier in cycle t (``result_backlog`` of kb_supd, below). The carrier starts closing in cycle t when five sets are active, the carrier is neither flushed nor sees the activation strobe in t, and 510 - N < 18 + W. It is closing from cycle t + 1 up to and including the cycle of the next activation strobe or of a flush, and a later fall of W does not end it. In every closing cycle the oldest slot is treated as in L - 1: at the end of the cycle its held candidates leave the queue beside the head that is granted or dropped, and the take skips it and takes when fewer than two candidates outside it are held. The take of the cycle after a closing cycle skips the slot that was the oldest in that closing cycle, which after the strobe of L is the leaving slot. From the second closing cycle on the oldest set is closed. Its codewords are not ready and none of them is held, so none is granted. In the first closing cycle a held candidate of the oldest set can still be granted.

The judging backlog W counts the cycles that kb_supd needs for the corrected results of the carrier in its result queue, served at the rate that the specification guarantees (four results and two flips per cycle). From one cycle to the next W falls by one while it is positive, and the corrected results that entered the carrier's result queue in the cycle before (n results with f flips in all) add max(ceil(n / 4), ceil(f / 2)). W saturates at 63 and a flush of the carrier clears it.

A grant of the oldest set in cycle g therefore comes at least 16 + W cycles before the leave, with W taken in cycle g - 2. The 18 rows are the 14 cycles from a grant to the judgment of its result through an empty result queue (the read in the cycle after the grant, RD_LAT = 2, the engine request, 7 cycles in the engine, the result stage, the skid FIFO and the candidate registers of kb_supd), 2 because the decision of cycle t governs the grants from cycle t + 2, and 2 for the results of the grant's own return cycle in lower lanes and for the cycles by which W follows its results. The result of such a grant is judged before the leave when the backlog of cycle g - 2 is all the work ahead of it. Results still in the engines or the result stage in cycle g - 2 are not counted, so a burst of corrections that starts within about 16 cycles of the leave can still leave a grant of the oldest set without effect, and so can writes that wait for bank room, which W leaves out. At the nominal row rate a row arrives every 1.91 cycles, so the oldest set is closed for about twice as many cycles as the rule needs.

The cutoff is used only at a size whose largest cutoff, 18 + 63 = 81 rows, stays below a quarter of a block, that is when 4 x 81 < ROWS: at 510 and 354 rows, and not at 126, 64 or 8 rows. At the other sizes no carrier is ever closing, and a grant of the oldest set can be a lost slot. One made fewer than 14 cycles before the leave, plus the judging cycles of the results ahead of it, is judged after the leave and discarded, its codeword is not marked dirty again, and the slot still counts toward the floor and toward interval_slots. The reference model has no result queue and takes W = 63 in every cycle, so it never grants the oldest set later than the design does.

A lane of a carrier therefore holds a checked head in cycle t, the cycles of a leave and of closing included, when the carrier was not flushed and had SKIP_OFF set in cycles t - 3 to t, and at the start of cycle t - 2 the lane had at least three codewords outside the oldest slot that were ready in cycles t - 3 and t - 2. At most two of them are held and one more can be taken in t - 2, so the take of t - 1 finds a position, and a full queue loses at most one candidate per cycle.

Ranking
~~~~~~~

Carriers are ranked in every cycle and lane. The order among carriers is formed in cycle t - 1 from registered state and used in cycle t, while the part of its floor that a carrier has not yet received is kept exactly, from the grants of every cycle. Each lane grants the head of the highest-ranked carrier whose head passes the check above, in this order:

1. carriers in the floor group of the lane, in a rotating order that advances by one carrier every cycle;
2. carriers in the deficit group of the lane, in the deficit order;
3. the other carriers, in the deficit order.

Each carrier keeps a deficit for every lane, and the deficit order is formed per lane. It puts carriers with a nonzero weight before carriers with weight 0, then orders by the lane deficit plus the lane refill M_l W_c, larger first, and breaks ties by the lower carrier number. The order used in cycle t takes the deficits at the start of cycle t - 1 and the refills formed in cycle t - 2 (see the refill rule below). The refill is added so that a carrier with a small weight whose deficit sits near zero does not rank above the heavier carriers while every deficit of the lane waits for the next refill.

Let R be the number of slots a carrier still needs to reach 2,550 in the current interval. A carrier is in the floor group of a lane when it holds a candidate in that lane and fewer than R of its lower-numbered lanes hold one. With R of 16 or more this is every lane in which it holds a candidate. In the cycle in which a carrier reaches its floor it is in the floor group only in its first R lanes that hold a candidate, and it ranks by its deficit in the others. Because held candidates are counted, whether or not they pass the check, a carrier never receives more than R floor-group slots in a cycle, and so exactly 2,550 in an interval when it has enough ready work. From the next cycle R is 0 and the carrier ranks by its deficit in every lane.

A carrier outside the floor group of a lane is in the deficit group of that lane in cycle t when its weight is nonzero, it holds a candidate in the lane, and its lane deficit at the start of cycle t plus the refill that the lane adds to it in cycle t (below) is positive.

A carrier is not ranked while kb_supd holds credit_ok low for it (see Issue and results), so a carrier whose results are slow to apply throttles only itself. A slot belongs to the interval in which its syndrome is read, one cycle after its grant, so R returns to 2,550 for the grants of the last cycle of every interval, and every active carrier enters an interval in the floor group.

Deficits are counted in units of 1/COST of a slot, where COST is the smallest power of two at or above 255 times the number of carriers (1,024 for four carriers). Every slot granted outside the floor group of its lane is a spare slot, and it is charged to the lane deficit of its carrier and lane in the cycle of its grant, so the deficit at the start of cycle t + 1 includes every spare slot of cycle t. A carrier is backlogged in a lane in a cycle when it is active, credited and not being flushed, and holds a ready codeword (as defined above) in that lane. It is eligible in the lane when it is backlogged there and has R = 0. For every lane l the refill rule is:

* A refill is due in lane l in cycle t when at least one carrier was eligible in lane l in cycle t - 1 and every carrier that was eligible there then holds a lane deficit of zero or less at the start of t.
* M_l is the smallest power of two for which M_l times the sum of the weights of the carriers eligible in lane l in cycle t - 1 is at least COST, and 1 when that sum is 0.
* When a refill is due, every carrier c that was backlogged in lane l in cycle t - 1 adds min(M_l W_c, max(0, 4 M_l W_c - D)) to its lane deficit D, where W_c is its weight (WEIGHT, 0 to 255) in cycle t - 1. A refill therefore never raises a deficit above four refills and never lowers one.
* The refill is added and the spare slot of the lane, if the carrier took it, subtracts COST. A result below -2 COST is raised to -2 COST. A carrier that is not ranked in cycle t keeps its lane deficits instead, so a cycle without credit neither pays its debt nor drops its credit.
* A carrier that is inactive in cycle t, or whose weight in cycle t is 0 or differs from its weight in cycle t - 1, ends cycle t with a lane deficit of 0 in every lane. A carrier that is ranked in cycle t and holds no ready codeword in lane l ends cycle t with a lane deficit of 0 in lane l.
* In the second-last cycle of an interval, a carrier whose floor grants of the interval, those of that cycle included, are fewer than 2,550 ends the cycle with min(D, 0) in every lane, where D is its lane deficit after the steps above.

The weights of the eligible carriers of a lane sum to at most 1,020, so M_l times that sum lies between COST and 2 COST, and one refill of a lane is worth one to two of its slots. A lane deficit can pay for at most one slot per cycle, and the lane charges it in the same cycle, so a carrier in the deficit group of a lane is owed the slot it is granted there. Only eligible carriers decide when a refill is due and set M_l, because a carrier in the floor group takes its slots by the floor and could hold a positive deficit, or a large weight, without taking part in the spare slots. Carriers in the floor group still take refills, so that a carrier which reaches its floor later in an interval than the others misses no refill, and the cap of four refills is in proportion to the weight for the same reason. The cap binds only carriers in the floor group, because an eligible carrier holds a deficit of zero or less whenever a refill is due. A new weight starts every lane deficit from 0, because a balance earned or owed at the old weight would otherwise be paid out at the new one. A carrier with weight 0 is charged for no spare slot, and it receives one only in a lane where no carrier with a nonzero weight has a head that passes the check.

The lane deficits bound what any carrier can owe or be owed, whatever its earlier work, lanes, credit or weights. A lane deficit is never below -2 slots, so a carrier enters saturation at most 32 slots in debt. After a refill that is due, an eligible carrier holds at most one refill, less than 2 slots. A carrier in the floor group holds at most four refills in a lane, 8 W_c / S slots where S is the weight sum of the eligible carriers, and it keeps none of that when it ends an interval short of its floor. A ranked carrier that had no ready codeword in a lane in cycle t holds a lane deficit of 0 there at the start of t + 1, so a debt that a carrier runs up in a lane is owed only to the carriers that had work in that lane, and it ends when the carrier's own queue there empties.

An active carrier whose ready work keeps a checked candidate in every lane in every cycle of an interval receives at least 2,550 slots in it. A carrier with less ready work is still served in every lane: in the cycles in which it holds credit_ok and is at least 32 slots short of its floor, a ready codeword of the carrier is issued within 768 such cycles of becoming ready. The scan reaches it after at most the other positions of its lane, and the floor-group rotation puts the carrier first in the lane at least once in every 4 cycles, so each queue position before it is granted or dropped within 4 of those cycles. The only condition that can hold such a carrier below its floor is the withdrawal of credit_ok by kb_supd, which happens when its own flips exceed its share of the flip budget, so it throttles only itself.

Under saturation (all four carriers active with skipping off) each carrier receives its 2,550 floor slots in every interval, and its spare slots over 64 intervals are within 5% of 64 x 5,400 W_c / (W_0 + W_1 + W_2 + W_3). The same bound holds when two or three carriers are saturated and the others inactive, with the sum taken over the saturated carriers and the spare slots being the pool less their floors. A carrier with weight 0 receives no spare slot.

Decode and update
~~~~~~~~~~~~~~~~~

An issued codeword's syndrome is read from the store together with its version tag and decoded. The position limit sent with it follows from the retirement rule, with the guard block and NG of the cycle in which kb_sched forwards the syndrome:

* 2 ROWS - NG when the left half of the codeword's set is the guard block;
* 0 when the right half is the guard block and the codeword's row is below NG, and ROWS for the other rows of that set (its left half is retired completely);
* 2 ROWS otherwise. A result with a corrected outcome is validated before it is applied, and the judgment rejects any retired position that this limit lets through.

Results of one carrier are judged in one serial order: the order in which they return from the engines, and lane order among results that return in the same cycle. Up to four results of a carrier are judged per cycle, each against the state left by every earlier result of the carrier in that order, including those judged in the same cycle and those whose writes still wait in a queue. A result is judged only when its carrier holds room for every write it can cause (a toggle and a crossing delta per flip, and its own delta) in the write queues of its banks, and flip credit for its flips. A result may wait for room or credit, but it never waits for a particular bank cycle, and nothing that follows judging waits. kb_supd registers the window state at its ports, so a result judged in cycle t meets the window (its set, the retired positions, the crossing into set s - 1 and the generations it stamps on its writes) as win_gen, win_active, win_forming, win_oldest, win_retire_slot, win_retire_ng and win_leave showed it in cycle t - 1. Its epoch and its change bit are those of cycle t. A judged result is applied when all of the following hold:

* the carrier's epoch is unchanged since issue;
* in cycle t - 1 the codeword's set was in the window with the same generation, and it did not leave in that cycle;
* no delta for the codeword has been accepted since it was issued (its change bit is clear);
* none of its positions was retired in cycle t - 1.

Otherwise the result is discarded, and the codeword is dirty again when its set was in the window in cycle t - 1 with the generation of the issue and did not leave in that cycle. Every codeword has a change bit. It is set when an applied result sends a delta to the codeword, and an issue of the codeword clears it unless a delta for the codeword still waits in kb_supd, because the issue read would miss that delta. A set and a clear in the same cycle leave the bit set, and a flush clears the carrier's bits. Deltas of kb_syn reach only the forming set, which is never issued, so they need no change bit.

An applied result flips each of its bits once. For each bit it toggles the flip plane and XORs h(j') into the crossing codeword, and it XORs the sum of its own h(j) into its own syndrome, which becomes zero. A flip in the right half of set s at position j lies in column C = ROWS - 1 - j of block s and crosses into row C of set s + 1 at position 2 ROWS - 1 - r, which may be the forming set. A flip in the left half at position j lies in row R = 2 ROWS - 1 - j of block s - 1 and crosses into row R of set s - 1 at position ROWS - 1 - r, unless set s - 1 had left the window or was leaving in cycle t - 1. A crossing delta carries the generation of its slot in cycle t - 1. A crossing into a set that leaves in cycle t is sent with that generation and dropped by kb_wmem, like every delta for a slot that has left. Every syndrome write bumps the codeword's version tag.

When two results of a carrier would flip the same bit in the same cycle (the two codewords through one bit), the earlier in the validation order is applied and the later one is discarded, because the earlier one wrote its syndrome. The later codeword is decoded again from its new syndrome. Two syndrome deltas to one codeword, from kb_syn and kb_supd in any order or in the same cycle, both take effect, because syndrome writes are XOR deltas and the order of deltas is free.

The flip budget is 8 flips per cycle, shared through a flip credit per carrier of 0 to 4. At the end of each cycle, every carrier with a result to apply accrues 2, and the rest of the 8 goes in rotation among those carriers, first to those whose first result in the serial order was held by the flip credit in that cycle, up to 4 each. A result is applied only when its flips fit the credit left. The first result of a carrier is held by the flip credit in at most two consecutive cycles, whatever the other carriers do. The carriers apply at most 8 N + 16 flips in any N cycles, and one carrier at most 4 in a cycle.

The floor is owed and measured per carrier and scheduling interval. Carrier c is owed its floor in an interval when no flush of c falls in the interval and, at the start of every cycle whose grants are read in it (from the cycle before its start to its second-last cycle), each of the 16 lanes holds at least three ready codewords of c, one more than the candidates a lane can hold. A codeword is in flight from its grant, which the issue event (``iss_valid``) shows one cycle later, until its release on either port, and its dirty bit follows the write reports (``wr_valid``, ``wr_nonzero``), the grants, the releases marked dirty (``rel_dirty``, ``judged_rel_dirty``) and the leaving sets by the rules under Ready codewords. A carrier that is owed its floor receives at least 2,550 slots in the interval, counted at ``slots_used``, unless its own flips exceed its share of the flip budget. They do when both of the following hold for the cycles of the interval in which ``credit_ok`` of c is low:

* they number at least (2,550 - S) / 16, where S is the slots that c received in the interval;
* the flip toggles of c on ``ft_valid`` in those cycles number at least 2 per cycle, less the 4 that a carrier can bank.

No other condition may hold a carrier that is owed its floor below 2,550 slots, and a carrier held by its own flips throttles only itself. In an interval where the floor is not owed, this rule asks nothing.

kb_supd offers every write of an applied result to kb_wmem on sd_valid or ft_valid within S_LAT = 7 cycles of the cycle in which the result is judged applied. The time from validation to the flip plane and the guard that covers it are given under Guard.

Correction target
-----------------

The correction target is an input bit error rate of 4.0e-3 on a binary symmetric channel. At that rate each carrier must deliver 64 consecutive blocks after its priming blocks with no residual error, with all four carriers loaded.

The figure was fixed with the reference model before any RTL result existed, by ``make ber``. The model ran one carrier with skipping on and the floor budget only (at most 2,550 decodes per scheduling interval), a decode latency of 24 cycles, and retirement as specified with the guard of that time, which counted 16 rows ahead of the read position. Each run locks, passes the two priming blocks, and delivers 64 blocks, for five fixed channel seeds at each point of a grid from 3.0e-3 to 5.5e-3 in steps of 0.25e-3. The recorded rate is the largest grid value at which every seed delivers all 64 blocks without a residual error, with every smaller grid value doing the same.

The table below is the same grid run again on the model with the guard in cycles (L = 27), which is the retirement of this document, and with the leave cutoff of the scan, which closes the oldest of five active sets while fewer than 81 rows of the forming block are still to come. The recorded rate does not move. The residual bits at 4.5e-3 and above differ slightly from the first run, and the count of failing blocks per seed is unchanged at every grid point.

=========  ================================================  =====================
input BER  delivered blocks with residual errors, seeds 1-5  residual bits, total
=========  ================================================  =====================
3.00e-3    0 0 0 0 0                                         0
3.25e-3    0 0 0 0 0                                         0
3.50e-3    0 0 0 0 0                                         0
3.75e-3    0 0 0 0 0                                         0
4.00e-3    0 0 0 0 0                                         0
4.25e-3    1 0 0 0 1                                         8
4.50e-3    2 2 2 1 2                                         1,243
4.75e-3    13 28 9 3 9                                       24,708
5.00e-3    64 64 64 64 64                                    235,766
=========  ================================================  =====================

Every grid point above 5.0e-3 also fails all 64 blocks. Between 4.25e-3 and 4.5e-3 only the first two delivered blocks fail, and the later blocks stay clean up to 4.5e-3. The grid was run with two priming blocks, and ``make ber`` still runs it that way to reproduce the table. The first delivered block is the weakest, and a study of it alone at 4.0e-3 over 600 channel seeds (``make ber``) gives the counts below, so the design uses three priming blocks.

===============  ======================================================
priming blocks   seeds whose first delivered block keeps residual errors
===============  ======================================================
1                598 of 600
2                6 of 600
3                0 of 600
===============  ======================================================

Skipping and the targets
~~~~~~~~~~~~~~~~~~~~~~~~

The correction target holds for a carrier with skipping on (RX_CFG.SKIP_OFF clear), which is the setting of the model that recorded it, and it holds with the floor alone, whatever the weights and the load of the other carriers. The isolation target is owed to such a carrier in the same terms: beside three carriers on random bits or misaligned data, at any weights, it delivers every block after its priming blocks with no residual error at 4.0e-3 and at the fixed latency, its corrected-bit counters equal the errors it received, and its slots follow the floor rule under Decode and update and the ready-codeword bound under Ranking. With skipping on, a carrier at 4.0e-3 has less ready work than its floor in most intervals, so it is not owed 2,550 slots in them.

With skipping off a carrier issues every active codeword in turn, clean or not, so its floor buys about one decode of each active codeword per interval, and a correction that depends on another waits for the scan to come round. The floor-budget model with skipping off does not reach the correction target. On channel seed 801 at 4.0e-3 it leaves residual errors in 26 to 52 of 65 delivered blocks (79 to 382 bits) over 39 phases of the line against the scheduling interval, 25 cycles apart (``kb_replay --seed 801 --skip-off --offset``), where with skipping on it leaves none at any of them. Skipping off is meant for measuring the floor and sharing rules under saturation.

The rate that the floor budget alone corrects with skipping off is 2.75e-3. It was fixed with the reference model by ``make ber`` before any RTL result at that rate existed. The model ran one carrier with skipping off, the floor budget only (2,550 decodes per scheduling interval), a decode latency of 24 cycles, the retirement and guard of this document and the leave cutoff with the largest judging backlog (the oldest of five active sets is closed while fewer than 81 rows of the forming block are to come), on the channel stream of the top-level testbench (``kb_replay``). Each run locks, passes its three priming blocks and delivers 65 blocks, the 64 of the correction target and the one more that the top-level cases take. A run is clean when every delivered bit equals the transmitted bit, no codeword of a delivered set leaves the window with a nonzero syndrome (NONZERO 0), and the corrected-bit counts equal the errors received as 1 and as 0. The result depends on the line phase against the scheduling interval, so every channel seed (801 to 805) runs at 39 fixed phases, 0 to 950 cycles in steps of 25, at each point of a grid from 2.5e-3 to 4.0e-3 in steps of 0.25e-3. The recorded rate is the largest grid value at which every run of every seed and phase is clean, with every smaller grid value doing the same.

=========  ===========================================  ======================================  =====================
input BER  runs not clean of 39 phases, seeds 801-805   delivered blocks with residual errors   residual bits, total
=========  ===========================================  ======================================  =====================
2.50e-3    0 0 0 0 0                                    0                                       0
2.75e-3    0 0 0 0 0                                    0                                       0
3.00e-3    0 4 30 27 1                                  17                                      17
3.25e-3    0 8 34 19 31                                 83                                      90
3.50e-3    38 39 38 38 39                               442                                     629
3.75e-3    39 39 39 39 39                               2,253                                   5,540
4.00e-3    39 39 39 39 39                               8,361                                   50,192
=========  ===========================================  ======================================  =====================

A carrier with skipping off is owed:

* 2,550 slots in every interval in which the floor rule under Decode and update owes its floor;
* spare slots by its weight, so with weight 0 a spare slot only in a lane where no carrier of nonzero weight has a head that passes the check;
* the fixed latency and the rules of the client output;
* counters as defined under Registers, so CORR_ONES and CORR_ZEROS count the delivered bits that differ from the received bits, and NONZERO and UNCORR count what was left.

Its residual errors are not bounded by the correction target. With weight 0 beside saturated carriers of nonzero weight it receives its floor and no more, so it decodes as the floor-budget model with skipping off does and keeps residual errors at 4.0e-3. With a nonzero weight its spare slots, and so its residual errors, depend on the load of the other carriers.

With skipping off the scan of a lane comes back to a codeword only after it has passed every other codeword of the lane, about every 2,550 x 975 / S cycles for a carrier that receives S slots per interval (about 590 cycles at 4,232 slots). A codeword whose errors fall to three only after its crossing codewords are corrected can wait that long for its next decode, and when one of its bits retires meanwhile its correction is rejected whole. A correct flip that a miscorrecting crossing codeword undoes likewise stays undone until the scan comes back. The first delivered block after lock is the most exposed, because its columns are decoded while the residue of the priming sets is still being corrected. At 4.0e-3 with three priming blocks, the reference model with skipping off leaves residual errors in the first delivered block for these counts of 200 channel seeds (``make ber``):

=========================  ======================================================
slots per interval         seeds whose first delivered block keeps residual errors
=========================  ======================================================
2,550                      200 of 200
3,900                      47 of 200
4,232                      35 of 200
5,200                      2 of 200
15,600 (16 per cycle)      0 of 200
=========================  ======================================================

Errors, flush and reconfiguration
---------------------------------

A flush returns one carrier's receive side to its state after reset, without touching any other carrier. Its epoch is incremented, its sets leave the window, its timers and pointers restart, its results in the pool are discarded, and its syndrome store is cleared (in the cycles given under Reset) before it takes rows again. A carrier is flushed on a loss of lock, a rate alarm, a line stop, and when its receive direction is disabled or its receive settings change from a value that needs it (RX_CFG.ENABLE cleared).

Per-carrier settings are written to shadow registers and take effect as follows.

======================  =========================================================================================
setting                 takes effect
======================  =========================================================================================
RX_CFG, BP_LIMIT        at the next receive block boundary (the marker of the next block after lock); while the receive direction is disabled or not in LOCK, at the start of the next scheduling interval
TX_CFG                  at the next transmit block start; while the transmitter is disabled, at the start of the next scheduling interval
WEIGHT                  at the start of the next scheduling interval
======================  =========================================================================================

Each setting has a bit in PENDING that is set by a write to its shadow register and cleared when the shadow value takes effect. A write to a shadow register while its apply is pending replaces the pending value. A write in the cycle of the apply itself is not applied then. The apply takes the value from before that write, and the new value stays pending for the next apply. A receive setting applies at the block boundary while the applied RX_CFG.ENABLE is set and the receiver is in LOCK, and a transmit setting at the block start while the applied TX_CFG.ENABLE is set and the transmitter is running.

The receive block boundary is confirmed a fixed MARK_LAT = 16 cycles after the marker (``KB_MARK_LAT``), because the marker compare and the lock decision are pipelined. Let T be the cycle in which the line word holding bit 0 of a block's marker is taken. A receive setting written in access cycle w applies at the end of cycle T + 16 of the first such block with T + 16 > w, so the new value acts from cycle T + 17, and PENDING.RX_CFG and PENDING.BP_LIMIT read 1 in an access in cycle T + 16 and 0 in an access in cycle T + 17. A write with T + 16 = w is the write in the cycle of the apply above.

A setting that applies at a transmit block start or at the start of a scheduling interval follows the same rule. It applies at the end of that cycle (the cycle of the block start, or the first cycle of the interval) and acts from the next cycle, and its PENDING bit reads 1 in an access in that cycle and 0 in an access in the next. The first scheduling interval begins in the first cycle after rst_n rises, and every later one 975 cycles after the one before. An enable written to TX_CFG while the transmitter is disabled therefore acts from the second cycle of the next interval. s_axis_tready rises in that cycle, the first block starts 16 cycles later, and the first line word of that block is sent D cycles after the block start (see Transmit path), D + 17 cycles after the first cycle of the interval.

A loss of lock does not wait for the block boundary. The marker compare ends in the line word that holds the last marker bit, and the fourth bad compare flushes the carrier a fixed number of cycles after that word. Let E be the cycle in which the line word holding bit 47 of the fourth bad marker is taken. E equals T when the marker lies in one line word, and otherwise it is the cycle of the next line word. Every effect of the loss of lock falls in a fixed cycle after E:

=====================================  ==================================================================================================
effect                                 cycle
=====================================  ==================================================================================================
flush at the ports of kb_rxsync        ``flush`` high with ``flush_cause`` LOL in E + 6
receive state in STATUS, ALARM.LOL     HUNT and set in an access in E + 6, LOCK and clear in an access in E + 5
LOCK_LOSS                              counts the flush in E + 6, so a snapshot of E + 6 includes it and one of E + 5 does not
IRQ_STATUS.LOL, irq if LOL is enabled  set from E + 7, so an access in E + 7 reads LOL and one in E + 6 does not
win_epoch of kb_wmem                   incremented at the end of E + 6, new value from E + 7
block in delivery at the client        closed as for any flush in E + 6 (see Client output)
marker search                          in HUNT from E + 6, covering every offset whose marker ends in a line word taken in E + 1 or later
=====================================  ==================================================================================================

The loss of lock therefore comes before the boundary T + 16 when E is at most T + 10, which always holds at the transmit pacing of this document. The block of the fourth bad marker is never confirmed then, so no receive setting applies at its boundary, and a setting still pending applies at the start of the next scheduling interval. When the DSP holds valid low after a split marker for so long that E is later than T + 10, the boundary is confirmed at T + 16 first, and the flush still follows in E + 6.

A receive disable that applies at the end of cycle A flushes the carrier in A + 2, and the effects in the table above that apply to a disable follow that cycle as they follow E + 6.

Registers
---------

The register file is 32 bits wide on APB4 with byte addresses. Every transfer completes with PREADY high in its access phase and no wait states. A read of an unmapped address returns zero with PSLVERR set, and a write to an unmapped or read-only address is ignored with PSLVERR set. An address whose two low bits are not zero is unmapped. Writes honour PSTRB, and a write to a shadow register sets its PENDING bit whatever its strobes. Bits outside the fields of a register, and the bits of carriers that the build does not have, read as zero and ignore writes. A shadow register reads back its fields as last written, which may not have taken effect yet. Read data shows the state at the start of the access cycle, so a counter read right after a write to CTRL.SNAP already returns the new snapshot.

Global registers
~~~~~~~~~~~~~~~~

=======  ============  ======  =========================================================================
offset   name          access  fields
=======  ============  ======  =========================================================================
0x000    ID            RO      0x4B420100
0x004    PARAM         RO      [7:0] carriers (4), [15:8] lanes (16), [24:16] ROWS (510)
0x008    CTRL          RW      [0] SNAP (write 1 takes a snapshot, reads 0), [1] SNAP_CLEAR (live counters are cleared by each snapshot)
0x00C    IRQ_STATUS    W1C     bit 8c + a: alarm a of carrier c has occurred
0x010    IRQ_ENABLE    RW      bit 8c + a: alarm a of carrier c drives irq
0x014    ALARM         RO      bit 8c + a: alarm a of carrier c is present now
0x018    INTERVAL      RO      number of scheduling intervals completed since reset, wrapping
=======  ============  ======  =========================================================================

irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. An alarm event and a write of 1 to its IRQ_STATUS bit in the same cycle leave the bit set.

Sets 1, 2 and 3 after lock hold a priming block, whose errors partly stay uncorrected by design. Their codewords are not counted in NONZERO and do not raise the UNCORR alarm. Their rejected decodes count in the UNCORR counter.

=========  ============  =========================================================
alarm (a)  name          event
=========  ============  =========================================================
0          LOL           loss of lock
1          RATE          ingress buffer overflow
2          LINE_STOP     no row for 64 cycles in LOCK
3          BACKPRESSURE  client not ready for more than BP_LIMIT cycles
4          DROP          client word dropped
5          UNDERRUN      transmit fill word inserted
6          UNCORR        a codeword left the window at a retirement with a nonzero syndrome
7          LOCK          lock acquired
=========  ============  =========================================================

LOL is present while the receive direction is enabled and not in LOCK, LOCK while it is in LOCK, and BACKPRESSURE while m_axis_tvalid has been high without m_axis_tready for more than BP_LIMIT cycles. Every other alarm is present only in the cycle of its event, the cycle before IRQ_STATUS shows it.

Carrier registers
~~~~~~~~~~~~~~~~~

Carrier c has the block at 0x100 + 0x100 c. The blocks of carriers that the build does not have are unmapped.

=======  ==============  ======  ===================================================================
offset   name            access  fields
=======  ==============  ======  ===================================================================
0x00     RX_CFG          RW      shadow. [0] ENABLE, [1] SKIP_OFF. Reset 0
0x04     TX_CFG          RW      shadow. [0] ENABLE. Reset 0
0x08     WEIGHT          RW      shadow. [7:0] weight for spare slots. Reset 1
0x0C     BP_LIMIT        RW      shadow. [15:0] cycles. Reset 64
0x10     PENDING         RO      [0] RX_CFG, [1] TX_CFG, [2] WEIGHT, [3] BP_LIMIT
0x14     STATUS          RO      [1:0] receive state (0 HUNT, 1 CONFIRM, 2 LOCK), [2] active, [3] transmitter running (the applied TX_CFG.ENABLE, one cycle late), [4] syndrome store clear in progress
0x18     RX_HEADER       RO      [19:0] header of the last retired block. Reset 0
0x20     CORR_ONES       RO      snapshot: delivered bits received as 1 and corrected to 0
0x24     CORR_ZEROS      RO      snapshot: delivered bits received as 0 and corrected to 1
0x28     UNCORR          RO      snapshot: decodes with a rejected outcome
0x2C     NONZERO         RO      snapshot: codewords of sets 4 and up that left the window at a retirement with a nonzero syndrome
0x30     SLOTS_LO        RO      snapshot: decode slots used, bits 31:0
0x34     SLOTS_HI        RO      snapshot: decode slots used, bits 47:32
0x38     SLOTS_MIN       RO      snapshot: fewest slots used in one interval in all of whose cycles the carrier was active
0x3C     BLOCKS          RO      snapshot: blocks delivered
0x40     PRIMING         RO      snapshot: priming blocks
0x44     CLIENT_DROP     RO      snapshot: client words dropped
0x48     TX_UNDERRUN     RO      snapshot: fill words taken for an empty transmit FIFO
0x4C     TX_JUSTIFY      RO      snapshot: justified transmit blocks whose header was sent
0x50     LOCK_LOSS       RO      snapshot: flushes of the receive side
=======  ==============  ======  ===================================================================

Counters are 32 bits (SLOTS 48 bits) and wrap. The codewords of sets that leave at a flush are not counted in NONZERO. SLOTS_MIN starts at all ones and is reset by SNAP_CLEAR. An interval counts as completed, for INTERVAL and SLOTS_MIN, in the first cycle of the interval after it. The intervals after a lock count from the first whole one, with the slots they used, and the interval of a flush does not count. CORR_ONES and CORR_ZEROS count every delivered bit of a block, including its marker, header and parity bits, so on a block whose errors were all corrected they sum to the number of errors received in that block. A priming block's bits are not counted. The bits of a row are counted at its retirement read, also when a flush then discards its words before they enter the client buffer. A block is counted in BLOCKS or PRIMING after the retirement read of its row 509 and before the first client word of the next block is presented, so a snapshot taken while a block's words are being delivered does not yet count that block.

BLOCKS counts a delivered block in the cycle after kb_out writes its last client word (the word with m_axis_tlast) into the client buffer, whether or not the client has taken the earlier words. A block closed by a flush is not counted. The buffer holds at most 64 words, so for a block of which no word was dropped a snapshot counts it once the client has taken its last word, and never while the client has taken fewer than 888 of its words (887 for a justified block). A snapshot taken while the client has taken between 888 and 951 words of such a block counts it exactly when its last word has entered the buffer. A block whose last word was dropped is counted all the same: in the cycle after that word entered the buffer and was dropped, or, for a word dropped behind a closing word, in the cycle after it was completed.

A snapshot copies every counter of every carrier in one cycle, the cycle after the write to CTRL. An event in that cycle is counted in the snapshot. With SNAP_CLEAR the live counters restart from zero in the next cycle, so no event is lost or counted twice. A read of a counter register returns its value at the last snapshot.

Reset
-----

rst_n is sampled on the rising edge of clk and must be held low for at least 2 cycles. While it is low, s_axis_tready, m_axis_tvalid, m_line_valid, s_apb_pready and irq are low and line words are ignored. Every register returns to its reset value, every counter to zero (SLOTS_MIN to all ones), every carrier to HUNT with both directions disabled, and the scheduling interval restarts. RAM contents are not reset. From the first cycle after rst_n rises every port works, and an APB transfer in that cycle completes normally.

The block has one clock, so rst_n is the only reset of a whole clock domain. Each carrier also has two resets of its own, the receive flush (see Errors, flush and reconfiguration) and the transmit disable (TX_CFG.ENABLE cleared). A carrier reset touches only the ports of its carrier, and the register file is never reset by it, so an APB transfer to any register completes normally in every cycle, including the first cycle after the carrier reset applies. The table gives what each reset does at the ports of carrier c.

===================  ========================================  =========================================  ========================================
port                 rst_n low                                 receive flush of carrier c                 transmit disable of carrier c
===================  ========================================  =========================================  ========================================
s_line_*             ignored                                   marker search restarts in HUNT, rows wait  no change
                                                               for the syndrome store clear
m_line_valid         low                                       no change                                  low from the cycle after the block start
                                                                                                          at which the disable applies, so the
                                                                                                          words still due are not sent
s_axis_tready        low                                       no change                                  low from the same cycle, FIFO dropped
m_axis_*             tvalid low, buffer emptied                an open packet is closed by one zero word  no change
                                                               with tlast and tuser (see Client output)
irq, IRQ_STATUS      low, cleared                              the alarm of its cause (LOL, RATE or       no change
                                                               LINE_STOP), none for a disable
counters             zero                                      LOCK_LOSS counts the flush                 no change
===================  ========================================  =========================================  ========================================

A block that was being delivered when rst_n fell is never closed by tlast, so the client must discard a partial block when it sees the reset. No client word is taken while a transmitter is disabled or in reset, so a word on offer then is the first one taken when it runs again.

Every carrier's syndrome store is cleared in the 6 x 2^ceil(log2(ceil(ROWS / LANES))) cycles after reset and after each flush (192 at full size), and the carrier takes no row before its clear is complete. This matters because the entries carry only a few bits of epoch and generation, and old or random contents could otherwise match them.

Unit interfaces
---------------

This section fixes the signals between units, so that each unit can be built and tested alone. Widths use the names of ``kb_defs.vh``. Per-carrier units have one instance per carrier and a ``flush`` input. Shared units carry per-carrier vectors with carrier c in the slice c. ADDR_W is the width of a syndrome bank address a = 32 s + q (slot s, row within lane q, 8 bits at full size), and RPL = 32 is the number of rows per lane.

Carrier window state
~~~~~~~~~~~~~~~~~~~~

kb_wmem owns the window of its carrier and drives these signals to kb_syn, kb_sched, kb_supd and kb_out.

================  ==================  ========================================================================
signal            width               meaning
================  ==================  ========================================================================
win_epoch         EPOCH_W             incremented by every flush
win_gen           6 x GEN_W           generation of each syndrome slot, incremented when the slot starts forming
win_active        6                   syndrome slots holding active sets
win_forming       SLOT_W              slot of the forming set
win_oldest        SLOT_W              slot of the oldest active set
win_retire_slot   SLOT_W              block slot of the guard block
win_retire_ng     ROW_W + 1           NG, the rows of the guard block that count as retired (0 to ROWS - 1)
win_leave         1                   strobe: win_oldest leaves and the forming set becomes active
win_clearing      1                   the syndrome store clear is running
================  ==================  ========================================================================

The forming set becomes active (and the oldest leaves) in the cycle after kb_wmem has written the kb_syn delta of the last row of the forming block, so kb_syn never writes to an active set.

Rows and retirement
~~~~~~~~~~~~~~~~~~~

kb_rxsync hands rows to kb_wmem and kb_syn with a valid and ready handshake (``row_valid``, ``row_ready``, ``row_data`` of ROWS bits with column C in bit C, ``row_index``, ``row_block0`` set for the rows of block 0 after lock). kb_wmem drives row_ready, and kb_syn takes every row that moves. kb_rxsync also sends ``mark_valid`` MARK_LAT cycles after the cycle in which the line word holding marker bit 0 of a block in LOCK is taken (cycle T + 16 under Errors, flush and reconfiguration), with ``mark_block`` (block number after lock, saturating at 3), and ``flush`` with ``flush_cause``.

kb_out reads rows of the retiring block from kb_wmem with ``ret_valid``, ``ret_slot`` and ``ret_row``. The data plane row and flip plane row return exactly RET_LAT cycles later on ``ret_data`` and ``ret_flip``. kb_out also names every row exactly L + 1 = 28 cycles before its read (``guard_valid``, ``guard_slot``, ``guard_row``), from the same timer and with the same row pacing, so the guard strobes of the next block can come while the current block is still read. kb_wmem sets win_retire_slot to guard_slot and win_retire_ng to guard_row + 1 in the cycle after each guard strobe, or to the next slot and 0 after the strobe of row ROWS - 1, and keeps them otherwise, so a row counts as retired from L cycles before its read. kb_wmem makes the arriving row wait until its row number has been read from the slot, and for one more cycle when a retirement read of the same slot and row parity is made in the cycle it is offered.

Syndrome deltas
~~~~~~~~~~~~~~~

kb_syn sends one delta per row of blocks 1 and up (``syn_valid``, ``syn_row``, ``syn_slot``, ``syn_gen``, ``syn_delta``, ``syn_last`` for row ROWS - 1). The slot and generation are those of win_forming when the row moved. kb_wmem queues kb_syn deltas without backpressure. kb_sched takes syn_valid and syn_row as well, for the cutoff of the leaving set (Scan order).

kb_supd sends syndrome deltas to kb_wmem at most one per lane bank per cycle (``sd_valid``, ``sd_addr``, ``sd_gen``, ``sd_delta`` per lane), and flip toggles at most one per flip bank per cycle. A flip bank is a block slot and a row modulo 4, 24 banks per carrier (``ft_valid``, ``ft_row``, ``ft_col``, ``ft_gen`` per flip bank). kb_wmem returns one credit per lane bank (``sd_credit``) and per flip bank (``ft_credit``) for each entry that leaves its queue, including the entries that a flush drops. kb_supd starts with SD_CREDITS = 6 and FT_CREDITS = 6 credits per bank (``KB_SD_CREDITS`` and ``KB_FT_CREDITS``, passed to both units) and sends nothing to a bank without a credit. A write holds its credit from the cycle in which it is judged until kb_supd sees the credit again, five cycles when nothing delays it (the judgment, the apply stage, the write queue of kb_supd, the queue of kb_wmem and the credit register). A bank takes a write from kb_supd only in a cycle that kb_wmem leaves it free. A lane bank is taken by each kb_syn delta of its rows, one in about 31 cycles while a block arrives at the nominal rate, and a flip bank by the retirement reads and arrival clears of its rows. The sixth credit absorbs one such cycle. While kb_supd offers a bank a write in every cycle, each further such cycle leaves a judged write without room, and the judging of its carrier stops for that cycle in every lane. The writes of kb_supd to one bank therefore average at most one per cycle less the share of cycles that kb_wmem gives the bank to other work (about 0.967 per cycle for a lane bank while a block arrives).

ft_gen is the generation of the block that owns the toggled bit: win_gen[b] for block slot b when b is not the forming slot, and win_gen[b] - 1 (modulo 2^GEN_W) when it is, because the forming slot still holds the retiring block of the set that left. kb_supd stamps each toggle with it from the window state of the cycle before the validation. In kb_wmem, row r of the forming slot belongs to the arriving block (generation win_gen[b]) once row r of that block has been written, and to the block before it otherwise. A toggle whose stamp is not the generation of the owner of its row when it reaches the flip plane is dropped. This never happens outside a flush while the guard holds, and the bound checker of kb_wmem flags it.

Every syndrome write is a read-modify-write through one pipeline per lane bank that forwards between writes to the same entry and merges deltas that meet on one entry. An entry whose epoch or generation is not the current one reads as zero, and a delta whose generation is not the slot's current one is dropped. After each write kb_wmem reports to kb_sched whether the new syndrome is nonzero (``wr_valid``, ``wr_addr``, ``wr_nonzero`` per lane bank).

Issue and results
~~~~~~~~~~~~~~~~~

kb_sched issues at most one codeword per lane per cycle, for one carrier, as a read of that carrier's lane bank (``rd_valid``, ``rd_addr`` per lane) in the cycle after the grant. kb_wmem accepts every read and returns the syndrome exactly RD_LAT cycles later. The value returned includes every delta already accepted into the bank's queue or pipeline, so an issued codeword never decodes a syndrome that misses an accepted write. kb_sched forwards the syndrome to the lane's engine with the sideband {carrier, epoch, slot, generation, q, position limit}, where the epoch and generation are the stamps of the granted candidate. The issue event to kb_supd (``iss_valid``, ``iss_carrier``, ``iss_addr`` per lane) leaves with the read, and credit_ok gates the grants of the cycle in which it is seen.

kb_supd receives each engine result. Clean and rejected results release the in-flight bit on port 0 two cycles after the result. The release also sets dirty when the carrier has SKIP_OFF applied in the cycle after the result, and only then, so a codeword returned clean under SKIP_OFF is decoded again once SKIP_OFF is cleared. The corrected results of a carrier that return in one cycle take one entry of its result queue, a RAM of 24 entries per carrier. A judged result releases its in-flight bit on port 1, which every carrier has in every lane of its own, in the cycle after its judgment. The release sets dirty when the result was discarded while its set was in the window in the cycle before its judgment. A judged result is released in the cycle after its judgment whatever the other carriers do. The other carriers reach a carrier in two ways only: through the flip budget, which can hold its head result for at most two cycles, and through the ranking of kb_sched, which decides when the carrier is next issued in a lane. Results of one issue cycle return in one cycle. One result credit is one entry: every issue cycle of the carrier takes one, and it comes back when the return cycle has no entry to store in the RAM or when its entry leaves the RAM, so the credits, the stored entries and the issue cycles in flight always add up to 24. An issue event comes one cycle after the decision that saw credit_ok, so kb_supd asserts ``credit_ok`` for the carrier while its credits, less the issue event of the current cycle, are at least one. The queue delivers one entry per cycle to judging whenever judging takes one, and a carrier granted in every cycle keeps credit_ok with a backlog of up to 10 stored entries. A carrier whose return cycles each bring three corrected results in three lanes is judged at three results per cycle, and one whose corrected results all fall in one lane at one per cycle, as long as its flips stay within its flip credit and no bank of the carrier is offered more than one write per cycle on average. That average counts the kb_syn deltas, retirement reads and arrival clears of the bank (see Syndrome deltas) with the own deltas, crossings and toggles of kb_supd. The right-half flips of one result lie in one row and take one cycle each in its flip bank, so results of one lane that each flip two bits of their own row are judged at one per two cycles.

kb_supd shows kb_sched the judging backlog of every carrier on ``result_backlog`` (KB_BACKLOG_W = 6 bits per carrier, defined under Scan order).

Arrays in flops
~~~~~~~~~~~~~~~

Every array of more than 4,096 bits is held in ASAP7 macros through the RAM wrappers, except the three below. Their access patterns need more ports than any macro has, so they stay in flops.

==================================  =========  ============  ==========================================================================
array                               unit       bits          access in one cycle
==================================  =========  ============  ==========================================================================
column accumulators (two banks)     kb_syn     2 x 510 x 32  an arriving row adds its contribution to all 510 accumulators of one bank, and one accumulator of the other bank is read for the delta
transpose buffer (two banks)        kb_enc     2 x 510 x 32  a row of B(i) adds to all 510 column parities of one bank while the other bank is read for the parity of the current row
ingress row buffer                  kb_rxsync  8 x 520       one row written and one read, with no 1R1W macro of 8 words (``syn/config.mk`` raises the flow's memory limit to this size)
==================================  =========  ============  ==========================================================================

The figures are per carrier at full size. The change bits of kb_supd (3,072 bits per carrier) and the dirty and in-flight bitmaps of kb_sched (192 bits per carrier and lane) are below 4,096 bits in each array, and every cycle sets and clears several of them at arbitrary addresses.

Statistics and registers
~~~~~~~~~~~~~~~~~~~~~~~~

Every counted event reaches kb_stat as an increment per carrier and cycle: corrected ones and zeros from kb_out (per row), rejected decodes from kb_supd, nonzero codewords of a leaving set from kb_sched, slots from kb_sched (two cycles after the grant, one after the read), delivered and priming blocks and client drops from kb_out, fill words and justified blocks from kb_txfrm, and flushes from kb_rxsync. kb_txfrm delays the justified-block increment to D + 1 cycles after the block start, or D + 2 when the header ends past the line word that holds bit 0 of the block, and takes D, the line lag of kb_enc, from ``KB_LINE_LAG`` in kb_defs.vh, as kb_enc does. kb_regs drives the applied settings of each carrier (rx_enable, skip_off, bp_limit, tx_enable, weight) and takes the boundary strobes that apply them: ``mark_valid`` for receive, ``tx_block_start`` for transmit and ``interval_start`` from kb_sched. It forms the alarm events and levels from the flush and its cause, the lock event and receive state from kb_rxsync, the backpressure level and client drops from kb_out, the fill words from kb_txfrm and the nonzero count of a leaving set from kb_sched, and drives the lock state (rx_lock) to kb_sched.
