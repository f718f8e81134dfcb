+incdir+rtl/include
rtl/common/kb_fifo.v
rtl/ram/models/kb_macro_1p_model.v
rtl/ram/models/kb_macro_1r1w_model.v
rtl/ram/models/fakeram7_256x256.v
rtl/ram/models/fakeram7_64x256.v
rtl/ram/models/fakeram7_2048x39.v
rtl/ram/models/fakeram7_256x32.v
rtl/ram/models/fakeram7_256x34.v
rtl/ram/models/fakeram7_128x64.v
rtl/ram/models/fakeram7_64x21.v
rtl/ram/models/fakeram7_64x25.v
rtl/ram/models/fakeram7_64x28.v
rtl/ram/models/fakeregfile_128x64.v
rtl/ram/models/fakeregfile_64x64.v
rtl/ram/models/fakeregfile_32x46.v
rtl/ram/kb_ram_1p_tile.v
rtl/ram/kb_ram_1r1w_tile.v
rtl/ram/kb_ram_1p.v
rtl/ram/kb_ram_1r1w.v
rtl/rx/kb_out_pack.v
rtl/rx/kb_out_buffer.v
rtl/rx/kb_out.v
