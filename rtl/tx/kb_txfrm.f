+incdir+rtl/include
rtl/common/kb_fifo.v
rtl/tx/kb_txfrm.v
