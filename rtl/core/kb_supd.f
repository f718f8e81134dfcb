+incdir+rtl/include
rtl/tables/kb_rom_h.v
rtl/common/kb_credit_queue.v
rtl/core/kb_supd_derive.v
rtl/core/kb_supd_results.v
rtl/core/kb_supd_judge.v
rtl/core/kb_supd_apply.v
rtl/core/kb_supd_wqueue.v
rtl/core/kb_supd_flip.v
rtl/core/kb_supd_carrier.v
rtl/core/kb_supd.v
