BUILD ?= build
VERILATOR_JOBS ?= 2

WMEM_TB := dv/tb/wmem
WMEM_BUILD := $(BUILD)/wmem
WMEM_CHECKERS := rtl/core/kb_wmem_chk.sv rtl/common/kb_credit_queue_chk.sv
WMEM_SOURCES := $(shell sed -n 's/^rtl/rtl/p' rtl/core/kb_wmem.f) $(WMEM_CHECKERS) rtl/core/kb_wmem.f \
	rtl/include/kb_defs.vh $(WMEM_TB)/tb_wmem.cpp
WMEM_VERILATOR := verilator --cc --exe --build --assert -Wall -O2 $(VERILATOR_CFLAGS) -CFLAGS -std=c++20 \
	--x-assign unique --x-initial unique --top-module kb_wmem -j $(VERILATOR_JOBS)
# RAM contents start random, so the store clear is exercised from garbage
WMEM_RUN := +verilator+rand+reset+2 +verilator+seed+7

# $(1) build name, $(2) ROWS, $(3) LANES, $(4) length scale
define wmem_build
$(WMEM_BUILD)/$(1)/Vkb_wmem: $(WMEM_SOURCES)
	mkdir -p $(WMEM_BUILD)/$(1)
	$(WMEM_VERILATOR) $(call coverage_exe,kb_wmem) -f rtl/core/kb_wmem.f $(WMEM_CHECKERS) $(WMEM_TB)/tb_wmem.cpp \
		-GROWS=$(2) -GLANES=$(3) -CFLAGS "-DT_ROWS=$(2) -DT_LANES=$(3) -DT_SCALE=$(4)" \
		--Mdir $(WMEM_BUILD)/$(1) -o Vkb_wmem
endef

$(eval $(call wmem_build,rows64,64,16,1))
$(eval $(call wmem_build,rows510,510,16,1))
$(eval $(call wmem_build,proof,8,4,2))

.PHONY: test-wmem
TESTS += test-wmem

# one target per size, in this order, so that a mutant needs one build only
.PHONY: test-wmem-proof test-wmem-rows64 test-wmem-rows510
test-wmem: test-wmem-proof test-wmem-rows64 test-wmem-rows510

test-wmem-proof: $(WMEM_BUILD)/proof/Vkb_wmem
	$(WMEM_BUILD)/proof/Vkb_wmem $(WMEM_RUN)

test-wmem-rows64: $(WMEM_BUILD)/rows64/Vkb_wmem
	$(WMEM_BUILD)/rows64/Vkb_wmem $(WMEM_RUN)
	$(WMEM_BUILD)/rows64/Vkb_wmem $(WMEM_RUN) +test=stale_toggle +stale_toggles

test-wmem-rows510: $(WMEM_BUILD)/rows510/Vkb_wmem
	$(WMEM_BUILD)/rows510/Vkb_wmem $(WMEM_RUN) +test=flush,toggle_run,guard_edge,issue_drain

# toggles for the first rows of the next block while the retiring block is still read
.PHONY: test-wmem-guard-carry
TESTS += test-wmem-guard-carry

test-wmem-guard-carry: $(WMEM_BUILD)/rows64/Vkb_wmem
	$(WMEM_BUILD)/rows64/Vkb_wmem $(WMEM_RUN) +test=guard_carry
