[tasks]
floor0 tested0 prove
floor1 tested1 prove
reach0 tested0 reach
reach1 tested1 reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 28

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
tested0: read_slang --unroll-limit=100000 -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=0
tested1: read_slang --unroll-limit=100000 -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=1
prep -top kb_sched_floor

[files]
kb_defs.vh rtl/include/kb_defs.vh
kb_sched_decode.v rtl/core/kb_sched_decode.v
kb_sched_lane.v rtl/core/kb_sched_lane.v
kb_sched_arb.v rtl/core/kb_sched_arb.v
kb_sched.v rtl/core/kb_sched.v
kb_sched_arb_chk.sv rtl/core/kb_sched_arb_chk.sv
kb_sched_floor.sv dv/formal/sched/kb_sched_floor.sv
