BUILD ?= build
VERILATOR_JOBS ?= 2
VERILATOR ?= verilator

SCHED_BUILD := $(BUILD)/sched
SCHED_SOURCES := $(filter rtl/%,$(shell cat rtl/core/kb_sched.f)) rtl/core/kb_sched_chk.sv rtl/core/kb_sched_arb_chk.sv rtl/include/kb_defs.vh \
	dv/tb/sched/tb_sched.cpp dv/tb/sched/sched_model.h dv/tb/sched/sched.vlt

# carriers lanes rows interval floor
SCHED_SIZE_proof := 2 4 8 24 40
SCHED_SIZE_mid := 4 16 64 100 320
SCHED_SIZE_full := 4 16 510 975 2550
SCHED_SIZES := proof mid full

sched_size = $(word $(2),$(SCHED_SIZE_$(1)))
sched_params = -GCARRIERS=$(call sched_size,$(1),1) -GLANES=$(call sched_size,$(1),2) \
	-GROWS=$(call sched_size,$(1),3) -GINTERVAL=$(call sched_size,$(1),4) -GFLOOR=$(call sched_size,$(1),5)
sched_defines = -CFLAGS "-DTB_CARRIERS=$(call sched_size,$(1),1) -DTB_LANES=$(call sched_size,$(1),2) \
	-DTB_ROWS=$(call sched_size,$(1),3) -DTB_INTERVAL=$(call sched_size,$(1),4) -DTB_FLOOR=$(call sched_size,$(1),5)"

SCHED_VERILATE := $(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) -O2 -Wall --assert --x-assign unique --x-initial unique \
	$(VERILATOR_CFLAGS) \
	dv/tb/sched/sched.vlt -f rtl/core/kb_sched.f rtl/core/kb_sched_chk.sv rtl/core/kb_sched_arb_chk.sv --top-module kb_sched

$(SCHED_BUILD)/%/Vkb_sched: $(SCHED_SOURCES)
	@mkdir -p $(SCHED_BUILD)
	$(SCHED_VERILATE) $(call coverage_exe,kb_sched) $(call sched_params,$*) $(call sched_defines,$*) --Mdir $(SCHED_BUILD)/$* \
		-CFLAGS -I$(abspath dv/tb/sched) -o Vkb_sched $(abspath dv/tb/sched/tb_sched.cpp) \
		> $(SCHED_BUILD)/$*.log 2>&1 || { tail -30 $(SCHED_BUILD)/$*.log; exit 1; }

TESTS += test-sched test-sched-sharing-mid test-sched-transition-mid test-sched-leave test-sched-debt

# the case of design review finding 46, which fails, runs as a target of its own
SCHED_LEAVE := keep a checked head across a set leave

# the case of design review finding 41, which fails, runs at full size as a target of its own
SCHED_DEBT := carrier 1 in lanes 0 to 7

# the sharing check with weights 10:255:60:31 at the middle size runs as a target of its own
SCHED_MID_SHARING := weights 10:255:60:31

# At the middle size a weight-1 carrier beside weights of 255 is owed 27 to 79
# spare slots in 64 intervals, and one refill of it alone (16 slots) is 20% to
# 60% of that. These cases run there as a target of their own.
SCHED_MID_TRANSITION := changed to 1:255:1:255|then 1:255:255:255|carrier 0 in two lanes|credited one cycle in 8

# A weight-1 carrier beside three of weight 255 is owed about 27 spare slots
# in 64 intervals at the middle size, so the cases that measure it after a
# loss of credit or a bank of refills run at full size only.
SCHED_FULL_ONLY := without credit one cycle in|carrier 0 light, then saturated

.PHONY: test-sched test-sched-sharing-mid test-sched-transition-mid test-sched-leave test-sched-debt
test-sched: $(foreach size,$(SCHED_SIZES),$(SCHED_BUILD)/$(size)/Vkb_sched)
	@status=0; for size in $(SCHED_SIZES); do \
		echo "kb_sched at the $$size size"; \
		skip="+skip=$(SCHED_LEAVE)|$(SCHED_DEBT)"; [ $$size = mid ] && skip="$$skip|$(SCHED_MID_SHARING)|$(SCHED_MID_TRANSITION)|$(SCHED_FULL_ONLY)"; \
		$(SCHED_BUILD)/$$size/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "$$skip" || status=1; \
	done; exit $$status

test-sched-sharing-mid: $(SCHED_BUILD)/mid/Vkb_sched
	$(SCHED_BUILD)/mid/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+case=$(SCHED_MID_SHARING)"

test-sched-transition-mid: $(SCHED_BUILD)/mid/Vkb_sched
	$(SCHED_BUILD)/mid/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+case=$(SCHED_MID_TRANSITION)"

# one size of test-sched without the cases that have targets of their own, for the
# mutants of kb_sched
.PHONY: test-sched-proof
test-sched-proof: $(SCHED_BUILD)/proof/Vkb_sched
	$(SCHED_BUILD)/proof/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+skip=$(SCHED_LEAVE)|$(SCHED_DEBT)"

# the middle size without the cases that have targets of their own
.PHONY: test-sched-mid
test-sched-mid: $(SCHED_BUILD)/mid/Vkb_sched
	$(SCHED_BUILD)/mid/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+skip=$(SCHED_MID_TRANSITION)|$(SCHED_LEAVE)|$(SCHED_DEBT)|$(SCHED_FULL_ONLY)"

test-sched-leave: $(SCHED_BUILD)/mid/Vkb_sched $(SCHED_BUILD)/full/Vkb_sched
	@status=0; for size in mid full; do \
		echo "kb_sched at the $$size size"; \
		$(SCHED_BUILD)/$$size/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+case=$(SCHED_LEAVE)" || status=1; \
	done; exit $$status

test-sched-debt: $(SCHED_BUILD)/full/Vkb_sched
	$(SCHED_BUILD)/full/Vkb_sched +verilator+seed+1 +verilator+rand+reset+2 "+case=$(SCHED_DEBT)"
