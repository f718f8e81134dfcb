# Keelback-FEC

Keelback-FEC is a four-carrier, hard-decision staircase FEC block for 400G-class coherent optics. Each carrier runs a staircase code of rate 239/255 on 510 x 510 bit blocks with triple-error-correcting BCH component codes over GF(2^10). The four carriers share a pool of sixteen syndrome decoders, and each has its own framer, encoder, marker search, window memory and retirement timer. The RTL is Verilog-2005 with SystemVerilog bound checkers, for one 400 MHz clock.

```
            per carrier (x4)                                     shared
 s_axis -> kb_txfrm -> kb_enc ------------------------------------> m_line
 s_line -> kb_rxsync -+-> kb_syn --- syndrome deltas ---+
                      |                                 v
                      +-> kb_wmem (data, flips, syndromes) <-- toggles, deltas -- kb_supd <-- results -- kb_bch x16
                             |         ^  syndrome reads                                                ^
                             |         +---------------------------- kb_sched -- requests --------------+
                             v retirement rows
                          kb_out -> m_axis
 APB -> kb_regs <-> kb_stat        irq <- kb_regs
```

The specification is doc/interface.rst. The window memory, the scheduler, the protocol models, the mutants and the design review have pages of their own in doc/.

## Status

All units are written and wired into kb_top (rtl/top) with its final ports for four carriers. The update network (kb_supd) judges up to four corrected results per carrier and cycle against credits and a changed-since-issue bit per codeword, with per-bank write queues and a flip credit per carrier. The scheduler (kb_sched) is pipelined, with candidates held per carrier and lane and stamped with epoch and generation. The RAM wrappers map every array over 4,096 bits to the ASAP7 fakeram7 and fakeregfile macros, with simulation models in rtl/ram/models, and every test runs on them.

The top-level testbench (dv/tb/top) drives four carriers, each with its own DSP and client model, and an APB host. Four carriers at the recorded input error rate deliver clean blocks with exact corrected-bit counts, a carrier at that rate keeps its floor of 2,550 slots in every interval beside three aggressor carriers, spare slots divide by weight within 5%, and every block on every carrier sees the same latency. Five cases still fail and are listed in doc/known_issues.rst. kb_sched has been timed only at a reduced size, the timing of kb_supd is not measured, and the full design has not yet been synthesized (see doc/known_issues.rst).

| unit | own test | what the test covers |
| --- | --- | --- |
| kb_bch | make test-bch | every galois vector of weight 0 to 5, every single and double error, random weights 0 to 4 at full and proof size |
| kb_wmem | make test-wmem | syndrome store deltas, forwarding and merging, issue reads, flip toggles with their block generation, toggles at the guard, retirement reads, row gating, flush and clear from random RAM contents |
| RAM wrappers | make test-ram | every wrapper size the units use, on the macro models, against a behavioural array |
| kb_sched | make test-sched | scan order, ranking, floor, deficit, sharing and held candidates across a set leave and a flush, against a cycle-level C++ model at three sizes |
| kb_supd | make test-supd | kb_supd with kb_wmem at four sizes: judging order, same-bit and double-crossing races, stale discards, the Murphi counterexamples, flip credit under three streaming carriers, validation rate |
| kb_syn | make test-syn | row syndromes and column accumulator deltas against an independent C++ computation at three sizes |
| kb_txfrm, kb_enc | make test-tx | the model's transmitter bit for bit, justification, underrun, reset and disable |
| kb_rxsync, kb_out | make test-rx | marker search at every offset, lock rules, line stop, rate alarm, retirement schedule, descrambling, packing, justification, backpressure, drops and flush |
| kb_regs, kb_stat | make test-regs | every register, PSLVERR, strobes, W1C, pending and apply, snapshot atomicity, counter wrap, reset in traffic |
| reference model | make test-model | encoder and decoder against the galois vectors, stall, guard and budget cases |

## Results

| figure | value | measured by |
| --- | --- | --- |
| correction target of the floor-budget model | input BER 4.0e-3, 64 delivered blocks clean for 5 seeds | make ber |
| seeds whose first delivered block keeps errors at 4.0e-3, with 1, 2 and 3 priming blocks, of 600 | 600, 13 and 0 | make ber |
| four carriers at 4.0e-3, channel seeds 201 to 204 | 65 delivered blocks clean on each, CORR_ONES and CORR_ZEROS equal the errors received as 1 and as 0, NONZERO 0 | make test-top-correct4 |
| carrier 0 at 4.0e-3 with skipping off beside a random-payload, a slipping and a stopped carrier | clean blocks, fewest slots in an interval 7,422 (70 intervals) | make test-top-isolation |
| the same beside three random-payload carriers | clean blocks, fewest slots in an interval 6,528 | make test-top-isolation-random |
| spare slots of four saturated carriers, weights 1, 2, 5 and 8, over 64 intervals | +1.80%, +1.76%, -0.16% and -0.57% of 5,400 W_c / (W_0 + W_1 + W_2 + W_3) | make test-top-sharing |
| the same after a weight changes in service (1, 16, 5, 8), over 24 intervals | within 2.1% | make test-top-weights-in-service |
| one carrier at 4.0e-3 with skipping off, 70 intervals | 0.536 judged results per cycle on average, at most 4 in a cycle, fewest slots in an interval 9,488, no floor slot lost | make test-top-rate |
| marker word to first client word | 5,860 cycles (K_OUT = 10) for every delivered block on four carriers, clean and at 4.0e-3, and on carrier 0 in the isolation case | make test-top-latency4 |
| syndromes against H times the stored bits, 12 window boundaries on each of four carriers | 50 active sets and 7 leaving sets per carrier, no row differs | make test-top-syndrome-invariant4 |
| 4 x 4 stall at the top | stays uncorrected, NONZERO = UNCORR = 8, no hang | make test-top-stall |
| relock of one carrier while three run at 4.0e-3 | three priming blocks, clean blocks, latency unchanged, the other three at least 4,068 slots in every interval | make test-top-relock |
| spare slots against weights over 64 intervals, 1:2:3:4 and 10:255:60:31, full and middle size | within 0.2% at full size, within 1.1% at the middle size | make test-sched, make test-sched-sharing-mid |
| floor at the proof size (two carriers, four lanes, 8 rows, interval 24, floor 40) | proved, bounded at depth 28 | make formal-sched |
| no flip or syndrome delta lost or duplicated by kb_supd and its write queues, proof size | proved, bounded at depth 6 | make formal-supd |
| Murphi models of the update protocol with queued writes, several results judged per cycle and the flip credit | 3,835,506 and 149,632 states, no error | make model |
| kb_bch engine, ASAP7 slow corner, 2.5 ns, no wire parasitics | 11,300 cells, worst slack +1,187 ps, latency 7 cycles | make syn-bch |
| kb_syn at full size, ASAP7 slow corner, 2.5 ns, after global placement and buffering, ideal clock | 261,622 cells, worst slack +543 ps | make syn-syn |
| kb_sched at 4 carriers, 4 lanes and 128 rows, same conditions | 130,686 cells, worst slack +130 ps | syn/unit.sh -nordff -place, with -noshare given to synth |
| kb_bch, kb_syn, kb_enc, kb_rxsync, kb_txfrm, kb_out, kb_regs and kb_stat, each alone through the flow's synthesis, ASAP7 slow corner, 2.5 ns, no wire load, ideal clock, 750 ps outside the block on each port | 15,202, 337,442, 276,122, 45,391, 33,147, 34,066 (12 macros), 3,616 and 17,148 cells, worst slack +1,155, +949, +778, +982, +837, +881, +808 and +1,371 ps | syn/synth.sh with DESIGN_NAME set to the unit |
| macros of one carrier's window memory | 24 fakeram7_256x256 (data plane), 256 fakeregfile_128x64 (flip plane and two syndrome copies) | rtl/ram wrappers, make test-ram |
| kb_top at full size through the flow's synthesis | not measured | make synth |
| mutants | 28 killed, 1 proved equivalent with eqy, 1 waived, of 30 | make mutants |
| line and branch coverage of the shipped RTL over the unit tests (test-supd at its 64-row size only), and the 14 cover points over the unit and top-level tests | 93.9% of lines, 98.3% of branches, every cover point hit (cov_flush_in_flight only in the top-level cases) | scripts/coverage.py of make coverage, on the data of an instrumented test run |

## Test

```
make ci
```

This is the command CI runs. It runs lint and elab, the tests on instrumented builds, the mutants and the proofs as one pool of jobs, then checks coverage. The pool (scripts/pool.py) keeps as many jobs running as there are cores (nproc, or `JOBS=n`). The lint and the elab of each unit, each Verilator build, each test target, each top-level case, each mutant and each proof is a job of its own, and of the jobs that are ready, the one with the longest chain of work behind it starts first. The top-level model therefore builds first, with up to four compile jobs, and its cases then run side by side as processes of the one model. A build starts only while the memory it is expected to take is free. `make test`, `make mutants` and `make formal` run their part alone through the same pool, and `make -j lint elab` runs the checks alone.

The mutants target applies each of the 30 deliberate one-line faults of dv/mutants/mutants.tsv to a copy of the tree and runs the unit test that must catch it, on a plain build. Verilated C++ goes through ccache when it is installed, so a mutant recompiles only the models that its line changes. The models compile the code that runs every cycle at -O2 and leave the constructors and coverage tables, which run once, unoptimized. The four-carrier and full-size kb_supd models and the top-level model count cover points only, so the line and branch figures come from the other unit models.

The checks need Verilator 5 with verilator_coverage, slang, Yosys with read_slang, SymbiYosys with yices and boolector, g++ and Python 3 with the packages in dv/model/requirements.txt. The test part ends with a line of the form `N passed, N failed`. Tests listed in dv/known_failures.txt run and are reported but do not fail the run, and so does a coverage miss listed there.

CI time has not been measured end to end. doc/known_issues.rst gives the expected time on eight and on two cores and its basis.

Other targets, outside CI: `make model` (Murphi, needs the rumur package), `make ber`, `make synth`, `make syn-bch`, `make syn-syn`, `make syn-sched` and `make syn-supd` (need the OpenROAD flow scripts in `$FLOW_HOME`).

## Synthesis

`make synth` takes the whole kb_top at full size (four carriers, sixteen engines, 510 rows) through the synthesis step of the OpenROAD flow scripts in `$FLOW_HOME` on ASAP7, with syn/config.mk and syn/constraints.sdc. The RAM wrappers map every array over 4,096 bits to the fakeram7 and fakeregfile macros named in rtl/ram/macros.txt, which the flow reads as LEF and Liberty views. read_slang gives every instance a module of its own, so syn/dedupe.py merges identical instances after elaboration and each unit is mapped once, as one kept module. OpenSTA then times the netlist at the slow corner against a 2.5 ns clock, with no wire load, an ideal clock and 30% of the cycle outside the block on every port, and syn/summary.py writes build/synth/summary.txt. The summary fails when a report, a section or a line of it is missing or does not parse.

The synthesis step uses the flow's area script for ABC (ABC_AREA = 1), because the speed script took 2.4 times as long on kb_bch for 60 ps more slack.

On this machine (8 cores and 24 GB) the full design has not yet been synthesized. The first run, on a machine shared with other jobs, had not left the synthesis step after 63 minutes, when the out-of-memory killer stopped it at a peak of 5.6 GB. The second, on a quieter machine, spent more than 20 minutes in Yosys's SAT-based resource sharing (share) at 3.4 GB and was stopped with the session (see doc/known_issues.rst). kb_enc alone needs 3.0 GB in ABC, and kb_sched and kb_supd are larger, so the full run should be started while the machine is otherwise quiet. A single unit runs through the same scripts with `DESIGN_NAME`, `KB_FILELIST` and `SYNTH_KEEP_MODULES` set to it (for example `DESIGN_NAME=kb_out KB_FILELIST=rtl/rx/kb_out.f SYNTH_KEEP_MODULES=kb_out sh syn/synth.sh build/synth-out`) in 1 to 23 minutes and at most 3.0 GB (kb_enc), measured with /usr/bin/time -v.

