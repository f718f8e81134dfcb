BUILD ?= build
VERILATOR_JOBS ?= 2

REGS_TB := dv/tb/regs
REGS_BUILD := $(BUILD)/regs
REGS_LISTS := rtl/ctrl/kb_regs.f rtl/ctrl/kb_stat.f
REGS_RTL := $(shell sed -n 's/^rtl/rtl/p' $(REGS_LISTS) | sort -u)
REGS_CHECKERS := rtl/ctrl/kb_regs_chk.sv rtl/ctrl/kb_stat_chk.sv
REGS_CPP := $(REGS_TB)/tb_regs.cpp
REGS_SOURCES := $(REGS_LISTS) $(REGS_RTL) $(REGS_CHECKERS) rtl/include/kb_defs.vh \
	$(REGS_TB)/kb_regs_tb.sv $(REGS_CPP) $(REGS_TB)/regs_model.h sw/kb_regs.h

# carriers lanes rows interval counter width slots width
REGS_SIZE_full := 4 16 510 975 32 48
REGS_SIZE_proof := 2 4 8 24 32 48
REGS_SIZE_narrow := 2 4 8 24 10 14
REGS_SIZES := full proof narrow

# 32-bit counters cannot wrap at the proof size within a test, the narrow build covers them
REGS_TESTS_full :=
REGS_TESTS_proof := +tests=reset_values,access_types,pslverr,pstrb,w1c_event,alarm_inputs,pending_apply,snapshot_atomic,snap_clear,slots_min,status_inputs,reset_traffic,random
REGS_TESTS_narrow :=

regs_size = $(word $(2),$(REGS_SIZE_$(1)))
regs_params = -GCARRIERS=$(call regs_size,$(1),1) -GLANES=$(call regs_size,$(1),2) \
	-GROWS=$(call regs_size,$(1),3) -GINTERVAL=$(call regs_size,$(1),4) \
	-GCOUNTER_W=$(call regs_size,$(1),5) -GSLOTS_W=$(call regs_size,$(1),6)
regs_defines = -CFLAGS "-DTB_CARRIERS=$(call regs_size,$(1),1) -DTB_LANES=$(call regs_size,$(1),2) \
	-DTB_ROWS=$(call regs_size,$(1),3) -DTB_INTERVAL=$(call regs_size,$(1),4) \
	-DTB_COUNTER_W=$(call regs_size,$(1),5) -DTB_SLOTS_W=$(call regs_size,$(1),6)"

REGS_VERILATE := verilator --cc --exe --build -j $(VERILATOR_JOBS) -Wall --assert --x-assign unique --x-initial unique \
	$(VERILATOR_CFLAGS) +incdir+rtl/include \
	-CFLAGS -I$(abspath $(REGS_TB)) -CFLAGS -I$(abspath sw) --top-module kb_regs_tb

# random initial state, then reset
REGS_RUN := +verilator+seed+1 +verilator+rand+reset+2 +seed=1

$(REGS_BUILD)/%/Vkb_regs_tb: $(REGS_SOURCES)
	@mkdir -p $(REGS_BUILD)
	$(REGS_VERILATE) $(call coverage_exe,kb_regs_tb) $(call regs_params,$*) $(call regs_defines,$*) --Mdir $(REGS_BUILD)/$* \
		-o Vkb_regs_tb $(REGS_RTL) $(REGS_CHECKERS) $(REGS_TB)/kb_regs_tb.sv $(abspath $(REGS_CPP)) \
		> $(REGS_BUILD)/$*.log

define regs_run
	@echo "kb_regs and kb_stat at the $(1) size"
	$(REGS_BUILD)/$(1)/Vkb_regs_tb $(REGS_RUN) $(REGS_TESTS_$(1))

endef

TESTS += test-regs

# one target per size, so that a mutant needs one build only
REGS_SIZE_TESTS := $(addprefix test-regs-,$(REGS_SIZES))

.PHONY: test-regs $(REGS_SIZE_TESTS)
test-regs: $(REGS_SIZE_TESTS)

$(REGS_SIZE_TESTS): test-regs-%: $(REGS_BUILD)/%/Vkb_regs_tb
	$(call regs_run,$*)
