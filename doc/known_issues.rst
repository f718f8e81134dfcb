Known issues
============

This list holds every failing test, missed target and feature not yet built, one line and reason each. A release has none of them that corrupts data or hangs. The guard carry below can leave a corrected bit uncorrected at the output, so the block is not ready for release while it stands.

Failing and blocked tests
-------------------------

Each target below runs in CI, is listed in ``dv/known_failures.txt`` and does not fail the run.

* ``test-wmem-guard-carry``: toggles for rows 0 to 3 of the next block, chosen while the last 32 rows of the retiring block are read and offered 7 cycles later, are written after the retirement read of their row (kb_wmem_chk reports each one, and ret_flip misses them). The guard counts rows of the retiring block only, as the specification states it. See the guard carry under weaknesses.
* ``test-top-miscorrection-retired``: the row of set 5 after lock whose decode points into rows 0 to 15 of block 4 is decoded while block 4 retires, no corrected result of it leaves kb_supd, and block 4 is delivered clean, as specified. The design however flips 3 more bits of block 6 than the model (CORR_ONES 18 against 15, 3 residual bits in that block), where the model leaves exactly the 15 stall bits. The codeword that makes these flips has not been found.
* ``test-top-rx-reconfig``: an RX_CFG write while locked clears PENDING.RX_CFG 17 to 19 cycles after the line word that holds the marker of the next block, and the case allows 8. The specification applies receive settings at the marker but does not give the cycle, and kb_rxsync raises mark_valid a fixed number of cycles after the marker word (KB_MARK_LAT), so the specification or the case must state that delay. In the same run carrier 0 reads BLOCKS 23 in a snapshot taken in the middle of its 23rd delivered block, where carriers 2 and 3 read the number of whole blocks out on their client ports.
* ``test-top-sharing-extreme``: with all four carriers saturated and weights 0, 255, 8 and 32, the carriers with weights 255, 8 and 32 are within 5% of their shares, but the carrier with weight 0 receives 1,294 spare slots in 64 intervals where its share is none. The pipelined ranking lets a carrier take up to 47 floor-group slots past its floor in an interval (doc/sched.rst), and these count as spare slots.
* ``test-sched-sharing-mid``: at the middle size of test-sched (64 rows, interval 100, floor 320) the sharing check with weights 10:255:60:31 ends at -6.18% (weight 255) and +8.24% (weight 60) against the 5% limit. The same floor-group overshoot of up to 47 slots is a seventh of the 320 spare slots of an interval at that size. At full size both weight sets are within 0.2%, and the case with weights 1:2:3:4 passes at every size.
* ``test-supd-credit``: the four-carrier case "result credits run out" of test-supd no longer reaches the path it was written for. The result queue of kb_supd now counts issue cycles in flight and entries of corrected results, and the case's heavy errors give too few corrected results per cycle to fill 24 entries, so credit_ok never falls. It needs traffic that holds a carrier's head by its flip credit for long stretches.

Features not yet built
----------------------

* ``make pnr`` has laid out kb_regs only, clean at both corners. kb_stat, kb_out, kb_txfrm, kb_rxsync, kb_bch, kb_wmem, kb_syn and kb_enc have not been laid out, because the router of kb_regs was twice stopped by the out-of-memory killer while other builds held the machine and the one layout at a time took the time there was. kb_sched and kb_supd are left out of the layouts while they are pipelined for timing.
* The planned top-level case rate-100g of doc/test_plan.rst.
* The full-design figures of ``make synth``. Two runs through the flow's own synthesis step produced no figure. The first was stopped by the out-of-memory killer after 63 minutes at a peak of 5.6 GB while other jobs held the rest of the machine, and the second spent more than 20 minutes in Yosys's SAT-based resource sharing (share) at 3.4 GB and was stopped unfinished. ``make synth`` now maps each unit in its own Yosys process without share. Its first full run, on the RTL of commit c1e3d4b, mapped nine of the eleven units at up to 1.2 GB per process and had not finished kb_sched and kb_supd when this list was written, so there is no full-design figure yet. The best figures are those of single units through the flow (in the README).
* The gate-level checks of the synthesized netlist (one top-level test, and leaving reset from X in Icarus with every control output known) have not run, because there is no full-design netlist yet. The top-level testbench runs at full size only.
* kb_rxsync, kb_out and kb_txfrm do not build at the proof size (8 rows), and kb_txfrm not at 64 rows either. The gearbox completes at most one row per line word, a frame must hold whole client words, and a row needs 32 parity bits. The proof size is needed only for kb_sched and kb_supd.

Missed targets and weaknesses
-----------------------------

* Guard carry. The guard G covers the rows of the retiring block only. The reads of the next block begin about 8 cycles after the last read of the retiring block, and until then none of its rows counts as retired, so a toggle validated in the last 27 cycles of a block's reads for one of the first rows (up to about 10) of the next block can reach the flip plane after the read of its row. The bit then leaves uncorrected and uncounted (``test-wmem-guard-carry``). The fix carries the guard into the next block (a limit of N + G - ROWS rows in it) in the specification, kb_wmem, kb_sched, kb_supd and the model.
* kb_sched misses 400 MHz. ``make syn-sched`` at full size was tried twice on the pipelined design and stopped both times (a SAT pass of Yosys that did not finish, then the out-of-memory killer during technology mapping), so there is no full-size figure. The same flow (``syn/unit.sh -nordff -place``) at 4 carriers, 4 lanes and 128 rows, which keeps the 192 positions of a lane and the four-carrier ranking, gives a worst setup slack of -1,930 ps at 2.5 ns with 126,776 cells. The grant, ranking and accounting paths meet the clock. The failing paths are the scan of one lane, from the registered SKIP_OFF and window through the 192-position search into the candidate queue, the pointer and the held bits, which must be split into two stages. The single-cycle design it replaced missed by 8,985 ps at full size.
* The timing of the redesigned kb_supd is not known. ``make syn-supd`` was started twice on the redesigned RTL, and both ended in Yosys (the first was killed after 40 minutes, the second was stopped after 35 minutes to free the shared machine), so there is no slack or cell count. The longest path expected is the judging cycle, from the candidate registers through the window checks, the bank room and the flip credit of four serial candidates to the apply stage, the release registers and the change bits. The design it replaced missed by 1,315 ps with 515,524 cells.
* m_axis_tlast and m_axis_tuser are unknown after reset. ``make gl-reset-rtl`` runs kb_top's RTL from X in Icarus with every input held known, and for 256 cycles after reset both outputs of every carrier stay X while m_axis_tvalid is low. They are bits of the output register of kb_out_buffer (out0_reg), which holds data and is not reset. Every other control output (m_line_valid, s_axis_tready, m_axis_tvalid, PREADY, PSLVERR and irq) is known.
* The result queue of kb_supd holds 24 entries of 16 result slots per carrier in flops (about 17,000 bits per carrier), not in a RAM macro, and takes at most one entry (one return cycle) per cycle. A backlog of entries with few results each therefore drains only in cycles in which the carrier has no new corrected result.
* The flip budget of 8 per cycle is a rate. Each carrier banks up to 4 flips, so the four carriers together can apply up to 16 flips in one cycle, and at most 8 N + 16 in any N cycles.
* The second release port of a lane is shared by the carriers in rotation. A carrier whose judged result still waits for its lane's port cannot judge the next result of that lane, so another carrier's releases can delay it by up to three cycles. This is the one coupling between carriers besides the flip budget, and the floor statement of the specification does not allow for it. No test has shown it to cost a floor slot.
* With skipping on, a loaded carrier at 4.0e-3 has credit_ok low in about half of its cycles in its first blocks after lock (``test-top-line-stop``: 914 to 1,644 slots per interval, credit_ok low in 3,859 cycles of 8 intervals; ``test-top-relock``: 0 to 1,700 slots per interval after the relock). Those carriers deliver clean blocks, and with skipping off the rate case loses no floor slot (``test-top-rate``), but no test measures whether a carrier with skipping on is held below its floor while it has ready work.
* ``make formal-supd`` is bounded at 6 cycles from reset, which reaches the write queues but not a full queue. Step 6 of a deeper run did not finish within 15 minutes. ``make formal-sched`` is bounded at depth 28, which covers the first interval after reset at the proof size with two helper lemmas and the readiness of every lane assumed at the candidate level. Later intervals are checked only in simulation (a_floor_met in kb_sched_chk).
* Coverage. The top-level model counts cover points only, because its line-instrumented build took over an hour on this machine, so the line and branch figures of ``make coverage`` come from the unit tests alone.
* The sharing check of test-sched compares each carrier's total slots (floor and spare) with its expected total, which is looser than comparing the spare slots alone. The top-level sharing cases compare the spare slots alone.
* The ingress buffer of kb_rxsync (8 rows of 520 bits, 4,160 bits) is an array above 4,096 bits that stays in flops. No 1R1W macro of 8 words exists, so ``syn/config.mk`` raises the flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) to exactly that size.
* The first delivered block is the weakest block after lock. The model itself leaves residual errors in it at 4.0e-3 for 13 of 600 seeds with two priming blocks, and for seed 210 at some line offsets, through a miscorrection that ping-pongs with the crossing codewords until the row retires. With three priming blocks it leaves none of 600 seeds (``make ber``).
* The mutant draw that restored the table to 30 rows placed no row in kb_sched or kb_supd, so the two rebuilt units carry no mutant at present.
* CI time has not been measured end to end. The instrumented builds of test-supd took over 35 minutes on this machine while other builds shared it, so CI on eight cores is expected to exceed its thirty-minute aim, and CI on a machine with two cores has not been measured.

Verification notes
------------------

* Verilator 5.052 can evaluate ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed`` and the antecedent of ``|=>`` with the first iteration's value when the operand is a wire or register declared inside a generate loop, and such a property can then miss a fault on any other iteration. Port bits indexed by the genvar and ``##N`` delays are evaluated correctly. Every bound checker was read for this pattern when it was written, and loop properties compare registered copies of each iteration under ``|->``. The checkers of the rebuilt kb_sched and kb_supd have not been read again for it.
* The eqy configuration that proves mutant m32 equivalent has not yet been shown to reject a real fault of the same partition, and the waiver of m11 rests on reasoning rather than a proof.
* The supd window-edge case runs only at 64 rows with one carrier.
* The Murphi models judge up to two results per cycle (kb_supd judges four) and leave out the block generation of toggles, the epoch and the flush.
