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
unit: depth 12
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
unit: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_flip.v kb_supd_carrier.v kb_supd.v kb_supd_proof_chk.sv kb_supd_carrier_chk.sv kb_supd_judge_chk.sv kb_supd_apply_chk.sv kb_supd_wqueue_chk.sv kb_supd_proof.sv --top kb_supd_proof
reach: read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_flip.v kb_supd_carrier.v kb_supd.v kb_supd_proof_chk.sv kb_supd_proof.sv --top kb_supd_proof
unit: prep -top kb_supd_proof
reach: prep -top kb_supd_proof
reach: chformal -remove -assert

# The unit task cuts what its properties never read (payloads, stored results, change bits) and
# the outputs of the parts proved above, and assumes what those proofs assert in their place.
unit: cutpoint w:*entry_data_reg w:*g_flops.mem w:*g_flops.rdata_reg
unit: cutpoint w:*u_carrier.head_lane w:*u_carrier.head_result w:*u_carrier.change_reg
unit: cutpoint w:*u_carrier.judged w:*u_carrier.applied w:*u_carrier.in_window w:*u_carrier.cross_exists w:*u_carrier.cross_gen w:*u_carrier.tog_gen w:*u_carrier.judge_count w:*u_carrier.flip_spend w:*u_carrier.flip_held w:*u_carrier.flip_waiting
unit: cutpoint w:*u_carrier.sd_src_valid w:*u_carrier.sd_src_lane w:*u_carrier.sd_src_data w:*u_carrier.ft_src_valid w:*u_carrier.ft_src_bank w:*u_carrier.ft_src_data
unit: chformal -assert2assume c:*u_kb_supd_judge_chk.*
unit: chformal -assert2assume c:*a_flips_routed c:*a_deltas_routed c:*a_quiet
unit: chformal -assert2assume c:*a_full_pointers c:*a_contiguous c:*a_count_tracked

# out-of-range part-selects of free inputs read as x; let them take any value
techmap
opt -fast
setundef -anyseq

[files]
kb_defs.vh rtl/include/kb_defs.vh
kb_rom_h_stub.v dv/formal/supd/kb_rom_h_stub.v
kb_ram_1r1w.v rtl/ram/kb_ram_1r1w.v
kb_supd_derive.v rtl/core/kb_supd_derive.v
kb_supd_results.v rtl/core/kb_supd_results.v
kb_supd_judge.v rtl/core/kb_supd_judge.v
kb_supd_apply.v rtl/core/kb_supd_apply.v
kb_supd_wqueue.v rtl/core/kb_supd_wqueue.v
kb_supd_flip.v rtl/core/kb_supd_flip.v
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
