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

All units are written and wired into kb_top (rtl/top) with its final ports for four carriers. Every unit passes its own testbench, listed below. The top-level testbench (dv/tb/top) runs one carrier end to end through the whole pool, and all its cases pass: the transmit line matches the model's encoder bit for bit, three channel seeds at the recorded input error rate are delivered clean with exact corrected-bit counts, the 4 x 4 stall is counted without a hang, every syndrome equals H times the stored bits at each window boundary, reset in mid-traffic is followed by an access in the first cycle, and every block sees the same latency. Nothing is claimed yet for four carriers at the top: isolation, sharing and latency on all carriers are not yet tested there. kb_sched and kb_supd do not yet meet 400 MHz at full size (see doc/known_issues.rst).

| unit | own test | what the test covers |
| --- | --- | --- |
| kb_bch | make test-bch | every galois vector of weight 0 to 5, every single and double error, random weights 0 to 4 at full and proof size |
| kb_wmem | make test-wmem | syndrome store deltas, forwarding and merging, issue reads, flip toggles, retirement reads, row gating, flush and clear from random RAM contents |
| kb_sched | make test-sched | scan order, ranking, floor, deficit and sharing against a cycle-level C++ model at three sizes |
| kb_syn | make test-syn | row syndromes and column accumulator deltas against an independent C++ computation at three sizes |
| kb_rxsync, kb_out | make test-rx | marker search at every offset, lock rules, line stop, rate alarm, retirement schedule, descrambling, packing, justification, backpressure, drops and flush |
| kb_regs, kb_stat | make test-regs | every register, PSLVERR, strobes, W1C, pending and apply, snapshot atomicity, counter wrap, reset in traffic |
| reference model | make test-model | encoder and decoder against the galois vectors, stall, guard and budget cases |

## Results

| figure | value | measured by |
| --- | --- | --- |
| correction target of the floor-budget model | input BER 4.0e-3, 64 delivered blocks clean for 5 seeds | make ber |
| seeds whose first delivered block keeps errors at 4.0e-3, with 1, 2 and 3 priming blocks, of 600 | 600, 13 and 0 | make ber |
| kb_bch engine, ASAP7 slow corner, 2.5 ns, no wire parasitics | 11,300 cells, worst slack +1,187 ps, latency 7 cycles | make syn-bch |
| kb_syn at full size, ASAP7 slow corner, 2.5 ns, after global placement and buffering, ideal clock | 261,622 cells, worst slack +543 ps | make syn-syn |
| kb_sched at full size, same conditions | 386,414 cells, worst slack -8,985 ps (misses 400 MHz) | make syn-sched |
| kb_supd at full size, same conditions | 515,524 cells, worst slack -1,315 ps (misses 400 MHz) | make syn-supd |
| kb_bch, kb_syn, kb_enc, kb_rxsync, kb_txfrm, kb_out, kb_regs and kb_stat, each alone through the flow's synthesis, ASAP7 slow corner, 2.5 ns, no wire load, ideal clock, 750 ps outside the block on each port | 15,202, 337,442, 276,122, 45,391, 33,147, 34,066 (12 macros), 3,616 and 17,148 cells, worst slack +1,155, +949, +778, +982, +837, +881, +808 and +1,371 ps | syn/synth.sh with DESIGN_NAME set to the unit |
| kb_top at full size through the flow's synthesis | not measured, the first run was stopped by the out-of-memory killer | make synth |
| marker word to first client word | 5,860 cycles (K_OUT = 10) at the kb_out ports | make test-rx |
| spare slots against weights over 64 intervals, full size | within 0.5% | make test-sched |
| Murphi models of the update protocol | 2,177,029 and 83,096 states, no error | make model |
| 4 x 4 stall at the top | stays uncorrected, NONZERO = UNCORR = 8, no hang | make test-top-stall |
| marker word to first client word at the top, clean and at 4.0e-3 | 5,860 cycles for every block | make test-top-latency |
| one carrier at 4.0e-3, channel seeds 201, 202 and 203 | 65 delivered blocks clean each, CORR_ONES and CORR_ZEROS equal the errors received as 1 and as 0 | make test-top-correct, test-top-correct-202, test-top-correct-203 |
| syndromes against H times the stored bits, 12 window boundaries | 50 active sets and 7 leaving sets, no row differs | make test-top-syndrome-invariant |
| mutants | 27 killed, 2 proved equivalent with eqy, 1 waived, of 30 | make mutants |

## Test

```
make lint elab && make -j2 COVERAGE=1 mutants test formal coverage
```

This is the command CI runs, with mutants and tests side by side. The mutants target applies each of the 30 deliberate one-line faults of dv/mutants/mutants.tsv to a copy of the tree and runs the unit test that must catch it. It needs Verilator 5, slang, Yosys with read_slang, g++ and Python 3 with the packages in dv/model/requirements.txt. Verilated C++ goes through ccache when it is installed. The test target ends with a line of the form `N passed, N failed`. Tests listed in dv/known_failures.txt run and are reported but do not fail the run.

Other targets, outside CI: `make model` (Murphi, needs the rumur package), `make ber`, `make synth`, `make syn-bch`, `make syn-syn`, `make syn-sched` and `make syn-supd` (need the OpenROAD flow scripts in `$FLOW_HOME`).

## Synthesis

`make synth` takes the whole kb_top at full size (four carriers, sixteen engines, 510 rows) through the synthesis step of the OpenROAD flow scripts in `$FLOW_HOME` on ASAP7, with syn/config.mk and syn/constraints.sdc. The RAM wrappers map every array over 4,096 bits to the fakeram7 and fakeregfile macros named in rtl/ram/macros.txt, which the flow reads as LEF and Liberty views. read_slang gives every instance a module of its own, so syn/dedupe.py merges identical instances after elaboration and each unit is mapped once, as one kept module. OpenSTA then times the netlist at the slow corner against a 2.5 ns clock, with no wire load, an ideal clock and 30% of the cycle outside the block on every port, and syn/summary.py writes build/synth/summary.txt. The summary fails when a report, a section or a line of it is missing or does not parse.

The synthesis step uses the flow's area script for ABC (ABC_AREA = 1), because the speed script took 2.4 times as long on kb_bch for 60 ps more slack.

On this machine (8 cores and 24 GB, shared with other jobs) the first full run had not left the synthesis step after 63 minutes, when the out-of-memory killer stopped it at a peak of 5.6 GB (see doc/known_issues.rst). kb_enc alone needs 3.0 GB in ABC, and kb_sched and kb_supd are larger, so the full run should be started while the machine is otherwise quiet. A single unit runs through the same scripts with `DESIGN_NAME`, `KB_FILELIST` and `SYNTH_KEEP_MODULES` set to it (for example `DESIGN_NAME=kb_out KB_FILELIST=rtl/rx/kb_out.f SYNTH_KEEP_MODULES=kb_out sh syn/synth.sh build/synth-out`) in 1 to 23 minutes and at most 3.0 GB (kb_enc), measured with /usr/bin/time -v.

