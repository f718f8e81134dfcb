Test plan
=========

Every test is a make target, self-checking, on fixed seeds, with the bound checkers compiled in. Expected values come from the reference model in ``dv/model``, from the galois program ``dv/model/gen_vectors.py`` or from C++ code written from the specification inside each testbench, never from the RTL. A test ends with a line ``N passed, N failed`` and fails the run on any mismatch, assertion or watchdog expiry.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - target
     - checks
     - status
   * - tables-check
     - the committed GF tables equal the output of their generator
     - passing
   * - vectors-check
     - the committed code vectors equal the output of the galois program
     - passing
   * - test-model
     - reference model against the galois vectors, stall, guard, budget and clean-line cases
     - passing
   * - test-model-replay
     - the channel of test-top-correct (seed 201, lock at block 2) replayed on the model, floor budget and unlimited, delivers every block clean
     - passing
   * - test-bch
     - kb_bch against every galois vector and every single and double error, full and proof size
     - passing
   * - test-syn
     - kb_syn deltas against an independent syndrome computation at 510, 64 and 8 rows
     - passing
   * - test-wmem
     - kb_wmem against a C++ model of its store, planes and window at 510, 64 and 8 rows
     - passing
   * - test-sched
     - kb_sched against a cycle-level C++ model, floor in every interval, sharing by weight
     - passing
   * - test-supd
     - kb_supd with kb_wmem, syndromes against H times the bits, design review and protocol model cases, results of every set around a set boundary
     - passing
   * - test-tx
     - kb_txfrm and kb_enc against the model's transmitter bit for bit, justification, underrun, reset and disable, TX_JUSTIFY at disables from two cycles before to three after a justified block start and around the line word that ends its header, fill words of a block cut short
     - passing
   * - test-rx
     - kb_rxsync and kb_out: lock rules, every offset, line stop, rate, retirement, client output
     - passing
   * - test-regs
     - kb_regs and kb_stat: register map, apply rules, snapshot, wrap, reset in traffic
     - passing

Top-level tests
---------------

These run kb_top with DSP, client and APB models and the reference model as scoreboard, one carrier enabled unless stated. Each case is the make target ``test-top-<case>``. A case that runs is in CI, and ``dv/known_failures.txt`` lists the ones that fail with their reasons. Planned cases are not yet written, and their rules are fixed in the specification.

.. list-table::
   :header-rows: 1

   * - case
     - checks
     - status
   * - tx-match
     - the transmit line output of one carrier equals the model's encoder bit for bit, with exact pacing and the justification rule
     - runs
   * - correct, correct-202, correct-203
     - one carrier at the recorded input BER of 4.0e-3, channel seeds 201, 202 and 203, delivers 65 blocks with no residual error, and the corrected-bit counters equal the injected errors
     - runs
   * - stall
     - a 4 x 4 stall across B(i)^T and B(i+1) stays uncorrected, NONZERO and UNCORR count its 8 codewords, traffic continues
     - runs
   * - syndrome-invariant
     - at each of 12 window boundaries, every syndrome of every active set, and of the set that leaves in the cycle it leaves, equals H times the stored bits (data XOR flip), read through the testbench view of doc/wmem.rst with the kb_supd writes reserved at that instant folded in and the leaving set's left half taken from the rows retirement read, and both copies of every entry agree
     - runs
   * - reset
     - reset in mid-traffic, every port quiet in reset, an APB and an AXI transfer in the first cycle after it
     - runs
   * - latency
     - every delivered block sees the same marker-to-first-word latency at light load and with errors
     - runs
   * - line-stop
     - a locked carrier whose line stops raises LINE_STOP and is flushed, delivers no stale row, and a pending disable then applies at the next interval
     - planned
   * - reset-relock
     - reset while a set activates, relock from random syndrome RAM contents, the first delivered blocks are error-free
     - planned
   * - relock
     - a carrier loses lock mid-window and relocks while three others run at full load: three priming blocks, first delivered block error-free, latency unchanged, the others undisturbed
     - planned
   * - rate-100g
     - a client at exactly 100 Gb/s is never held back for long and every word reaches the far client
     - planned
   * - isolation
     - three carriers on random bits or misaligned data, the fourth error-free and never below 2,550 slots in an interval
     - planned
   * - sharing
     - four saturated carriers with skipping off share spare slots by weight within 5% over 64 intervals
     - planned
   * - weights-in-service
     - one carrier's weights change in service and only the shares move
     - planned
   * - miscorrection-retired
     - a miscorrection that points into a retired block is rejected whole
     - planned
