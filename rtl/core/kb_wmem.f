+incdir+rtl/include
rtl/ram/kb_ram_1r1w.v
rtl/core/kb_wmem_ctrl.v
rtl/core/kb_wmem_synbank.v
rtl/core/kb_wmem_flipbank.v
rtl/core/kb_wmem.v
