Murphi models of the update protocol
====================================

Two Rumur models check the protocol between kb_sched, kb_wmem, the engines and kb_supd with credit-reserved write queues, several validations per carrier and cycle, and the per-carrier flip credit. Both use the smallest case in which results collide: two lanes and one shared bit b that lies in codeword X (row codeword of set s, b in its right half) and in codeword Y (set s + 1, the crossing codeword, b in its left half). A syndrome is held as two parity bits, one for b and one for a private bit of the codeword, so that a codeword carries one or two errors and a result flips one or two bits. The decoder is exact on these bits, so a bit that is flipped while it holds no error can only come from a stale syndrome. Each codeword is also the lane, the engine and the syndrome bank of its slot. A second carrier is seen only through its claim on the flip budget.

Both models follow one window history. X is active and Y is forming at the start. kb_syn's delta for the last row of Y is written and Y becomes active. X leaves at a chosen point, its slot starts forming with a new generation for a codeword X' that has its own private error, and bit b retires. X' becomes active when its kb_syn delta is written, and Y leaves at the same time. The start state chooses the errors on b and on both private bits and whether skipping is off.

Run both models with ``make model`` (fragment ``model/model.mk``, output in ``$(BUILD)/model-murphi``, two verifier threads). The target fails when a model reports an error, leaves a cover unreached or runs longer than 300 s. ``make model-plan`` applies each planted fault of ``model/plan.txt`` to a copy of its model in the build directory and passes only when every faulty copy stops on its expected error and every copy marked ``-`` still passes.

Protocol
--------

A corrected result joins its carrier's result queue in the serial order (return cycle, then lane). In each cycle the carrier judges up to VALIDATE_MAX results from the head of that order. A result is judged only when the carrier holds a syndrome credit for its own bank and for the bank of each crossing codeword that is still in the window, a flip-bank credit for each toggle, and a flip credit for each of its flips. The first result that lacks any of these stops the order for the cycle. kb_supd registers the window state at its ports, so a result judged in cycle t meets the window as it stood in cycle t - 1. A judged result is applied when its set was active with the generation of its issue and not leaving in cycle t - 1, none of its positions was retired in cycle t - 1 and its change bit is clear in cycle t, and it is discarded otherwise. A left-half flip sends its crossing delta only when the set to its left was in the window and not leaving in cycle t - 1, and every crossing carries the generation of its slot in that cycle. Later results of the cycle see the change bits set and the credits taken by the earlier ones.

Every write of an applied result enters kb_supd's write queue of its bank in the cycle it is judged, one entry and one credit per delta or toggle. A write queue offers its head on sd_valid (or ft_valid) once per cycle, and kb_supd may hold it for any number of cycles. The credit comes back when the entry leaves kb_wmem's queue, so the entries of one bank in kb_supd and in kb_wmem together never exceed the bank's credits. kb_wmem's side is unchanged: a delta on sd_valid enters the bank queue in the same cycle and is part of an issue read of that cycle.

The change bit of a codeword is set when a delta for it is accepted at validation or arrives from kb_syn. An issue clears it only when kb_supd's write queue of the lane bank holds no delta for the codeword's address, because the issue read contains what kb_wmem holds but not what still waits in kb_supd. A set in the cycle of an issue wins.

The flip credit of a carrier is a register of 0 to FLIP_BANK. A result that is applied spends its flip count from it, and a discarded result spends nothing. At the end of a cycle in which corrected results still wait, the carrier gains its share FLIP_SHARE, plus the share of a carrier with no flips waiting or at its own limit, which goes first to a carrier whose head is held by the flip credit and then in rotation. The credit saturates at FLIP_BANK and returns to 0 when no result waits.

Message model
-------------

``model/kb_tag.m`` checks the protocol with every order of messages. The messages are the read data of an issue, the engine result, validation of the head result, the offer of a write queue head to kb_wmem, the bank write, the write report and the release. An issue is one step: it reads the bank (the stored word and every queued delta), clears dirty, sets in flight and clears the change bit under the rule above. The window changes (Y active, X leaves, b retires, X' active) are steps of their own and have no cycle, so a validation meets the window as it stands at its step. A judgment against the window of the cycle before is one of the orders explored, the one in which the validation comes before the window step, so the message model has no window register. A tick is a cycle boundary of the flip budget. It can happen only while results wait and none of them can be validated, so the validations between two ticks are those of one cycle, each against the state left by the one before. The other carrier's use of its share is a choice of each tick. Flip-plane toggles and credit returns take effect in the step that causes them, because the protocol never reads them. A message in a state that does not expect it (a result, validation or release of a codeword that is not in flight, a second release) is an error.

Cycle model
-----------

``model/kb_supd_pipe.m`` runs one clock cycle per transition with every table of the two units: dirty and in-flight bits, change bits, the carrier's result queue, kb_supd's write queues and credits, the flip credit, the credited bank queues, the syndrome read-modify-write pipeline, the flip bank of b, and the window state. The environment chooses in every cycle whether each lane issues, whether an engine rejects, when kb_syn sends, when X leaves, when b retires, when the flip bank is busy with row traffic, whether kb_supd holds its write queues, and whether the other carrier leaves its flip share unused.

The syndrome bank follows the window memory document. A delta is selected and its entry read in cycle t, and it is modified and written in cycle t + 1, taking the entry written in cycle t instead of the RAM word. A kb_syn delta always wins the select stage and merges with a queue head of the same entry and generation. The write is reported to kb_sched one cycle later. kb_sched follows the scheduler document. A decision in cycle t clears dirty and sets in flight at the end of t, and the read and the issue event to kb_supd come in cycle t + 1. No decision is made for a slot in the cycle in which it leaves, and the leave clears the slot's dirty bits. kb_supd's window register holds, for each slot, whether its set is active and not leaving, whether the slot still holds its codeword through b and is not leaving, and its generation, together with whether b is retired. The register is loaded at the end of every cycle from the window of that cycle, the leave strobe included, and the judgment reads only the register.

The flip budget is scaled down with the rest of the model. Two carriers share a budget of 2 flips per cycle and a result flips at most 2 bits, so a plain split of 1 per carrier and cycle would never admit a 2-flip result while the other carrier uses its share. In the design a 3-flip result against a share of 2 stands in the same relation: one result is more than a cycle's share and fits within two.

==============================  ========================================================
constant                        value
==============================  ========================================================
SD_CREDITS                      2 per syndrome bank
FT_CREDITS                      2 for the flip bank of b
VALIDATE_MAX                    2 results per cycle
FLIP_SHARE                      1 per carrier and cycle
FLIP_BANK                       2 (one whole result of the model)
FLIP_HOLD_MAX                   2 cycles
read to result in kb_supd       3 cycles (RD_LAT 2, engine 1)
==============================  ========================================================

FT_CREDITS is 2 because with a single flip-bank credit the second of two results through b always waits a cycle, which hides the same-cycle hazard below.

Properties
----------

==============================================  =====  =====  ================================================================
property                                        tag    pipe   check
==============================================  =====  =====  ================================================================
no double flip                                  yes    yes    a flip of a bit without an error is an assertion
no delta lost                                   yes    yes    at quiet points every entry equals the parity of its errors
flip plane matches the corrections              yes    yes    at quiet points the flip bit of b equals the corrections applied to b
issue read holds every accepted delta           no     yes    every issue read equals a shadow of all accepted deltas
read-modify-write loses no delta                no     yes    an idle bank equals the shadow
dirty and in-flight consistency                 yes    yes    at quiet points a nonzero active codeword that is not in flight is dirty or was rejected with no write since its read
one decode per codeword                         yes    yes    in flight equals exactly one read, result or queued result
credits                                         yes    yes    never above the start and all back at quiet points, and in the cycle model free, queued and returning credits always sum to the start
flip credit bound                               yes    yes    a head result held by the flip credit alone is held for at most FLIP_HOLD_MAX cycles (ticks)
crossing generation                             no     yes    the generation a crossing delta takes from the window register equals its slot's generation in the cycle of the judgment
no deadlock                                     yes    yes    from every state the run can drain to the end of the history (liveness)
==============================================  =====  =====  ================================================================

Ownership is the one-decode property together with the release checks, data is the flip and delta properties, and order is the serial judgement, which the double-flip assertion checks whenever two results through b meet.

The cycle model also has these covers, so a run fails when one of them is no longer reached: both codewords through b correct it in one cycle, two results judged in one cycle (also both through b), a head result held by the flip credit, a change bit kept by a waiting delta, a change bit set and cleared by an issue in one cycle, a crossing delta into the forming set, a crossing delta into X judged in the cycle of X's leave strobe (the last cycle whose judgment still sees X), a left-half flip with no crossing judged in the cycle after that strobe, a result of X applied in the cycle of its leave strobe, a flip of b applied in the cycle after b retired, a discarded result setting dirty, a write report setting dirty in the cycle of an issue that clears it, deltas to one entry in consecutive cycles, a kb_syn and a kb_supd delta merged in one cycle, and a delta of an old generation dropped. The message model covers both codewords through b queued together, a crossing delta of an old generation, a discarded result setting dirty, a crossing delta into the forming set and a late result of a left set.

Results
-------

Measured by ``make model`` with two verifier threads, both with no error and every cover reached. The wall time varies with the load of the machine, which had a load average of about 10 on eight cores during these runs. The liveness check takes more than half of the time of the cycle model.

===============  ==========  ===========  ========
model            states      rules fired  time
===============  ==========  ===========  ========
kb_tag           3,835,506   19,515,992   123 s
kb_supd_pipe     193,591     1,314,808    210 s
===============  ==========  ===========  ========

Planted faults
--------------

``make model-plan`` gave these results. Every fault run stopped on its expected error within 15 s, and the two runs without the kb_syn set finished clean with every cover reached.

==================  =============================================================================  ==========================================
name                fault                                                                          result
==================  =============================================================================  ==========================================
tag-change          an issue clears the change bit while a delta waits in the write queue          double flip of a private bit
tag-flip-bank       the flip credit saturates at 1, below one whole result                         head held past the bound
tag-syn-set         kb_syn deltas do not set the change bit                                        passes, 4,159,275 states
pipe-change         an issue clears the change bit while a delta waits in the write queue          double flip of b
pipe-same-cycle     a result is judged against the change bits at the start of the cycle           double flip of b
pipe-flip-bank      the flip credit saturates at 1, below one whole result                         head held past the bound
pipe-forward        the read-modify-write forwards only from the entry being written               read-modify-write loses a delta
pipe-syn-set        kb_syn deltas do not set the change bit                                        passes, 199,336 states
==================  =============================================================================  ==========================================

Counterexamples
---------------

Each counterexample below is a case for ``make test-supd``. Its stimulus is the sequence of issues, results and write offers per cycle, and the expected outcome is that of the fixed protocol.

murphi-change-queued
  X holds one error, at b, and kb_syn has written the last row of Y, so Y is active and dirty. X's result waits a cycle for flip credit and is applied in cycle t. Its crossing delta for Y enters kb_supd's write queue of Y's bank, and kb_sched chooses Y in the same cycle. Y's read and issue event come in cycle t + 1 while the crossing still waits in the queue (in the design, behind other writes of that bank), so the read misses it. Y decodes b, and its result would pass with the change bit cleared, flipping b a second time. With the fix the change bit stays set, Y's result is discarded and Y is decoded again from its new syndrome.

murphi-change-own
  With skipping off, X holds one error. Its result is applied and its own delta waits in kb_supd's write queue. X is released, granted again at once and read while the delta still waits, so the read returns the same syndrome and the second result would flip the bit back. With the fix the change bit stays set and the second result is discarded. The message model finds this one first.

murphi-same-cycle
  X and Y both hold b in their syndromes and are issued in consecutive cycles. X's result is held one cycle by the flip credit, so both results are judged in one cycle, X first. X is applied and sets Y's change bit. If Y is judged against the change bits registered at the start of the cycle it passes and flips b back. With the fix Y is discarded and made dirty.

murphi-flip-bank
  X holds errors at b and at its private bit, so its result needs two flips while the carrier gains one per cycle and the other carrier uses its own share. If the flip credit cannot hold a whole result, X's result stays at the head of the order for good and the carrier stops. With the fix it is applied after at most FLIP_HOLD_MAX cycles at the head. In the design the matching case is a 3-flip result against a share of 2 with three other carriers streaming 3-flip results, and the bound is 2 cycles.

Decisions
---------

The architecture leaves the following open, and the models fix them:

* The write queues of a bank sit in kb_supd, before sd_valid and ft_valid. A credit stands for an entry of kb_wmem's queue, is taken at validation and stays taken while the write waits in kb_supd, so no write waits for space at kb_wmem. The cycle model lets kb_supd hold its write queues for any number of cycles, so the protocol does not depend on S_LAT. S_LAT matters only for the guard.
* An issue clears the change bit only when no delta for the codeword's address waits in kb_supd's write queue of its lane bank. The compare ignores the generation, so a waiting delta of a set that has left also keeps the bit. That costs at most a discarded result of the new codeword. A delta on sd_valid in the cycle of the issue counts as written.
* A kb_syn delta sets the change bit, as the architecture states. kb_syn writes only into the forming set, whose codewords are never issued, and a result of an older generation of the slot fails the generation check, so both models also pass without this set (plan variants tag-syn-set and pipe-syn-set). kb_supd may therefore leave it out and needs no kb_syn input.
* Deltas are not merged in kb_supd. Each delta and each toggle is one entry and one credit, including two deltas to one entry in one cycle.
* A result is judged only when it holds every credit it needs if applied (syndrome, flip bank and flip credit), even when it will turn out to be discarded, so the credit check does not wait for the judgement. Results are judged strictly in the serial order, so a held result also holds every result behind it.
* The flip credit is read as registered at the start of the cycle, and the accrual of a cycle can be used from the next one. A discarded result spends none. The credit returns to 0 when the carrier has no result waiting, so an idle carrier does not save up a burst. FLIP_BANK is 8 in the design, one cycle of the whole budget, so a carrier alone can use all 8 flips per cycle and the bank holds at least one 3-flip result.
* A head result held by the flip credit alone waits at most 2 cycles in the design (a 3-flip result against a share of 2) and at most FLIP_HOLD_MAX cycles in the model. A new head that is held in the cycle its predecessor was judged starts its count at one.
* The in-flight bit of a codeword is kept across the leave of its set, and its release clears it whatever its generation, so the codeword that takes the slot is not issued while the old decode is still out. kb_supd asks for dirty on a discard only when the result's generation matched an active slot that was not leaving in the cycle before the judgment.
* A dirty set (a nonzero write report, a discard, or a clean or rejected result under SKIP_OFF) wins over a clear (an issue or a zero write report) in the same cycle.

The kb_supd designer should restate these paragraphs of the interface specification, which still describe the earlier protocol: in "Decode and update", the paragraph that starts "Results of one carrier are validated one at a time" (four results per cycle, credits for every write, no bank reservation) and the paragraph that starts "The pool applies up to 8 flips per cycle" (the flip credit and its bound), and in "Issue and results", the paragraph on the change bit (the clear compares against kb_supd's write queue, and the kb_syn set).

Limits
------

The models leave out the epoch and flush, the scheduling and ranking in kb_sched, credit_ok, more than two carriers and more than one entry per bank, so the address compare of the clear is a single bit. The block generation of toggles and its drop at the flip bank are not modelled. The models assume that G holds, so a toggle validated before its row retired reaches the flip plane before the row is read, and kb_wmem_chk asserts the drop. The cycle model applies a flip of b judged in the cycle after b retired, as the window register demands, but has no read of b, so the margin of that toggle to the read rests on the cycle count of the guard in the specification. Only bit b retires, and the flip plane is modelled for b only in the cycle model. The private bits cross into codewords that are not modelled. With one shared bit no more than two results are ever queued, so VALIDATE_MAX is 2 instead of 4. Two writes never wait together in one write queue of kb_supd, and a validation never waits for a flip-bank credit (covers for both were tried and not reached). The other carrier is modelled only by whether its flip share is free, so the rotation among several held carriers is not exercised. Reaching these needs a third codeword crossing into Y or deltas from codewords outside the model. That was not tried, because the cycle model already takes close to four minutes on a loaded machine.
