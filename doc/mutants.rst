RTL mutants
===========

A mutant is a one-line fault in the shipped RTL that the unit's own test is expected to catch. Mutants are deliberate test bugs. Each one is applied to a copy of the tree in the build folder and run against one test target, and no file, parameter or build option of the product selects one. The first draw held 30 mutants, 15 in control logic and 15 in data logic, drawn by ``scripts/mutants.py`` and kept in ``dv/mutants/mutants.tsv``.

Table
-----

The table has one row per mutant, tab-separated, with a header line.

======  ===========================================================================
column  content
======  ===========================================================================
id      m01, m02 and so on
unit    unit whose file list holds the file
file    RTL file, relative to the repository
line    line number in that file at the time of the draw
class   control or data
old     the line as drawn, without its indentation
new     the line with the fault applied
target  the test target that the mutant runs against
======  ===========================================================================

A row is drawn with the target of its unit in ``scripts/mutants.py``, which is the unit test, or for kb_sched and kb_supd one size of it (test-sched-mid and test-supd-reduced). The target of a row may later be narrowed to a part of that test that the makefiles define, one size of the unit or one of its cases, when a run shows that the part kills the mutant. A mutant then builds one model instead of every size of its unit. A row that survives, or that has an equivalence proof, keeps the target it was drawn with.

=========================  ==========================================================  ============
unit test                  narrower target                                             rows
=========================  ==========================================================  ============
test-bch                   test-bch-small, the random run of the 8-row engine          m01 m16 m17 m18 m34 m38
test-syn                   test-syn-rows8, the 8-row build                             m19 m20 m35
test-wmem                  test-wmem-proof, the build of 8 rows and 4 lanes            m02 m03 m21 m22 m39
test-sched                 test-sched-proof, the proof size (2 carriers, 4 lanes,      m45 m46 m47 m49
                           8 rows) without the set-leave case
test-supd                  test-supd-proof-stale, the case ``stale discard sets        m40
                           dirty, offset 0`` of the proof-size build (2 carriers,
                           4 lanes, 8 rows)
test-tx                    test-tx-full, the framer and encoder                        m24
test-tx                    test-tx-enc, the encoder alone at 64 rows                   m25 m26
test-rx                    test-rx-rxsync, kb_rxsync alone                             m10 m36
test-rx                    test-rx-out-full, kb_out alone at 510 rows                  m12 m14 m15 m28 m29 m33 m37
test-regs                  test-regs-proof, the proof size                             m30
=========================  ==========================================================  ============

m11 (waived) and m32 run against test-rx, and m42 and m43 against test-supd-reduced, the two-carrier build of 64 rows without the credit exhaustion and one-lane cases. Every narrower target is a prerequisite of its unit test, or runs a model that the unit test builds on cases that the unit test runs too, so every mutant runs against a part of the CI suite.

Drawing lines
-------------

Candidate lines come from the file lists ``rtl/*/<unit>.f`` of the eleven units above. Include files, the constant tables in ``rtl/tables``, the RAM wrappers in ``rtl/ram``, the top level in ``rtl/top`` and the bound checkers (``*_chk.sv``) are skipped. A file named in several lists belongs to the first of those units in the order of the table, so ``kb_fifo`` counts for kb_txfrm.

A candidate is a line of a logic statement: a continuous or procedural assignment, a net declaration with an assignment, an if condition, a case item, or a continuation line of one of these. Declarations, ports, parameters, instance connections, comments, lines of only begin, end or endcase, loop headers and generate conditions are not candidates. Neither is a bare reset test (``if (!rst_n)``) or a lint sink (``unused_*``), because a fault there says nothing about the tests. A line that no operator below changes is not a candidate either.

A line is control when it is a condition or a case item, or when its statement compares or combines conditions (==, !=, <, <=, >, >=, &&, ||, !). A statement without XOR that counts with + or -, or that assigns a 1-bit signal, a register that is counted or compared elsewhere in the file, or a signal named after control state (valid, ready, state, count, enable, credit, pointer, pending, slot, generation and similar) is control as well. Every other line is data: XOR trees, data multiplexers, packing and wide data registers.

The candidates of each class are listed as ``file:line`` in file-list order and drawn with ``shuf -n 15 --random-source=scripts/mutants.seed``. The seed file holds 4,096 random bytes and never changes, so the same tree always gives the same draw. There is no quota per unit, so each unit's share follows its number of candidate lines.

The fault of a drawn line is the first operator of the list below that changes it. Operators act on the expression of the line (the right-hand side of an assignment, the condition of an if, the statement of a case item) at their first match from the left.

=====  ========================================================================
order  operator
=====  ========================================================================
1      negate the condition of an if (``if (a)`` becomes ``if (!(a))``, ``if (!a)`` becomes ``if (a)``)
2      == becomes !=
3      != becomes ==
4      < becomes <=
5      <= in a comparison becomes <
6      > becomes >=
7      >= becomes >
8      && becomes ||
9      || becomes &&
10     + 1 becomes - 1, outside a bit select and a replication count
11     - 1 becomes + 1, outside a bit select and a replication count
12     ^ becomes |
13     & becomes |
14     | becomes &
15     1'b1 becomes 1'b0, or 1'b0 becomes 1'b1
16     a single bit index i becomes i + 1
17     the two branches of ?: are swapped
18     the right-hand side of a nonblocking assignment becomes its first operand
=====  ========================================================================

``python3 scripts/mutants.py draw`` writes the table and refuses to run when it exists. ``draw --add N`` appends N rows, half of them control (the odd one goes to control), drawn from lines not yet in the table and numbered on from the last id. ``draw --list`` prints the candidates with their class and fault and writes nothing. ``--units`` limits a draw or a listing to the named units.

Running
-------

::

   python3 scripts/mutants.py run
   python3 scripts/mutants.py run m03 m17
   python3 scripts/mutants.py run --units kb_bch,kb_syn

For each selected row the script copies ``Makefile``, ``rtl``, ``dv``, ``scripts`` and ``sw`` into ``$BUILD/mutants/<id>`` (``BUILD`` defaults to ``build``), checks that the line at the given number still holds the old text (whitespace aside), writes the new text and runs ``make -s <target> BUILD=$BUILD/mutants/<id>/build VERILATOR_GROUPS=0`` in the copy. The output goes to ``run.log`` in the copy. Every copy compiles through the one ccache folder ``$BUILD/ccache`` (or ``CCACHE_DIR``) and compiles each verilated file alone, so a copy after the first of its target recompiles only the files that its line changes. In ``make mutants`` and ``make ci`` the other rows of a target therefore start once the first has ended. The real tree is never written. ``--timeout`` sets the wall-clock limit per mutant (2400 s by default), and ``--jobs`` runs several mutants at once.

=========  =========================================================================================
outcome    meaning
=========  =========================================================================================
killed     the test recipe failed after its testbench ran, on a failed check, an assertion or the cycle watchdog
survived   the test target passed
no-build   Verilator or the C++ compiler failed, or the test recipe failed without any testbench output
timeout    the wall-clock limit was reached, which is not a kill
line gone  the line at that number no longer holds the old text (a line elsewhere with that text is named)
=========  =========================================================================================

Testbench output is recognized by the summary line (``N passed, N failed``), a PASS or FAIL line, an assertion failure, a watchdog message or a crash of the testbench, and the make target that failed must be the test target itself. The run prints one line per mutant and a count of each outcome. It exits non-zero when a selected mutant survived or timed out and is not waived, when the selection is empty, and when ``dv/mutants/waivers.tsv`` holds more than two rows.

Rules
-----

The table is committed before any run. A row leaves it only when the mutant does not build or its line is gone, and later draws only add rows. A survivor gets a new test that kills it, or is proved equivalent with eqy or mcy. At most two mutants are waived, each in ``dv/mutants/waivers.tsv`` with its id and reason. A unit's rows join CI through ``run --units`` from the change in which the unit's own tests first pass.

Equivalent mutants
------------------

Three mutants survive their unit tests because they cannot change any output, and they are proved equivalent with eqy. ``dv/mutants/eqy/prove.sh <id>`` copies ``rtl`` twice into ``$BUILD/mutants-eqy/<id>``, checks the old text of the row and writes the new text into the gate copy, and runs ``dv/mutants/eqy/<id>.eqy`` there with the shipped copy as gold. The proof wrappers of ``dv/mutants/eqy`` (``*.v``) and ``dv/formal`` are copied beside the two trees, where both designs read them. It exits non-zero unless eqy ends with PASS, so a proof that fails, stops or stays undecided never counts. eqy runs ``nproc`` jobs unless ``EQY_JOBS`` sets another number.

=====  ===========  ============================================================================  ==========
id     module       proof                                                                         wall time
=====  ===========  ============================================================================  ==========
m32    kb_rxsync    sequential, one partition holding the receive state, sby strategy with        4 to 6 min
                    ``abc pdr``
m42    kb_supd      kb_supd_apply behind a valid mask, sequential, one partition holding the      1 to 2 min
                    crossing outputs, sby strategy with ``abc pdr``
m43    kb_supd      kb_supd_apply behind a valid mask, sequential, one partition holding the      1 to 2 min
                    toggle outputs, sby strategy with ``abc pdr``
=====  ===========  ============================================================================  ==========

In m32 the good count is cleared on the entry into CONFIRM and read only in CONFIRM, so its reset value is never observed. The proof is at ROWS 510. The good count, the receive state and their next-state nets are left unmatched, and the matched nets that depend on them (``rx_state``, ``speculating_reg``, ``gear_start_reg``, ``leave``, ``lock_now``, ``mark_count_reg``, ``mark_now``, ``bad_next`` and ``abort``) are grouped into one partition. A combinational proof of that partition fails, because the good counts differ right after reset. Every synchronous-reset register of kb_rxsync is given its own reset value as initial value, so the sequential proof starts from the reset state of each design. PDR then proves the partition for unbounded depth, with no induction depth to choose. The other partitions pass with the sat strategy.

In m42 and m43 a flip lane that no applied result fills takes all ones in place of zeros for its crossing position (m42) or its toggle column (m43). The lane keeps its valid low, so the field reaches the apply registers and the syndrome delta or toggle data of a source whose valid is low. The write queues of kb_supd store the data of a source only in a cycle where its valid is high, and their probe for pending deltas reads only valid entries and pushed writes. This is asserted by a_valid_data_only and a_probe_valid_only of ``kb_supd_wqueue_chk`` and a_pending_valid_only of ``kb_supd_bank_chk``, which the lanebank and flipbank tasks of ``make formal-supd`` prove for every reachable state (doc/supd.rst, Formal). Nothing else in kb_supd reads these fields, so nothing that kb_supd stores or presents with a valid can change. The proofs take kb_supd_apply at the parameters of the kb_supd proof (four lanes, 8 rows, so a lane number of 2 bits and an address of 4 bits, with the four judges and four flip lanes of every build) inside the wrapper ``kb_supd_apply_seen``, which masks the data of each syndrome and toggle source with its valid as the queues do. They leave out the queues themselves, which the proved assertions above cover. That kb_supd_carrier routes the sources of the apply stage to its banks and to nothing else rests on reading kb_supd_carrier, not on a proof. The column table is replaced by the stub of the kb_supd proof, which passes the position through as its column. The table is a function of the position, so equal positions under a valid give equal columns with the real table too.

The lane map, the apply register of the changed field and the unmasked data are left unmatched, and the masked data, its valid, the flip valid register and, in m42, the crossing flag register are grouped into one partition. As in m32, the synchronous-reset registers start from their reset values and PDR proves the partition for unbounded depth, so the proof holds from reset onward. ``opt_dff`` also takes the constant branch of some data registers without a reset (bits of ``flip_owner_reg``) for a synchronous reset, so these start from that constant in both designs as well. They are read only under a flip valid, which starts low. The other partitions pass with the sat strategy. The wall times of m42 and m43 in the table are those of ``prove.sh`` and of ``python3 scripts/mutants.py run m42 m43`` with ``EQY_JOBS=4`` on a shared machine (53 s to 133 s).

Results
-------

Five rows of the first draw (m05, m07, m08, m09 and m27) left the table because their lines were gone: they were drawn while kb_supd and kb_enc were still being written. Five rows were added by ``draw --add 5`` (m31 to m35). The redesign of kb_supd removed the lines of m06 and m31, and the pipelined kb_sched those of m04 and m23, so those four rows left the table and ``draw --add 4`` added m36 to m39. The hold stage added in front of the client buffer of kb_out removed the line of m13, so that row left the table, and no row has been drawn in its place yet. ``draw --add 4 --units kb_supd`` then added m40 to m43 in kb_supd, and ``draw --add 4 --units kb_sched`` m44 to m47 in kb_sched, each committed before its run. The pipelining of kb_supd for 2.5 ns moved the skid entries of its result queue by pointer and removed the line of m41, so that row left the table, and ``draw --add 1 --units kb_supd`` added m48, committed before its run. One function now picks both takes of kb_sched_lane, which removed the line of m44, so that row left the table and ``draw --add 1 --units kb_sched`` added m49, committed before its run. test-sched-mid, the target the draw gave it, killed it in 135 s, and test-sched-proof in 10 s, which is now its target. test-supd-reduced did not kill m48, and eqy proves it equivalent (``dv/mutants/eqy/m48.eqy``): it adds all ones less the lane's left bit instead of the bit, which changes the count of results left by a multiple of 2^LEFT_W whenever the number of lanes is a power of two, as it is at every size built. The table holds 17 control and 20 data mutants. Rows whose lines moved keep their text and follow the new line number.

Each row was run once with ``python3 scripts/mutants.py run``, and ``make mutants`` runs them all in CI. Every row whose target was later narrowed was run again against its new target with ``python3 scripts/mutants.py run`` and killed, on a loaded machine. The case ``stale discard sets dirty, offset 0`` on the two-carrier build of 64 rows killed m40 in 185 s, by an assertion of the bound checker in the first cycles, and m41 in 196 s, by the case's limit of 50,000 cycles without progress, both times mostly in the build of the model. The same case on the proof-size build, which compiles in about two thirds of the time, kills both in the same way, and test-supd-proof-stale killed m40 in 37 s and m41 in 19 s, with objects of an earlier build of the m41 copy in ccache. test-sched-proof killed m44 to m47 in 12 to 18 s each, test-wmem-proof killed m02, m03, m21, m22 and m39 in 21 to 40 s each, and the other narrower targets killed their rows in 4 to 21 s each. ``make mutants JOBS=3`` with ``EQY_JOBS=2`` and an empty ccache folder ran all 37 rows on commit 06d39ac, where m40 and m41 still ran against the 64-row build, in 10 minutes 57 seconds of wall time and 1,580 s of CPU time (1,279 s user and 301 s system), while other jobs loaded the machine (load 15 to 20 on its eight cores). It reported 33 killed, 3 proved equivalent and m11 surviving as waived. The three proofs took 242 s (m42), 307 s (m43) and 593 s (m32) of wall time, m40 took 297 s and m41, which started after it, 97 s. In the run of ``make ci JOBS=4`` on commit 9be56d7 described in the README, m40 took 144 s against test-supd-proof-stale, m41 39 s, the other killed rows 4 to 46 s each and the proofs 138 s to 298 s, 1,370 s in all.

==========  =====================================  ===================================================
unit        rows                                   outcome
==========  =====================================  ===================================================
kb_bch      m01 m16 m17 m18 m34 m38                all killed
kb_syn      m19 m20 m35                            all killed
kb_wmem     m02 m03 m21 m22 m39                    all killed
kb_sched    m45 m46 m47 m49                        all killed
kb_supd     m40 m42 m43 m48                        m40 killed, m42, m43 and m48 proved equivalent
kb_txfrm    m24                                    killed
kb_enc      m25 m26                                all killed
kb_rxsync   m10 m11 m32 m36                        m10 and m36 killed, m11 waived, m32 proved equivalent
kb_out      m12 m14 m15 m28 m29 m33 m37            all killed
kb_regs     m30                                    killed
kb_stat     none
==========  =====================================  ===================================================

A row that has a proof in ``dv/mutants/eqy`` runs only that proof in ``make mutants``, since no test can kill an equivalent mutant, and it counts as survived unless eqy proves it again. In all, 32 mutants are killed, 4 are proved equivalent and 1 is waived (``dv/mutants/waivers.tsv``). Against their first targets, test-supd-reduced killed m40 in 163 s and m41 in 740 s, and test-sched-mid killed m44 to m47 in 90 to 104 s each, on a loaded machine. The rows of kb_supd and kb_sched were drawn from their own candidate lines after their redesigns. The proofs of m42 and m43 stand on kb_supd_apply alone. That the write queues and their probe read no data of a source whose valid is low is proved by the bank tasks of ``make formal-supd``, and that nothing else reads it rests on reading the routing of kb_supd_carrier. The waiver of m11 rests on reasoning and not on a proof: the marker countdown restarts from all ones instead of zero after a loss of lock, reaches its due value 30 cycles later, and a mark needs the LOCK state, which takes at least two block intervals to regain. The eqy configuration of m32 rejects a real fault of the same partition. ``dv/mutants/eqy/prove.sh --reject m32`` applies the deliberate test bug of ``dv/mutants/eqy/m32.reject`` (the good count starts from all ones instead of zero on the entry into CONFIRM, so lock takes more good compares) to the gate copy instead of the mutant and passes only when PDR finds the partition not equivalent. It did so for the partition of ``speculating_reg`` in about 10 minutes on a loaded machine, while every other partition was still proved equivalent. The configurations of m42 and m43 are checked the same way. The deliberate test bug of ``dv/mutants/eqy/m42.reject`` makes a crossing take the column of the flip's own position instead of its crossing position, and PDR found the crossing partition not equivalent in 28 s (55 s on the pipelined kb_supd). That of ``dv/mutants/eqy/m43.reject`` makes a toggle carry its row in place of its column, and PDR found the toggle partition not equivalent in 69 s (71 s on the pipelined kb_supd). Since the pipelining, kb_supd_apply also gives the write valids of the apply stage before the flush gate (``sd_src_held``, ``ft_src_held``), and both configurations group them with the valids and data they gate, because as separate match points they cut the masked data of an idle source from its valid. The deliberate test bug of ``dv/mutants/eqy/m48.reject`` leaves lane 0 out of the count of results left, and the bounded SAT strategy found the count's partition, which holds no state, not equivalent in 41 s. ``prove.sh --reject`` accepts such a result only for a partition without registers or memories, where the bounded check is exact, and otherwise only a counterexample of PDR. These checks run outside ``make mutants``.
