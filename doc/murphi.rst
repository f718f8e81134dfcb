Murphi models of the update protocol
====================================

Two Rumur models check the protocol between kb_sched, kb_wmem, the engines and kb_supd before the RTL of kb_supd and of the kb_wmem syndrome store exists. Both use the smallest case in which results collide: two lanes and one shared bit b that lies in codeword X (row codeword of set s, b in its right half) and in codeword Y (set s + 1, the crossing codeword, b in its left half). A syndrome is held as two parity bits, one for b and one for a private bit of the codeword, so that a codeword carries one or two errors. The decoder is exact on these bits, so a bit that is flipped while it holds no error can only come from a stale syndrome. Each codeword is also the lane, the engine and the syndrome bank of its slot.

Both models follow one window history. X is active and Y is forming at the start. kb_syn's delta for the last row of Y is written and Y becomes active. X leaves at a chosen point, its slot starts forming with a new generation for a codeword X' that has its own private error, and bit b retires. X' becomes active when its kb_syn delta is written, and Y leaves at the same time. The start state chooses the errors on b and on both private bits and whether skipping is off.

Run both models with ``make model`` (fragment ``model/model.mk``, output in ``$(BUILD)/model-murphi``). The target fails when a model reports an error, leaves a cover unreached or runs longer than 300 s. ``make model-plan`` rebuilds the models with the change-bit condition or the bank forwarding turned off (constants FIX_CHANGE and FIX_FORWARD) and passes only when each of them still finds its counterexample.

Message model
-------------

``model/kb_tag.m`` checks the version-tag protocol with every order of messages. The messages are the read data of an issue, the engine result, the kb_supd delta on its way to the bank queue, the bank write, the write report and the release. An issue is one step: it reads the bank (the stored word and every queued delta), clears dirty, sets in flight and clears the change bit. Flip-plane toggles and credit returns take effect in the step that causes them, because the protocol never reads them. A message in a state that does not expect it (a result, validation or release of a codeword that is not in flight, a second release) is an error.

Cycle model
-----------

``model/kb_supd_pipe.m`` runs one clock cycle per transition with every table of the two units: dirty and in-flight bits, change bits, the carrier's result queue, kb_supd's delta stages, the credited bank queues, the syndrome read-modify-write pipeline, the flip bank of b with its credits, and the window state. The environment chooses in every cycle whether each lane issues, whether an engine rejects, when kb_syn sends, when X leaves, when b retires and when the flip bank is busy with row traffic.

The syndrome bank follows the window memory document. A delta is selected and its entry read in cycle t, and it is modified and written in cycle t + 1, taking the entry written in cycle t instead of the RAM word. A kb_syn delta always wins the select stage and merges with a queue head of the same entry and generation. The write is reported to kb_sched one cycle later. An issue read contains the stored word, the queued deltas, the delta in the modify step and the kb_supd and kb_syn deltas of the same cycle.

kb_sched follows the scheduler document. A decision in cycle t clears dirty and sets in flight at the end of t, and the read and the issue event to kb_supd come in cycle t + 1. No decision is made for a slot in the cycle in which it leaves, and the leave clears the slot's dirty bits.

==============================  =====================================================================
constant                        value
==============================  =====================================================================
SD_CREDITS                      2 per bank (queue depth 2)
FT_CREDITS                      1
validation to sd_valid          2 cycles (SUPD_LAT)
read to result in kb_supd       3 cycles (RD_LAT 2, engine 1)
==============================  =====================================================================

The model also passes with SUPD_LAT 1 and 3, with a read-to-result time of 2 cycles and with SD_CREDITS 1.

Properties
----------

===========================================  =====  =====  ================================================================
property                                     tag    pipe   check
===========================================  =====  =====  ================================================================
no double flip                               yes    yes    a flip of a bit without an error is an assertion
no delta lost                                yes    yes    at quiet points every entry equals the parity of its errors
issue read holds every accepted delta        no     yes    every issue read equals a shadow of all accepted deltas
read-modify-write loses no delta             no     yes    an idle bank equals the shadow
dirty and in-flight consistency              yes    yes    at quiet points a nonzero active codeword that is not in flight is dirty or was rejected with no write since its read
one decode per codeword                      yes    yes    in flight equals exactly one read, result or queued result
credits                                      yes    yes    never above the start and all back at quiet points, and in the cycle model free, held and returning credits always sum to the start
no deadlock                                  yes    yes    from every state the run can drain to the end of the history (liveness)
===========================================  =====  =====  ================================================================

These scenarios are covers, so a run fails when one of them is no longer reached: both codewords through b correct it in the same cycle, a crossing delta accepted in the last cycle before X leaves and then dropped as stale, a discarded result setting dirty, a write report setting dirty in the cycle of an issue that clears it, a change bit set in the cycle of an issue that clears it, deltas to one entry in consecutive cycles, a kb_syn and a kb_supd delta merged in one cycle, and a validation waiting for a flip credit.

Results
-------

Measured by ``make model`` with 8 threads. The wall time varies with the load of the machine (kb_tag took between 39 s and 84 s). Each run prints its state count and time.

===============  ==========  ===========  ========
model            states      rules fired  time
===============  ==========  ===========  ========
kb_tag           2,177,029   10,597,335   60 s
kb_supd_pipe     81,755      306,527      29 s
===============  ==========  ===========  ========

Counterexamples
---------------

An issue clears the change bit only when kb_supd holds no delta for the codeword that has not yet been offered to kb_wmem on sd_valid (interface specification, section Issue and results). A delta on sd_valid in the cycle of the issue is part of the read, and a set in the cycle of an issue wins. Without the condition on the clear, both models find a double flip:

1. X holds one error, at b. kb_syn's delta for the last row of Y, which contains b, makes Y active and dirty.
2. X's result is validated in cycle t. Its crossing delta for Y sets Y's change bit and reaches kb_wmem on sd_valid in cycle t + 2. kb_sched chooses Y in cycle t.
3. Y's read and issue event come in cycle t + 1. The issue clears Y's change bit, and the read misses the crossing delta.
4. Y decodes b, and its result passes the tag check in cycle t + 5, so b is flipped again.

With skipping off the same happens to one codeword alone: X is issued again in the cycle after its own result is validated and applies the same pattern twice. In the RTL the condition is a compare of each issue address with the addresses of the bank's deltas between validation and sd_valid.

A read-modify-write pipeline that forwards only from the entry being written loses a delta whenever the delta behind it reads the RAM in the cycle of that write. The window memory pipeline forwards the entry written in the previous cycle, which covers this case. The model checks it, and ``make model-plan`` shows the loss when the forwarding is removed.

Decisions
---------

The specification leaves the following open, and the models fix them:

* kb_supd takes each issue event in the cycle of its rd_valid, as kb_sched drives them. A change-bit clear that comes later than the read can fall after the delta has left kb_supd's stages, so the stale result passes again.
* A result that reaches kb_supd is validated in the same cycle, after the queued results of its carrier, in lane order. A result without credits for all its possible writes holds back the results behind it.
* Credits are taken at validation. Deltas of one cycle to one entry are merged in kb_supd, so one credit covers them.
* The in-flight bit of a codeword is kept across the leave of its set, as in kb_sched, and its release clears it whatever its generation, so the codeword that takes the slot is not issued while the old decode is still out. kb_supd asks for dirty on a discard only when the result's generation still matches an active slot.
* A dirty set (a nonzero write report, a discard, or a clean or rejected result under SKIP_OFF) wins over a clear (an issue or a zero write report) in the same cycle.

Limits
------

The models leave out the epoch and flush, the scheduling and ranking in kb_sched, credit_ok, the flip budget of 8 per cycle, other carriers, and more than one entry per bank, so address compares are not exercised. Only bit b retires, and the flip plane is modelled for b only in the cycle model. The private bits cross into codewords that are not modelled. With one shared bit, two results of one cycle never send deltas to the same entry, so kb_supd's own merge is not reached, and no more than two kb_supd deltas are ever outstanding for one bank, so a validation never waits for a syndrome credit (only for a flip credit). Reaching these needs a third codeword crossing into Y or deltas from codewords outside the model, which made the cycle model too large to finish within the time limit.
