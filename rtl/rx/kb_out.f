+incdir+rtl/include
rtl/common/kb_fifo.v
rtl/ram/kb_ram_1r1w.v
rtl/rx/kb_out_pack.v
rtl/rx/kb_out_buffer.v
rtl/rx/kb_out.v
