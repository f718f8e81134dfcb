rtl/core/kb_gf_mul.v
rtl/core/kb_bch_frobenius.v
rtl/core/kb_bch_locator.v
rtl/core/kb_bch_roots.v
rtl/core/kb_bch.v
rtl/tables/kb_rom_inv.v
rtl/tables/kb_rom_log.v
rtl/tables/kb_rom_cubic_pair.v
rtl/tables/kb_rom_cube_root.v
