# kb_bch engine: Verilator testbench at full size and at the proof size
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

BCH_BUILD := $(BUILD)/bch
BCH_LATENCY := 7
BCH_SEED := 1
BCH_RANDOM := 20000
BCH_VECTORS := dv/tests/cases/bch_vectors.txt
BCH_SMALL_ROWS := 8

BCH_RTL := \
  rtl/core/kb_gf_mul.v \
  rtl/core/kb_bch_frobenius.v \
  rtl/core/kb_bch_locator.v \
  rtl/core/kb_bch_roots.v \
  rtl/core/kb_bch.v \
  rtl/tables/kb_rom_inv.v \
  rtl/tables/kb_rom_log.v \
  rtl/tables/kb_rom_cubic_pair.v \
  rtl/tables/kb_rom_cube_root.v
BCH_CHK := rtl/core/kb_bch_chk.sv rtl/tables/kb_rom_h.v
BCH_TB := dv/tb/bch/tb_bch.cpp

BCH_FLAGS := --cc --exe --build -O2 $(VERILATOR_CFLAGS) --assert -Wall \
  --x-assign unique --x-initial unique \
  -Irtl/include --top-module kb_bch

TESTS += test-bch

.PHONY: test-bch test-bch-full test-bch-small lint-bch

$(BCH_BUILD)/full/Vkb_bch: $(BCH_RTL) $(BCH_CHK) $(BCH_TB) rtl/include/kb_defs.vh | $(BCH_BUILD)
	$(VERILATOR) $(BCH_FLAGS) $(call coverage_exe,kb_bch) -GROWS=510 -CFLAGS -DKB_TB_ROWS=510 \
	  -Mdir $(BCH_BUILD)/full $(BCH_RTL) $(BCH_CHK) $(abspath $(BCH_TB)) > $(BCH_BUILD)/full.log

$(BCH_BUILD)/small/Vkb_bch: $(BCH_RTL) $(BCH_CHK) $(BCH_TB) rtl/include/kb_defs.vh | $(BCH_BUILD)
	$(VERILATOR) $(BCH_FLAGS) $(call coverage_exe,kb_bch) -GROWS=$(BCH_SMALL_ROWS) -CFLAGS -DKB_TB_ROWS=$(BCH_SMALL_ROWS) \
	  -Mdir $(BCH_BUILD)/small $(BCH_RTL) $(BCH_CHK) $(abspath $(BCH_TB)) > $(BCH_BUILD)/small.log

$(BCH_BUILD):
	mkdir -p $@

# one target per size, so that a mutant needs one build only
test-bch: test-bch-full test-bch-small

test-bch-full: $(BCH_BUILD)/full/Vkb_bch
	$(BCH_BUILD)/full/Vkb_bch +latency=$(BCH_LATENCY) +seed=$(BCH_SEED) +random=$(BCH_RANDOM) \
	  +verilator+seed+$(BCH_SEED) +verilator+rand+reset+2
	$(BCH_BUILD)/full/Vkb_bch +latency=$(BCH_LATENCY) +seed=$(BCH_SEED) +pairs \
	  +verilator+seed+$(BCH_SEED) +verilator+rand+reset+2
	$(BCH_BUILD)/full/Vkb_bch +latency=$(BCH_LATENCY) +seed=$(BCH_SEED) +vectors=$(BCH_VECTORS) \
	  +verilator+seed+$(BCH_SEED) +verilator+rand+reset+2

test-bch-small: $(BCH_BUILD)/small/Vkb_bch
	$(BCH_BUILD)/small/Vkb_bch +latency=$(BCH_LATENCY) +seed=$(BCH_SEED) +random=$(BCH_RANDOM) \
	  +verilator+seed+$(BCH_SEED) +verilator+rand+reset+2

lint-bch:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module kb_bch $(BCH_RTL)
	$(VERILATOR) --lint-only -Wall --assert -Irtl/include --top-module kb_bch $(BCH_RTL) $(BCH_CHK)
	$(SLANG) -q -I rtl/include --top kb_bch $(BCH_RTL) $(BCH_CHK)
