+incdir+rtl/include
rtl/tables/kb_rom_h.v
rtl/ram/models/kb_macro_1r1w_model.v
rtl/ram/models/fakeregfile_128x64.v
rtl/ram/models/fakeregfile_64x64.v
rtl/ram/models/fakeregfile_32x46.v
rtl/ram/kb_ram_1r1w_tile.v
rtl/ram/kb_ram_1r1w.v
rtl/core/kb_supd_derive.v
rtl/core/kb_supd_results.v
rtl/core/kb_supd_judge.v
rtl/core/kb_supd_apply.v
rtl/core/kb_supd_wqueue.v
rtl/core/kb_supd_flip.v
rtl/core/kb_supd_bank.v
rtl/core/kb_supd_carrier.v
rtl/core/kb_supd.v
