[tasks]
floor0 prove
floor1 prove
leave0 prove
leave1 prove
reach0 reach
reach1 reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 27

[engines]
floor0: smtbmc bitwuzla
floor1: smtbmc bitwuzla
leave0: smtbmc bitwuzla
leave1: smtbmc bitwuzla
reach: smtbmc yices

[script]
floor0: read_slang -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=0 -G LEAVES=0
floor1: read_slang -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=1 -G LEAVES=0
leave0: read_slang -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=0 -G LEAVES=1
leave1: read_slang -D KB_FLOOR_PROOF -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=1 -G LEAVES=1
reach0: read_slang -D KB_FLOOR_PROOF -D KB_FLOOR_REACH -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=0 -G LEAVES=1
reach1: read_slang -D KB_FLOOR_PROOF -D KB_FLOOR_REACH -I . kb_sched_decode.v kb_sched_lane.v kb_sched_arb.v kb_sched.v kb_sched_arb_chk.sv kb_sched_floor.sv --top kb_sched_floor -G TESTED=1 -G LEAVES=1
prep -top kb_sched_floor

[files]
kb_defs.vh rtl/include/kb_defs.vh
kb_sched_decode.v rtl/core/kb_sched_decode.v
kb_sched_lane.v rtl/core/kb_sched_lane.v
kb_sched_arb.v rtl/core/kb_sched_arb.v
kb_sched.v rtl/core/kb_sched.v
kb_sched_arb_chk.sv rtl/core/kb_sched_arb_chk.sv
kb_sched_floor.sv dv/formal/sched/kb_sched_floor.sv
