[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 6
reach: mode cover
reach: depth 12

[engines]
btor btormc

[script]
read_slang -I . kb_rom_h_stub.v kb_ram_1r1w.v kb_supd_derive.v kb_supd_results.v kb_supd_judge.v kb_supd_apply.v kb_supd_wqueue.v kb_supd_flip.v kb_supd_carrier.v kb_supd.v kb_supd_proof_chk.sv kb_supd_proof.sv --top kb_supd_proof
prep -top kb_supd_proof
# the cover task looks only for traces
reach: chformal -remove -assert
# out-of-range part-selects of free window inputs read as x; let them take any value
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
