+incdir+rtl/include
rtl/ctrl/kb_stat_counter.v
rtl/ctrl/kb_stat.v
