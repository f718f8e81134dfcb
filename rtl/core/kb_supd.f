+incdir+rtl/include
rtl/tables/kb_rom_h.v
rtl/core/kb_supd_derive.v
rtl/core/kb_supd_queue.v
rtl/core/kb_supd_admit.v
rtl/core/kb_supd_bank.v
rtl/core/kb_supd_engine.v
rtl/core/kb_supd_arb.v
rtl/core/kb_supd_carrier.v
rtl/core/kb_supd.v
