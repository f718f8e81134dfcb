[tasks]
apply
judge
lanequeue
flipqueue
unit
reach

[options]
apply: mode prove
apply: depth 2
judge: mode prove
lanequeue: mode prove
flipqueue: mode prove
unit: mode bmc
unit: depth 6
reach: mode cover
reach: depth 12

[engines]
apply: smtbmc bitwuzla
judge: abc pdr
lanequeue: abc pdr
flipqueue: abc pdr
unit: btor btormc
reach: btor btormc

[script]
# the parts, each alone with every input free
apply: read_slang -I . kb_rom_h_stub.v kb_supd_apply.v kb_supd_apply_chk.sv kb_supd_apply_part.sv --top kb_supd_apply_part
apply: prep -top kb_supd_apply_part
apply: chformal -remove c:*a_flips_fit
judge: read_slang -I . kb_supd_judge.v kb_supd_judge_chk.sv kb_supd_judge_part.sv --top kb_supd_judge_part
judge: prep -top kb_supd_judge_part
lanequeue: read_slang -I . kb_supd_wqueue.v kb_supd_wqueue_chk.sv kb_supd_wqueue_part.sv --top kb_supd_wqueue_part
lanequeue: prep -top kb_supd_wqueue_part
flipqueue: read_slang -I . -G WIDTH=22 -G SOURCES=4 -G KEY_W=1 kb_supd_wqueue.v kb_supd_wqueue_chk.sv kb_supd_wqueue_part.sv --top kb_supd_wqueue_part
flipqueue: prep -top kb_supd_wqueue_part
lanequeue: chformal -assert2assume c:*a_no_overflow
flipqueue: chformal -assert2assume c:*a_no_overflow

# the whole unit
unit: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_flip.v kb_supd_bank.v kb_supd_carrier.v kb_supd.v kb_supd_proof_chk.sv kb_supd_proof.sv --top kb_supd_proof
reach: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_flip.v kb_supd_bank.v kb_supd_carrier.v kb_supd.v kb_supd_proof_chk.sv kb_supd_proof.sv --top kb_supd_proof
unit: prep -top kb_supd_proof
reach: prep -top kb_supd_proof
reach: chformal -remove -assert

# out-of-range part-selects of free inputs read as x; let them take any value, and map the
# parts to gates first, because the AIGER writer of the PDR tasks takes no x
judge: techmap
judge: opt -fast
lanequeue: techmap
lanequeue: opt -fast
flipqueue: techmap
flipqueue: opt -fast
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
kb_supd_proof_chk.sv dv/formal/supd/kb_supd_proof_chk.sv
kb_supd_proof.sv dv/formal/supd/kb_supd_proof.sv
kb_supd_carrier_chk.sv rtl/core/kb_supd_carrier_chk.sv
kb_supd_judge_chk.sv rtl/core/kb_supd_judge_chk.sv
kb_supd_apply_chk.sv rtl/core/kb_supd_apply_chk.sv
kb_supd_wqueue_chk.sv rtl/core/kb_supd_wqueue_chk.sv
kb_supd_apply_part.sv dv/formal/supd/kb_supd_apply_part.sv
kb_supd_judge_part.sv dv/formal/supd/kb_supd_judge_part.sv
kb_supd_wqueue_part.sv dv/formal/supd/kb_supd_wqueue_part.sv
