+incdir+rtl/include
rtl/common/kb_fifo.v
rtl/tx/kb_txfrm.v
rtl/tx/kb_enc.v
rtl/rx/kb_rxsync_search.v
rtl/rx/kb_rxsync_gear.v
rtl/rx/kb_rxsync.v
rtl/tables/kb_rom_h.v
rtl/core/kb_syn.v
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
rtl/common/kb_credit_queue.v
rtl/core/kb_wmem_ctrl.v
rtl/core/kb_wmem_synbank.v
rtl/core/kb_wmem_flipbank.v
rtl/core/kb_wmem.v
rtl/rx/kb_out_pack.v
rtl/rx/kb_out_buffer.v
rtl/rx/kb_out.v
rtl/core/kb_sched_decode.v
rtl/core/kb_sched_lane.v
rtl/core/kb_sched_arb.v
rtl/core/kb_sched.v
rtl/core/kb_gf_mul.v
rtl/core/kb_bch_frobenius.v
rtl/core/kb_bch_locator.v
rtl/core/kb_bch_roots.v
rtl/core/kb_bch.v
rtl/tables/kb_rom_inv.v
rtl/tables/kb_rom_log.v
rtl/tables/kb_rom_cubic_pair.v
rtl/tables/kb_rom_cube_root.v
rtl/core/kb_supd_derive.v
rtl/core/kb_supd_results.v
rtl/core/kb_supd_judge.v
rtl/core/kb_supd_apply.v
rtl/core/kb_supd_wqueue.v
rtl/core/kb_supd_flip.v
rtl/core/kb_supd_bank.v
rtl/core/kb_supd_carrier.v
rtl/core/kb_supd.v
rtl/ctrl/kb_regs.v
rtl/ctrl/kb_stat_counter.v
rtl/ctrl/kb_stat.v
rtl/top/kb_top.v
