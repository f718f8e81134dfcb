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

All units are written and wired into kb_top (rtl/top) with its final ports for four carriers. The update network (kb_supd) judges up to four corrected results per carrier and cycle against credits and a changed-since-issue bit per codeword, with per-bank write queues, a flip credit per carrier, a result queue in a RAM macro with a two-entry skid FIFO, and a judged release port of its own per carrier and lane in kb_sched. The scheduler (kb_sched) is pipelined, with a two-stage scan per carrier and lane, candidates stamped with epoch and generation, and floor grants that stop exactly at the floor. The retirement guard is stated in cycles and runs across block boundaries and read gaps. The RAM wrappers map every array over 4,096 bits to the ASAP7 fakeram7 and fakeregfile macros, with simulation models in rtl/ram/models, and every test runs on them. The arrays that stay in flops are listed with their reasons in doc/interface.rst.

The top-level testbench (dv/tb/top) drives four carriers, each with its own DSP and client model, and an APB host. Four carriers at the recorded input error rate deliver clean blocks with exact corrected-bit counts, a carrier at that rate keeps its floor beside three aggressor carriers, every block on every carrier sees the same latency, and the register map, alarms, snapshots, resets, loss of lock and client backpressure are exercised at the top. Spare slots divide by weight within 5% for weights 1, 2, 5 and 8 and for 1, 255, 1 and 255, after a weight change in service and after a light carrier becomes saturated, and after a carrier worked in half the lanes before it became saturated, and a weight-0 carrier beside saturated carriers gets exactly its floor. A carrier with skipping off and weight 0 beside three saturated carriers delivers clean blocks at the rate recorded for skipping off (2.75e-3) with its floor in every interval, and kb_sched stops granting a leaving set in time for its results to be judged, so no result of the isolation cases is discarded by the window rule. One top-level case and the middle-size transition cases of kb_sched fail and are listed in doc/known_issues.rst. make synth maps the whole kb_top at full size and every unit meets 2.5 ns at the slow corner, kb_supd with the least slack (+279.0 ps). A netlist of kb_top at one carrier, two lanes and 354 rows leaves reset with every control output known in Icarus, but no top-level test has passed on a netlist yet. make pnr lays out every unit whole or, for kb_wmem and kb_supd, by their parts, but it fails: the logic of kb_wmem, kb_supd and kb_supd_carrier themselves is in no layout, and kb_supd_judge alone misses its port budget (see Synthesis, Gate level, Layout and doc/known_issues.rst).

| unit | own test | what the test covers |
| --- | --- | --- |
| kb_bch | make test-bch | every galois vector of weight 0 to 5, every single and double error, random weights 0 to 4 at full and proof size |
| kb_wmem | make test-wmem | syndrome store deltas, forwarding and merging, issue reads, flip toggles with their block generation, toggles at the guard, the guard in cycles across block boundaries and read gaps of 0, 20 and 200 cycles (make test-wmem-guard-carry), retirement reads, row gating, flush and clear from random RAM contents |
| RAM wrappers | make test-ram | every wrapper size the units use, on the macro models, against a behavioural array |
| kb_sched | make test-sched | two-stage scan order, ranking, floor grants that stop exactly at the floor, deficit, sharing of spare slots and held candidates across a set leave and a flush, against a cycle-level C++ model at three sizes |
| kb_supd | make test-supd | kb_supd with kb_wmem at four sizes: judging order, same-bit and double-crossing races, stale discards, the Murphi counterexamples, flip credit under three streaming carriers, result credit exhaustion, judged releases beside loaded carriers and in the cycle after judging, the guard in cycles, validation rate with dense entries and with entries of three results in every cycle, one corrected result per cycle in one lane (make test-supd-one-lane), credit_ok falling while the results behind a judged head wait for the carrier's own flips (make test-supd-own-flips) |
| kb_syn | make test-syn | row syndromes and column accumulator deltas against an independent C++ computation at three sizes |
| kb_txfrm, kb_enc | make test-tx | the model's transmitter bit for bit, justification, underrun, reset and disable |
| kb_rxsync, kb_out | make test-rx | marker search at every offset, lock rules, line stop, rate alarm, retirement schedule, descrambling, packing, justification, backpressure, drops of exactly one run of words in a long client stall, guard strobes, flushes (with the buffer full through a relock, in every cycle around the end of a block, after a dropped last word), the delivered-block count in the cycle after the last word enters the buffer, and kb_out at 510 and 354 rows |
| kb_regs, kb_stat | make test-regs | every register, PSLVERR, strobes, W1C, pending and apply, snapshot atomicity, counter wrap, reset in traffic, the alarm events and levels from their sources |
| reference model | make test-model | encoder and decoder against the galois vectors, stall, guard and budget cases |

## Results

| figure | value | measured by |
| --- | --- | --- |
| correction target of the floor-budget model with skipping on | input BER 4.0e-3, 64 delivered blocks clean for 5 seeds | make ber |
| seeds whose first delivered block keeps errors at 4.0e-3, with 1, 2 and 3 priming blocks, of 600 | 598, 6 and 0 | make ber |
| rate that the floor-budget model with skipping off corrects fully, seeds 801 to 805 at 39 line phases | 2.75e-3 | make ber |
| carrier 0 at 2.75e-3 with skipping off and weight 0 beside three saturated random-payload carriers of weight 255 with skipping off | 65 clean blocks with exact CORR_ONES and CORR_ZEROS, latency 5,860, at least 2,550 slots in every interval, no result discarded by the window rule (RTL of commit 8408b7b) | make test-top-isolation-floor |
| weights 1, 255, 1 and 1, carrier 1 with work in lanes 0 to 7 for 16 intervals beside three saturated carriers, then saturated, over the next 64 intervals | weight-1 carriers within 2.50% of their shares | make test-top-sharing-half-lanes |
| four carriers at 4.0e-3, channel seeds 201 to 204 | 65 delivered blocks clean on each, CORR_ONES and CORR_ZEROS equal the errors received as 1 and as 0, NONZERO 0 | make test-top-correct4 |
| carrier 0 at 4.0e-3 with skipping off beside a random-payload, a slipping and a stopped carrier | clean blocks, fewest slots in an interval 10,502 (70 intervals) | make test-top-isolation |
| the same beside three random-payload carriers | clean blocks, fewest slots in an interval 10,228 | make test-top-isolation-random |
| carrier 0 at 4.0e-3 with skipping on and weight 0 beside three saturated random-payload carriers of weight 255 | 65 clean blocks with exact CORR_ONES and CORR_ZEROS, 0 to 2,024 slots per interval, longest wait of a ready codeword 157 cycles against the bound of 768 | make test-top-isolation-saturated-skip |
| spare slots of four saturated carriers, weights 1, 2, 5 and 8, over 64 intervals | -0.04%, +0.06%, -0.01% and -0.03% of 5,400 W_c / (W_0 + W_1 + W_2 + W_3) | make test-top-sharing |
| the same with weights 0, 255, 8 and 32 | no spare slot to the weight-0 carrier in 64 intervals (2,550 slots in each), the others within -0.04% to +0.04%, and no spare grant of any carrier in a lane without another ranked carrier's checked head (commit c1b0e9e; 1 spare slot to the weight-0 carrier before the notice of a leave) | make test-top-sharing-extreme |
| the same with weights 1, 255, 1 and 255 | weight 1: 685 and 685 spare slots against 675 (+1.48% each), weight 255 within 0.03% (commit c1b0e9e; 700 and 672 on commit 79de9e8, and 728, +7.85%, before the leave removal) | make test-top-sharing-weights-1-255 |
| carrier 0 with light work at 4.0e-3 and skipping on for 34 blocks, then saturated, weights all 255 | banked deficit 1,020 (the cap), spare slots of the next 64 intervals within 0.03% | make test-top-sharing-after-light |
| the same after a weight changes in service (1, 16, 5, 8), over 24 intervals | within 0.25% | make test-top-weights-in-service |
| one carrier at 4.0e-3 with skipping off, 70 intervals | 0.545 judged results per cycle on average, at most 4 in a cycle, credit_ok low in 9,467 cycles, fewest slots in an interval 12,016 (8,752 with release turns of a shared port, 9,488 before the release turns and the result RAM), no floor slot lost | make test-top-rate |
| marker word to first client word | 5,860 cycles (K_OUT = 10) for every delivered block on four carriers, clean and at 4.0e-3, and on carrier 0 in the isolation case | make test-top-latency4 |
| syndromes against H times the stored bits, 12 window boundaries on each of four carriers | 50 active sets and 7 leaving sets per carrier, no row differs | make test-top-syndrome-invariant4 |
| syndromes against H times the stored bits at every window boundary of a 65-block run on four carriers | 73 boundaries per carrier (355 active sets, 68 leaving sets), no row differs, 0.09 to 0.13 s of harness time per boundary and carrier | make test-top-correct4 |
| longest wait of a ready codeword, in cycles with credit_ok at least 32 slots below the floor, against the bound of 768 | 641 (skipping off, beside saturated carriers), 165 with skipping on (the contention case before its meetings were planted, commit 79de9e8), 113 in the planted contention case | make test-top-isolation-saturated, make test-top-contention |
| cycles without a complete row before a line stop | 63 give none, 64 give one, and the epoch of kb_wmem changes 4 cycles after the 64th | make test-top-line-stop |
| loss of lock at the fourth bad marker, six times, E the cycle of the line word with its last bit (E = T three times, E = T + 1 three times) | flush in E + 6 as specified: STATUS and ALARM.LOL change between accesses in E + 5 and E + 6, LOCK_LOSS between snapshots of E + 5 and E + 6, IRQ_STATUS.LOL and irq between E + 6 and E + 7, and the epoch of kb_wmem is new from E + 7 | make test-top-relock-lol |
| 4 x 4 stall at the top | stays uncorrected, NONZERO = UNCORR = 8, no hang | make test-top-stall |
| relock of one carrier while three run at 4.0e-3, two with skipping on and one with skipping off | three priming blocks and latency unchanged; the two with skipping on clean with exact corrected-bit counts, the one with skipping off at least 7,804 slots in every interval | make test-top-relock |
| seeds whose first delivered block keeps errors at 4.0e-3 with skipping off, at 2,550, 3,900, 4,232 and 5,200 slots per interval and with 16 per cycle, of 200 | 200, 47, 35, 2 and 0 | make ber |
| spare slots against weights over 64 intervals, 1:2:3:4, 10:255:60:31 and 0:255:255:255, full and middle size | within 0.02% at full size, within 1.75% at the middle size, no spare slot to weight 0 | make test-sched, make test-sched-sharing-mid |
| refill cases: weight 255 below its floor beside 1:2:4, a carrier light for 32 intervals then saturated, a carrier idle for an interval | within 0.04%, 0.03% and 0.01% at full size, within 0.82%, 0.49% and 1.27% at the middle size | make test-sched |
| spare slots over the 64 intervals after a change: weights 255:1:255:1 swapped, weight 0 then 1:255:255:255, weight 255 in two lanes then saturated beside 1:2:4, weight 255 credited one cycle in 8 beside three of weight 1 | within 5% at full size; at the middle size +20.00% and +60.00%, +64.57% and +8.42% off (misses 5%), and the credit case within 0.78% | make test-sched, make test-sched-transition-mid |
| spare slots over the 64 intervals after weight 255 had work in lanes 0 to 7 only for 16 intervals beside three saturated carriers of weight 1, full size | +0.03%, -0.00%, +0.03% and +0.48% of the shares (per-lane deficits) | make test-sched-debt |
| lane-cycles without a checked head, four saturated carriers leaving once per interval in the same cycle, 16 intervals | 0 at the middle and full size (544 and 692 with the removal of a leaving slot's candidates at the strobe, and 1,712 and 2,423 before it) | make test-sched-leave |
| corrected results of one carrier in entries of three per return cycle, and one per cycle in one lane | judged at 3.00 per cycle at 64 rows (63 results in 21 cycles) and at full size (510 in 170 cycles); the eight results of lane 15 released in 8 cycles, each 16 cycles after its issue | make test-supd, make test-supd-one-lane |
| corrected results of one carrier in lane 15 at full size, one flip each with a block arriving, and two flips in their own row | 93 results judged in 95 cycles (0.979 per cycle) while three rows of the lane arrived; 31 results in 61 cycles (0.508 per cycle) | make test-supd-one-lane-full |
| floor at the proof size (two carriers, four lanes, 8 rows, interval 24, floor 40) for a carrier with SKIP_OFF and three ready codewords in every lane, checked heads derived from the bitmaps | proved for every interval by k-induction, with a still window and across set leaves (doc/sched.rst, Formal) | make formal-sched |
| no flip or syndrome delta lost or duplicated by kb_supd and its write queues, proof size | proved for every reachable state by assume-guarantee over the parts of an apply path, one assumption on kb_wmem checked in simulation only (doc/supd.rst, Formal) | make formal-supd |
| Murphi models of the update protocol with queued writes, several results judged per cycle against the window of the cycle before, and the flip credit | 3,835,506 and 193,591 states, no error | make model |
| kb_bch engine, ASAP7 slow corner, 2.5 ns, no wire parasitics, port delays of syn/constraints.sdc (750 ps outside the block on each port) | 11,300 cells, worst slack +1,187 ps (register to register; from the inputs +1,225 ps), latency 7 cycles | make syn-bch |
| kb_syn at full size, ASAP7 slow corner, 2.5 ns, after global placement and buffering, ideal clock, port delays of syn/constraints.sdc | 261,622 cells, worst slack +543 ps (register to register; flush to syn_last through logic only +629 ps) | make syn-syn |
| kb_bch, kb_syn, kb_enc, kb_rxsync, kb_txfrm, kb_regs and kb_stat, each alone through the flow's synthesis, ASAP7 slow corner, 2.5 ns, no wire load, ideal clock, 750 ps outside the block on each port | 15,202, 337,442, 276,122, 45,391, 33,147, 3,616 and 17,148 cells, worst slack +1,155, +949, +778, +982, +837, +808 and +1,371 ps | syn/synth.sh with DESIGN_NAME set to the unit, while that script still ran the flow's synthesis |
| kb_out alone at full size through the flow's synthesis, same conditions, RTL of commit 23da997 | 35,810 cells (12 macros), worst slack +878 ps (rst_n to m_axis_tvalid), +1,791 ps from register to register | the flow's synth target with syn/config.mk (`make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN_NAME=kb_out synth`, the first step of make pnr), its 1_synth.odb timed by OpenSTA with syn/report.tcl and syn/constraints.sdc |
| kb_out at full size through the mapping of make synth, same timing conditions with nets of high fanout buffered by gain, RTL of commit 0d4fe58 | 31,717 cells (12 macros), worst slack +943.8 ps (rst_n to m_axis_tlast), -1,496.3 ps before buffering | make synth, its kb_out netlist timed with syn/synth_timing.tcl |
| macros of one carrier's window memory | 24 fakeram7_256x256 (data plane), 256 fakeregfile_128x64 (flip plane and two syndrome copies) | rtl/ram wrappers, make test-ram |
| kb_top at full size, RTL of commit 0d4fe58 | 4,279,309 cells, 540,870 flops, 1,232 macros; every unit meets 2.5 ns at the slow corner, worst +279.0 ps in kb_supd (see Synthesis) | make synth |
| mutants | 32 killed, 4 proved equivalent with eqy, 1 waived, of 37 | make mutants, python3 scripts/mutants.py run |
| line and branch coverage of the shipped RTL over the unit tests (test-supd at its 64-row size only), and the 18 cover points over the unit and top-level tests | 97.1% of lines, 98.7% of branches, every cover point hit (commit 5d55f98) | scripts/coverage.py of make coverage, on the data of an instrumented test run (make ci) |

## Test

```
make ci
```

This is the command CI runs. It runs lint and elab, the tests on instrumented builds, the mutants and the proofs as one pool of jobs, then checks coverage. The pool (scripts/pool.py) keeps as many jobs running as there are cores (nproc, or `JOBS=n`). The lint and the elab of each unit, each Verilator build, each test target, each top-level case, each mutant and each proof is a job of its own, and of the jobs that are ready, the one with the longest chain of work behind it starts first. The top-level model therefore builds first, with up to four compile jobs, and its cases then run side by side as processes of the one model. A build starts only while the memory it is expected to take is free. `make test`, `make mutants` and `make formal` run their part alone through the same pool, and `make -j lint elab` runs the checks alone.

The mutants target applies each of the 37 deliberate one-line faults (deliberate test bugs) of dv/mutants/mutants.tsv to a copy of the tree and runs the test target of its row, on a plain build. That target is the unit test or the one size or case of it that kills the mutant (doc/mutants.rst). Verilated C++ goes through ccache when it is installed, and a copy compiles every verilated file alone, so a mutant recompiles only the files that its line changes once another mutant of its target has built. The models compile the code that runs every cycle at -O1 and leave the constructors and coverage tables, which run once, unoptimized. The four-carrier and full-size kb_supd models and the top-level model count cover points only, so the line and branch figures come from the other unit models.

The checks need Verilator 5 with verilator_coverage, slang, Yosys with read_slang, SymbiYosys with yices, bitwuzla, btormc (Boolector's model checker) and yosys-abc, g++ and Python 3 with the packages in dv/model/requirements.txt. The test part ends with a line of the form `N passed, N failed`. Tests listed in dv/known_failures.txt run and are reported but do not fail the run, and so does a coverage miss listed there.

`bash .ci/run` on a clean clone with an empty HOME took 14 minutes 49 seconds of wall time and 6,351 s of CPU time (6,081 s user and 270 s system) on an eight-core machine at 2.25 GHz (commit 4948fce, 157 jobs, nothing else running), and passed with the two known failures, 97.1% of lines and 98.7% of branches. The run takes about 5 GB of disk, which .ci/run checks for (10 GB free) before it starts.

Other targets, outside CI: `make model` (Murphi, needs the rumur package), `make ber`, `make synth`, `make syn-bch`, `make syn-syn`, `make syn-sched`, `make syn-supd`, `make pnr` and `make pnr-report` (need the OpenROAD flow scripts in `$FLOW_HOME`).

## Formal

`make formal` runs both proofs at the proof size (two carriers, four lanes, 8 rows per set, a 24-cycle interval and a floor of 40). Each task is its own SymbiYosys run on one core, and a task that fails, times out or ends undecided fails its target.

| target | property | kind | time on one core |
| --- | --- | --- | --- |
| make formal-sched | a carrier with SKIP_OFF and three ready codewords in every lane gets its floor in every interval, with a still window and across set leaves | unbounded, k-induction, and two covers that reach the first interval start (step 26) | 242 s of CPU time |
| make formal-supd | kb_supd neither loses nor duplicates a flip or a syndrome delta | unbounded, eight part proofs by k-induction and PDR, each assuming only what the proof of its driver asserts, and a proof of the judging backlog that the leave cutoff reads | 183 s of CPU time |

Both CPU times were measured on the design with the leave cutoff, before the lane deficits were merged, while the machine's eight cores were loaded (a load average of 11 to 27). doc/sched.rst and doc/supd.rst describe the harnesses, and doc/known_issues.rst the limits of each proof.

## Synthesis

`make synth` synthesizes the whole kb_top at full size (four carriers, sixteen engines, 510 rows) on ASAP7 with Yosys and the RVT slow-corner Liberty of the OpenROAD flow scripts in `$FLOW_HOME`, then times it with OpenROAD (syn/synth.sh). read_slang elaborates the design once, and syn/dedupe.py merges the identical copies of each module. Every distinct copy of a kept unit is then mapped alone by its own Yosys process (syn/synth_unit.tcl), `SYNTH_JOBS` at a time (two unless set), with the kept units below it as black boxes, and the top glue is mapped last. The kept units are the eleven units under kb_top and, inside kb_sched and kb_supd, each distinct lane (kb_sched_lane), the ranking (kb_sched_arb) and the carrier slice (kb_supd_carrier). Each process runs `synth -noshare`, so Yosys's SAT-based resource sharing (share), in which an earlier full run stalled for over 20 minutes, is skipped. A process holds one unit, so the peak memory is that of the largest unit rather than of the whole design. The RAM wrappers map every array over 4,096 bits to the fakeram7 and fakeregfile macros of syn/config.mk, which the wrappers list in rtl/ram/macros.txt.

The whole netlist is too large to time in one process on this machine, so each unit under kb_top is timed alone with everything below it, at the slow corner against the 2.5 ns clock and the port budgets of syn/constraints.sdc (750 ps outside the unit on each port), with no wire load and an ideal clock (`SYNTH_TIME_UNITS=0` times the design whole). abc leaves nets of high fanout unbuffered, so `repair_design -pre_placement` buffers them by gain before the reports, and the slack before that step is given as well. syn/summary.py then writes build/synth/summary.txt: cells, area, flops and macros per unit, the macro count and area, the worst setup slack of each timed unit with its register groups and its worst path per instance, the flop arrays above 4,096 bits, the run time and peak memory of each process, and the commit measured. The summary fails when a report, a section or a line of it is missing or does not parse, or when the flops it finds in a netlist differ from the statistics, and `make synth` fails, after printing the whole summary, when any timed unit has negative setup slack. `SYNTH_FROM=top` maps the top glue again from the unit netlists of an earlier run, and `SYNTH_FROM=timing` times and summarizes an earlier netlist again. `make syn-sched` and `make syn-supd` run the same script on kb_sched and kb_supd alone at full size and time each unit whole. `SUPD_PARAMS` gives `make syn-supd` another size, and `SUPD_KEEP` the modules it maps alone (the carrier slice unless set). `make syn-bch` and `make syn-syn` keep the single-unit flow of syn/unit.sh.

The top glue of kb_top maps to no cell, so every path between two units runs straight from one unit into the other. Each half of such a path is timed in its own unit against the 750 ps that the SDC gives the neighbour, but the two halves are not added up, so a path whose halves each use more than their neighbour's 750 ps is not caught (doc/known_issues.rst).

The table gives the units of `make synth` on the RTL of commit 0d4fe58, with every copy counted. The slack is that of one copy timed alone after buffering by gain, and the worst path is given by its start and end groups.

| unit | copies | cells | area um2 | flops | macros | worst setup slack | worst path |
| --- | --- | --- | --- | --- | --- | --- | --- |
| kb_txfrm | 4 | 113,180 | 16,683 | 21,952 | 0 | +937.5 ps | tx_enable to tx_block_start |
| kb_enc | 4 | 813,712 | 127,593 | 153,984 | 0 | +972.9 ps | tx_enable to m_line_valid |
| kb_rxsync | 4 | 150,104 | 23,075 | 31,652 | 0 | +977.0 ps | win_clearing to row_valid |
| kb_syn | 4 | 908,192 | 124,368 | 137,168 | 0 | +957.5 ps | flush to syn_last |
| kb_wmem | 4 | 686,140 | 630,971 | 49,436 | 1,120 | +371.2 ps | row_index to row_ready |
| kb_out | 4 | 126,868 | 23,424 | 23,188 | 48 | +943.8 ps | rst_n to m_axis_tlast |
| kb_sched | 1 | 577,900 | 75,836 | 66,133 | 0 | +418.1 ps | win_gen to u_arb/deficit_reg |
| kb_bch | 16 | 194,400 | 21,534 | 7,600 | 0 | +1,252.3 ps | s_syndrome to u_locator.stage1_lin_reg |
| kb_supd | 1 | 694,587 | 91,009 | 46,250 | 64 | +279.0 ps | result RAM read data to u_results.skid_count_reg of a carrier (48 levels) |
| kb_regs | 1 | 2,510 | 376 | 347 | 0 | +676.7 ps | snap_slots to s_apb_prdata |
| kb_stat | 1 | 11,716 | 2,048 | 3,160 | 0 | +612.4 ps | slots_used to u_slots.g_split.high_plus_reg |
| top glue | | 0 | 0 | 0 | 0 | | |
| kb_top | | 4,279,309 | 1,136,917 | 540,870 | 1,232 | +279.0 ps | (worst unit) |

The 1,232 macros take 554,836 um2 and the standard cells 582,081 um2. The run took 67 minutes of wall time and 6,521 s of CPU time on eight cores with layouts beside it, at a peak of 5.6 GB (the statistics step). Mapping took up to 18 minutes per unit (kb_supd with its carrier slice) at up to 1.6 GB, and timing up to 27 minutes (kb_supd) at 4.4 GB. The flop arrays above 4,096 bits are the three of doc/interface.rst (the two column-parity banks of kb_enc and the two accumulator banks of kb_syn, 16,320 bits each, and the 4,160-bit ingress buffer of kb_rxsync). In kb_supd the flip budget, from the apply stage of a carrier into flip_credit, has +378.7 ps. `make syn-sched`, `make syn-supd`, `make syn-bch` and `make syn-syn` time one unit alone in the same way.

### Gate level

The gate-level checks run kb_top in Icarus at a reduced size, one carrier, two lanes and 354 rows (interval 975, floor 1,600). kb_rxsync needs at least 320 rows, and 354 is the smallest row count from there whose block holds whole client words, as the framer requires. `GL_PARAMS` sets the size for `make gl-synth`, `make gl-reset` and `make gl-loop`, `GL_NETLIST` the netlist folder, and the RTL benches `make gl-reset-rtl` and `make gl-loop-rtl` take the same size unless `GL_RTL_PARAMS` is set.

`make gl-synth` runs syn/synth.sh on kb_top at that size with the memory of Yosys capped (`GL_SYNTH_MEMORY_KB`). `make gl-reset` starts the netlist from X on the flow's ASAP7 cell models and the macro models of rtl/ram/models, holds every input at a known value and reset for 32 cycles, requires every control output (m_line_valid, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready, pslverr and irq) to be known in each of the 256 cycles after it, and then reads PARAM to check the size of the netlist. `make gl-loop` is a self-checking top-level test that needs no model. It enables both directions of every carrier over APB, sends numbered client words, loops each carrier's line output back into its line input with one bit error in most rows, placed so that no codeword holds more than two, and compares every delivered word, tlast and tuser with the words sent. It checks that the first word of every delivered block comes at the latency of the rule of doc/interface.rst (Retirement) after the line word that holds the block's marker, 5,861 cycles at 354 rows, that each transmit block has its marker exactly one block after the last, and, from a snapshot, BLOCKS, PRIMING, NONZERO, CLIENT_DROP, TX_UNDERRUN, LOCK_LOSS and the corrected-bit count, with every control output known in every cycle. `GL_BLOCKS` sets the delivered blocks per carrier (2) and `GL_LOOPED` the number of looped carriers. Every target fails when a tool, the netlist or its pass line is missing, and Icarus is capped at `GL_MEMORY_KB` (8 GB). The netlist of the reduced size needs 7.7 GB to compile in Icarus, about 10 kB per cell. Icarus reports that it does not support ifnone on edge-sensitive paths in three flop models of the flow, which has no effect because it ignores specify paths unless given -gspecify.

| check | result | make target |
| --- | --- | --- |
| kb_top at one carrier, two lanes and 354 rows, RTL of commit 75bdaf3 | 747,253 cells (816 macros) | make gl-synth |
| reset from X on that netlist | passes, compile 3 minutes 40 seconds at 7.7 GB, run 2 minutes 17 seconds at 2.9 GB | make gl-reset GL_MEMORY_KB=10000000 |
| loopback on that netlist | no check failure in its first 9,000 cycles (about 50 minutes), still running when this was written; the first delivered block is due at cycle 11,747, and the run has no result yet | make gl-loop GL_MEMORY_KB=10000000 |
| reset from X on the RTL, same size, commit b84f94b | passes, 1.3 seconds | make gl-reset-rtl |
| loopback on the RTL, same size, commit 10a1d45 | passes, both blocks delivered intact (445 words each, 707 errors corrected, counters equal), first word of each 5,861 cycles after its marker as the latency rule of doc/interface.rst (Retirement) gives at 354 rows, 26 minutes at 0.12 GB | make gl-loop-rtl |
| loopback on the RTL, two carriers, eight lanes, 510 rows, carrier 0 looped, one block, commit 5ed7ad7 | passes, one delivered block of 952 words, latency 5,860 cycles, 509 errors corrected, 38 minutes at 0.13 GB | make gl-loop-rtl GL_RTL_PARAMS="CARRIERS=2 LANES=8 ROWS=510 INTERVAL=975 FLOOR=2550" GL_LOOPED=1 GL_BLOCKS=1 |

No top-level test has passed on a netlist. The loopback on the 354-row netlist has not been run to its end, and the full-size netlist of `make synth` is out of reach for Icarus here (about 40 GB to compile). At 354 rows the first client word of a block holds payload of rows 0 and 1, so it comes one cycle later than at 510 rows (doc/interface.rst, Retirement).

## Layout

`make pnr` takes each layout row of syn/pnr/units.txt alone through the stock OpenROAD flow (syn/pnr/all.sh and syn/pnr/run.sh), one unit at a time, from synthesis to the final report, with syn/config.mk and syn/constraints.sdc. `DESIGN_NAME` picks the unit and `KB_PARAMS` its size. The clock is 2.5 ns, setup and hold are repaired and checked at the slow and fast corners (CORNERS = WC BC), and every input and output has the separate minimum and maximum delays of the SDC (750 ps and 30 ps on the inputs, 750 ps and -20 ps on the outputs). The SDC takes those delays from the clock pin of one register of the unit (`-reference_pin`), because the neighbours sit on the same clock tree: with the ideal clock of synthesis and placement that pin sees the edge at the clock root, and after the clock tree step it sees the insertion delay of each corner, so a port path has the same insertion at both ends. Hold is repaired to 20 ps above zero (`HOLD_SLACK_MARGIN`). Macros are placed with a 2 um halo and joined to the power grid by the platform's macro grid from M4 to M5, and the fake macros have no GDS (`GDS_ALLOW_EMPTY`). `PNR_WORK` sets the work folder, `PNR_UNITS` picks units, and `NUM_CORES` sets the threads of a layout. A layout can go on from its last finished step with `RESUME=1` (for example `RESUME=1 sh syn/pnr/run.sh kb_regs build/pnr/kb_regs`).

Before any layout starts, `make pnr` checks that syn/pnr/units.txt lays out every unit that kb_top instantiates, either whole or by its parts. A parts row names every module the unit instantiates, each of which needs a row of its own, and it holds only when the unit has no logic of its own (no always block, and no continuous assignment, net declaration or port connection with an operator). The rows that exist are laid out even when this check fails, and `make pnr` then fails at the end. A failed layout does not stop the ones after it, and the run ends by naming the units and the step that failed.

| unit | size in make pnr | reason |
| --- | --- | --- |
| kb_regs | full | below 40,000 cells, at 20% utilization so that its 1,978 pins fit on the edge |
| kb_stat, kb_out, kb_txfrm, kb_bch | full | below 40,000 cells |
| kb_rxsync | full | 45,391 cells, just past 40,000, and it does not elaborate below 320 rows |
| kb_syn, kb_enc | 64 rows per block | 337,442 and 276,122 cells at full size |
| kb_sched | four carriers, 4 lanes, 8 rows, interval 975, floor 637 | 28,441 cells in the flow's synthesis (527,174 at full size, 42,309 at 16 rows), keeping the four carriers, the full interval and the full-size worst path (win_active to u_arb/deficit_reg) |
| kb_wmem | by its parts at full size: kb_wmem_ctrl, kb_wmem_flipbank (phase 2 of 4), kb_wmem_synbank and the data RAM wrapper kb_ram_1p (510 bits by 255 rows) | 99,084 cells with 168 macros at 256 rows and 4 lanes and 73,447 at 132 rows and 2 lanes, because its 24 flip banks are fixed in number. The four phases of a flip bank differ in one constant. |
| kb_supd | by its parts at full size: kb_supd_results, kb_supd_judge, kb_supd_apply, kb_supd_bank (as a lane bank) and kb_supd_flip | 117,173 cells at one carrier, 4 lanes and 8 rows, because the judged results, flips and bank queues per carrier are fixed by kb_defs.vh. A flip bank is kb_supd_bank with four 22-bit sources and no probe. |

A layout of about 45,000 cells takes 12 to 15 GB in detailed routing here (kb_syn at 64 rows 12.4 GB, kb_rxsync 14.6 GB), so kb_wmem and kb_supd whole do not fit the 23 GB of this machine at any size, and their parts are laid out instead. The logic of kb_wmem, kb_supd and kb_supd_carrier themselves and kb_supd_derive (which has no clock) are in no layout, so `make pnr` fails its check of the rows. kb_supd_apply, kb_supd_results, kb_supd_bank and kb_ram_1p have no finished layout, because their routing was stopped to leave memory for the larger layouts, and kb_supd_judge misses timing at its ports (doc/known_issues.rst).

`make pnr-report` (syn/pnr/report.py) reads the flow's reports of each unit and prints its cells, area, utilization, worst setup and hold slack at each corner, routed nets and router DRC count. The corner figures come from syn/pnr/corners.tcl, which the flow runs after its final report with the extracted parasitics. They are the worst path over all path groups, sorted by slack. The report judges each layout against the requirement rather than the SDC: exactly one clock, clk, of 2,500 ps, propagated through the tree; exactly the corners WC and BC, on the slow and fast cell libraries; a separate minimum and maximum delay on every input and output other than clk, read back from the constraints that the timer holds; no finding of `check_setup -verbose` (unconstrained endpoints, unclocked registers, loops); parasitics on every driver that has a load; and every signal net of two or more pins routed, with the resistor network of the extracted parasitics joining all its pins. Timing exceptions in the SDC are listed. The report also fails on a missing report or field, a metric that is not a number, an unparsed line, a router report whose violations disagree with the router's own count, a report older than the step before it, or a layout whose size differs from its row in syn/pnr/units.txt.

The units below are laid out with the committed SDC, at most two layouts at a time with two to four threads (`NUM_CORES`), each on the commit given. The first seven were laid out on earlier commits whose RTL of these units differs from the present only in comments and in kb_regs taking its alarm numbers, flush causes and receive-state value from kb_defs.vh, and their reports were written by the corners script of that time, which did not yet check the clock, the corners, the port delays, check_setup, the parasitics or the pin connectivity. They have not been laid out again. The layouts on commit 99d7263 have the RTL of their units as it is now (the one later RTL change is in kb_supd itself) and the file lists that syn/config.mk now gives the parts, and their reports were written again by the present corners script. Their run times are not given, because the machine was shared and routers were paused to keep memory free.

| unit | instances | area um2 | utilization | WC setup | WC hold | BC setup | BC hold | nets routed | DRC | result | run time, peak memory | commit | measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| kb_regs | 5,890 | 636 | 26.8% | +638.4 ps | +42.2 ps | +835.4 ps | +30.1 ps | 7,246 of 7,246 | 0 | clean | 11 min, 5.7 GB | 8bda12b | make pnr PNR_UNITS=kb_regs, make pnr-report |
| kb_stat | 19,335 | 2,768 | 43.2% | +619.3 ps | +58.8 ps | +1,256.9 ps | +34.1 ps | 18,383 of 18,383 | 0 | clean | 14 min, 6.5 GB | a33e9c3 | make pnr PNR_UNITS=kb_stat, make pnr-report |
| kb_txfrm | 34,394 | 4,801 | 41.3% | +752.7 ps | +50.4 ps | +909.4 ps | +32.6 ps | 32,788 of 32,788 | 0 | clean | 39 min, 11.0 GB | a33e9c3 | make pnr PNR_UNITS=kb_txfrm, make pnr-report |
| kb_bch | 15,381 | 1,644 | 40.7% | +978.6 ps | +19.4 ps | +1,403.0 ps | +24.3 ps | 14,739 of 14,739 | 0 | clean | 23 min, 6.1 GB | a33e9c3 | make pnr PNR_UNITS=kb_bch, make pnr-report |
| kb_enc (64 rows) | 39,572 | 5,248 | 40.9% | +393.5 ps | +38.9 ps | +874.9 ps | +30.6 ps | 37,659 of 37,659 | 0 | clean | 39 min, 12.1 GB | b591cf6 | make pnr PNR_UNITS=kb_enc, make pnr-report |
| kb_out | 38,074 | 6,625 | 41.6% | +819.1 ps | +45.5 ps | +913.0 ps | +9.5 ps | 37,474 of 37,474 | 0 | clean | 47 min, 13.1 GB | 4ff3681 | make pnr PNR_UNITS=kb_out, make pnr-report |
| kb_sched (four carriers, 4 lanes, 8 rows) | 44,400 | 5,148 | 41.9% | +173.9 ps | +14.8 ps | +1,033.2 ps | +19.2 ps | 43,556 of 43,556 | 0 | clean | 52 min, 12.3 GB | a33e9c3 | make pnr PNR_UNITS=kb_sched, make pnr-report |
| kb_rxsync | 45,178 | 6,503 | 41.2% | +763.6 ps | +68.0 ps | +957.0 ps | +34.3 ps | 43,028 of 43,028 | 0 | clean | 14.6 GB | 99d7263 | make pnr PNR_UNITS=kb_rxsync, make pnr-report |
| kb_syn (64 rows) | 44,772 | 5,621 | 41.2% | +880.7 ps | +37.4 ps | +946.0 ps | +30.2 ps | 42,929 of 42,929 | 0 | clean | 12.4 GB | 99d7263 | make pnr PNR_UNITS=kb_syn, make pnr-report |
| kb_supd_judge | 15,104 | 1,442 | 50.8% | -255.0 ps | +49.8 ps | +395.0 ps | +39.1 ps | 15,085 of 15,085 | 0 | fails (cand_slot to flip_spend) | 3.9 GB | 99d7263 | make pnr PNR_UNITS=kb_supd_judge, make pnr-report |
| kb_wmem_flipbank (phase 2) | 7,379 | 2,989 | 41.5% | +426.1 ps | +45.6 ps | +740.9 ps | +22.7 ps | 7,105 of 7,105 | 0 | clean | 3.6 GB | 99d7263 | make pnr PNR_UNITS=kb_wmem_flipbank, make pnr-report |
| kb_wmem_synbank | 5,608 | 1,739 | 41.6% | +472.0 ps | +66.0 ps | +759.7 ps | +25.1 ps | 5,314 of 5,314 | 0 | clean | 2.6 GB | 99d7263 | make pnr PNR_UNITS=kb_wmem_synbank, make pnr-report |
| kb_wmem_ctrl | 1,261 | 154 | 44.9% | +198.8 ps | +64.2 ps | +641.5 ps | +36.9 ps | 1,152 of 1,152 | 0 | clean | 0.9 GB | 99d7263 | make pnr PNR_UNITS=kb_wmem_ctrl, make pnr-report |
| kb_supd_flip | 696 | 66 | 44.0% | +404.6 ps | +41.4 ps | +1,138.2 ps | +37.4 ps | 631 of 631 | 0 | clean | 0.9 GB | 99d7263 | make pnr PNR_UNITS=kb_supd_flip, make pnr-report |
The instance counts include the tap cells and the buffers of timing repair. Hold is repaired against the 20 ps margin before routing, and routing and extraction take up to 10.5 ps of it back at the fast corner (kb_out, +9.5 ps) and 5.2 ps at the slow corner (kb_sched, +14.8 ps). kb_regs has 1,978 pins at 20% utilization.
