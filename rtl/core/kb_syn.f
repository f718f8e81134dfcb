+incdir+rtl/include
rtl/tables/kb_rom_h.v
rtl/core/kb_syn.v
