+incdir+rtl/include
rtl/ctrl/kb_regs.v
