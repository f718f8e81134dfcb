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

Coverage
--------

``make coverage`` measures Verilator line and branch coverage of the shipped RTL over every unit and top-level test, and checks that the cover points below are hit. For this, every test model is built with ``--coverage-line --coverage-user`` into ``build/coverage``, and a module bound to its top writes the counters of the model from its final block. The models do not depend on the files in ``dv/coverage`` in make, so a change there needs a clean ``build/coverage``. ``scripts/coverage.py`` merges the files with ``verilator_coverage`` and prints line and branch figures per unit and in total. Shipped RTL is every file named in ``rtl/*/*.f``. Bound checkers, testbenches and models are not counted, and a file named in the lists of several units is reported as shared.

``make coverage`` runs the instrumented tests itself. Given ``COVERAGE=1`` on the same command line as ``test`` (as in CI), it merges the data of that test run instead, so the tests are built and run once. ``make coverage-report`` reports the data already in ``build/coverage/data``. ``TEST_TARGETS`` limits a run to a list of test targets.

The target fails when any of the following holds:

* line coverage of the shipped RTL, in total, is below 90%;
* branch coverage of the shipped RTL, in total, is below 90%;
* a shipped file has no coverage data, because no test that ran built it;
* a line of an exclusion has no reason, names a function that is not found, or excludes a file that is not shipped RTL;
* a shipped file contains a Verilator ``coverage_off`` pragma;
* a cover point of the table is missing from its checker or was not hit.

Lines count from the ``DA`` records that ``verilator_coverage --write-info`` gives, and a line holding several points counts as hit when any of them is. Verilator places line points on the statements of procedural blocks and on conditional expressions, so a continuous assignment without ``?:`` carries none. Branches are Verilator's branch points (each arm of an ``if`` and of a ``?:``), merged over instances and parameter sets.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every excluded file, line range or function with its reason, and the script applies it. A function is named rather than its lines, so the exclusion follows it when the file changes, and a name that is no longer found fails the check. ``dv/coverage/coverage.vlt`` leaves the tables uninstrumented to keep the builds short, and the script fails when a file left out there is not excluded whole.

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``rtl/tables/kb_rom_cube_root.v``, ``kb_rom_cubic_pair.v``, ``kb_rom_h.v``, ``kb_rom_inv.v``, ``kb_rom_log.v``
     - Generated constant tables. tables-check compares every entry with the generator, and a case item is reached only by its own address.
   * - functions ``times_alpha``, ``square`` and ``columns`` of kb_bch_frobenius, ``fold_rows`` of kb_gf_mul, ``gf_times_alpha`` and ``right_mask`` of kb_syn, ``exists_mask`` and ``address_mask`` of kb_sched_lane
     - Constant functions that only set localparams at elaboration. Verilator instruments their bodies, which never run in simulation.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` of the named bound checker, and ``dv/coverage/cover_points.txt`` lists them for the script.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - event
   * - cov_floor_grant
     - kb_sched_chk
     - a slot granted to a carrier below its floor
   * - cov_spare_grant
     - kb_sched_chk
     - a spare slot granted by deficit
   * - cov_unranked_credit
     - kb_sched_chk
     - an active carrier with ready work left unranked for lack of credit
   * - cov_candidate_dropped
     - kb_sched_chk
     - a held candidate dropped at grant for a changed epoch or generation
   * - cov_flip_credit_hold
     - kb_supd_chk
     - a head result held by the flip credit
   * - cov_stale_discard
     - kb_supd_chk
     - a result discarded as stale
   * - cov_cross_forming
     - kb_supd_chk
     - a crossing delta into the forming set
   * - cov_cross_out
     - kb_supd_chk
     - a left-half flip with no crossing because set s-1 has left
   * - cov_same_bit
     - kb_supd_chk
     - two results of one carrier that correct the same bit judged in one cycle
   * - cov_flush_in_flight
     - kb_supd_chk
     - a flush with results of the carrier in flight
   * - cov_multi_validate
     - kb_supd_chk
     - three or more results of one carrier validated in one cycle
   * - cov_reject_retired
     - kb_bch_chk
     - a rejection whose roots agree with the locator and its parity, with a root at or above the position limit
   * - cov_reject_shortened
     - kb_bch_chk
     - a rejection whose roots agree with the locator and its parity, with a root in a shortened position (2 ROWS or above)
   * - cov_reject_degree
     - kb_bch_chk
     - a rejection because the root count disagrees with the degree of the locator
