+incdir+rtl/include
rtl/common/kb_fifo.v
rtl/rx/kb_rxsync_search.v
rtl/rx/kb_rxsync_gear.v
rtl/rx/kb_rxsync.v
