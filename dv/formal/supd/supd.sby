[tasks]
apply
judge
flip
carrier
room
lanebank
flipbank
glue
backlog
reach

[options]
apply: mode prove
apply: depth 2
judge: mode prove
flip: mode prove
carrier: mode prove
room: mode prove
room: depth 2
lanebank: mode prove
flipbank: mode prove
glue: mode prove
glue: depth 2
backlog: mode prove
reach: mode cover
reach: depth 12

[engines]
apply: smtbmc bitwuzla
judge: abc pdr
flip: abc pdr
carrier: abc pdr
room: smtbmc yices
lanebank: abc pdr
flipbank: abc pdr
glue: smtbmc bitwuzla
backlog: abc pdr
reach: smtbmc yices

[script]
# the parts, each alone, with only the properties of its inputs that the parts driving them
# assert
apply: read_slang -I . kb_rom_h_stub.v kb_supd_apply.v kb_supd_apply_chk.sv kb_supd_apply_part.sv --top kb_supd_apply_part
apply: prep -top kb_supd_apply_part
apply: chformal -remove c:*a_flips_fit
judge: read_slang -I . kb_supd_judge.v kb_supd_judge_chk.sv kb_supd_judge_part.sv --top kb_supd_judge_part
judge: prep -top kb_supd_judge_part
flip: read_slang -I . kb_supd_flip.v kb_supd_judge_chk.sv kb_supd_flip_part.sv --top kb_supd_flip_part
flip: prep -top kb_supd_flip_part
lanebank: read_slang -I . -G WIDTH=40 -G SOURCES=8 -G BANK_W=2 -G KEY_W=4 -G PROBE=1 kb_supd_wqueue.v kb_supd_bank.v kb_supd_wqueue_chk.sv kb_supd_bank_part.sv --top kb_supd_bank_part
lanebank: prep -top kb_supd_bank_part
flipbank: read_slang -I . -G WIDTH=22 -G SOURCES=4 -G BANK_W=5 -G KEY_W=1 -G PROBE=0 kb_supd_wqueue.v kb_supd_bank.v kb_supd_wqueue_chk.sv kb_supd_bank_part.sv --top kb_supd_bank_part
flipbank: prep -top kb_supd_bank_part

lanebank: chformal -assert2assume c:*a_bank_room_kept
flipbank: chformal -assert2assume c:*a_bank_room_kept

# an apply path with the judgment and the read word of the result RAM cut free and the
# properties of the judgment assumed: the candidates
carrier: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_bank.v kb_supd_carrier.v kb_supd_judge_chk.sv kb_supd_carrier_part.sv --top kb_supd_carrier_part
carrier: chformal -remove c:*a_lane_room_kept c:*a_flip_room_kept c:*a_flips_credited c:*a_crossing_flips
carrier: chformal -assert2assume c:*u_kb_supd_judge_chk.*
carrier: cutpoint w:u_carrier.judged w:u_carrier.applied w:u_carrier.judge_count w:u_carrier.u_results.read_data
carrier: prep -top kb_supd_carrier_part
carrier: chformal -remove -cover

# the same, with the candidates and the apply stage assumed as well: the flips that the apply
# stage and the whole path take, and the room of every bank
room: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_bank.v kb_supd_carrier.v kb_supd_judge_chk.sv kb_supd_apply_chk.sv kb_supd_wqueue_chk.sv kb_supd_proof_chk.sv kb_supd_carrier_part.sv --top kb_supd_carrier_part
room: chformal -remove c:*u_kb_supd_wqueue_chk.* c:*u_kb_supd_bank_chk.* c:*a_bank_room_kept %d c:*a_one_for_one c:*a_within_depth
room: chformal -assert2assume c:*u_kb_supd_judge_chk.* c:*u_kb_supd_candidate_chk.* c:*u_kb_supd_apply_chk.* c:*a_flips_fit %d
room: cutpoint w:u_carrier.judged w:u_carrier.applied w:u_carrier.judge_count w:u_carrier.cross_exists w:u_carrier.u_results.read_data
room: prep -top kb_supd_carrier_part
room: chformal -remove -cover

# the same apply path with every part assumed as proved above, and the bank counts of the
# whole path asserted
glue: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_bank.v kb_supd_carrier.v kb_supd_judge_chk.sv kb_supd_apply_chk.sv kb_supd_wqueue_chk.sv kb_supd_proof_chk.sv kb_supd_carrier_part.sv --top kb_supd_carrier_part
glue: chformal -remove c:*a_flips_within_bank c:*u_kb_supd_wqueue_chk.* c:*a_pending_valid_only
glue: chformal -assert2assume c:*u_kb_supd_judge_chk.* c:*u_kb_supd_candidate_chk.* c:*u_kb_supd_apply_chk.* c:*u_kb_supd_wqueue_chk.* c:*u_kb_supd_bank_chk.*
glue: cutpoint w:u_carrier.judged w:u_carrier.applied w:u_carrier.judge_count w:u_carrier.cross_exists w:u_carrier.u_results.read_data
glue: prep -top kb_supd_carrier_part
glue: chformal -remove -cover

# the judging backlog of kb_supd, with the carrier slices and the flip budget cut free and the
# flush of each slice its epoch compare
backlog: read_slang -I . --blackboxed-module kb_supd_carrier --blackboxed-module kb_supd_flip kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_bank.v kb_supd_carrier.v kb_supd_flip.v kb_supd.v kb_supd_backlog_part.sv --top kb_supd_backlog_part
backlog: cutpoint -blackbox
backlog: prep -top kb_supd_backlog_part

# the glue task's assumptions in cover mode, outside make: they leave full queues reachable
reach: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_bank.v kb_supd_carrier.v kb_supd_judge_chk.sv kb_supd_apply_chk.sv kb_supd_wqueue_chk.sv kb_supd_proof_chk.sv kb_supd_carrier_part.sv --top kb_supd_carrier_part
reach: chformal -remove c:*a_flips_within_bank c:*u_kb_supd_wqueue_chk.* c:*a_pending_valid_only
reach: chformal -assert2assume c:*u_kb_supd_judge_chk.* c:*u_kb_supd_candidate_chk.* c:*u_kb_supd_apply_chk.* c:*u_kb_supd_wqueue_chk.* c:*u_kb_supd_bank_chk.*
reach: cutpoint w:u_carrier.judged w:u_carrier.applied w:u_carrier.judge_count w:u_carrier.cross_exists w:u_carrier.u_results.read_data
reach: prep -top kb_supd_carrier_part
reach: chformal -remove -assert

# out-of-range part-selects of free inputs read as x; let them take any value, and map the
# PDR tasks to gates first, because the AIGER writer takes no x
judge: techmap
judge: opt -fast
flip: techmap
flip: opt -fast
carrier: techmap
carrier: opt -fast
lanebank: techmap
lanebank: opt -fast
flipbank: techmap
flipbank: opt -fast
backlog: techmap
backlog: opt -fast
setundef -anyseq

[files]
kb_defs.vh rtl/include/kb_defs.vh
kb_rom_h_stub.v dv/formal/supd/kb_rom_h_stub.v
kb_ram_macros.vh rtl/include/kb_ram_macros.vh
kb_ram_1r1w.v rtl/ram/kb_ram_1r1w.v
kb_supd_derive.v rtl/core/kb_supd_derive.v
kb_supd_results.v rtl/core/kb_supd_results.v
kb_supd_judge.v rtl/core/kb_supd_judge.v
kb_supd_apply.v rtl/core/kb_supd_apply.v
kb_supd_wqueue.v rtl/core/kb_supd_wqueue.v
kb_supd_flip.v rtl/core/kb_supd_flip.v
kb_supd_bank.v rtl/core/kb_supd_bank.v
kb_supd_carrier.v rtl/core/kb_supd_carrier.v
kb_supd.v rtl/core/kb_supd.v
kb_supd_judge_chk.sv rtl/core/kb_supd_judge_chk.sv
kb_supd_apply_chk.sv rtl/core/kb_supd_apply_chk.sv
kb_supd_wqueue_chk.sv rtl/core/kb_supd_wqueue_chk.sv
kb_supd_proof_chk.sv dv/formal/supd/kb_supd_proof_chk.sv
kb_supd_apply_part.sv dv/formal/supd/kb_supd_apply_part.sv
kb_supd_judge_part.sv dv/formal/supd/kb_supd_judge_part.sv
kb_supd_flip_part.sv dv/formal/supd/kb_supd_flip_part.sv
kb_supd_bank_part.sv dv/formal/supd/kb_supd_bank_part.sv
kb_supd_carrier_part.sv dv/formal/supd/kb_supd_carrier_part.sv
kb_supd_backlog_part.sv dv/formal/supd/kb_supd_backlog_part.sv
