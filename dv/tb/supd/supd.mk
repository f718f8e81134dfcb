# kb_supd with kb_wmem at 64 rows, the proof size, four carriers and the full size
SUPD_DIR := $(BUILD)/supd
SUPD_RTL := $(shell cat rtl/core/kb_supd.f rtl/core/kb_wmem.f | grep -v '^+incdir' | sort -u)
SUPD_CHK := rtl/core/kb_supd_chk.sv rtl/core/kb_supd_carrier_chk.sv rtl/core/kb_supd_judge_chk.sv \
	rtl/core/kb_supd_apply_chk.sv rtl/core/kb_supd_wqueue_chk.sv rtl/core/kb_wmem_chk.sv rtl/common/kb_credit_queue_chk.sv \
	rtl/core/kb_supd_backlog_chk.sv
SUPD_TB := dv/tb/supd/supd.vlt dv/tb/supd/tb_supd_top.v dv/tb/supd/tb_supd.cpp
SUPD_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) -O2 --assert -Wall --x-initial unique \
	$(VERILATOR_CFLAGS) -CFLAGS -std=c++17 +incdir+rtl/include --top-module tb_supd_top

BUILD ?= build
VERILATOR_JOBS ?= 2

# name, ROWS, LANES, CARRIERS, suite, result queue entries per carrier, coverage kind
# (lines and cover points at two carriers of 64 and 8 rows, cover points only at the large sizes)
define SUPD_BUILD
$(SUPD_DIR)/$(1)/Vtb_supd_top: $(SUPD_RTL) $(SUPD_CHK) $(SUPD_TB) dv/tb/supd/supd.mk
	@mkdir -p $(SUPD_DIR)/$(1)
	verilator $(SUPD_VFLAGS) $(call coverage_$(7),tb_supd_top) -Mdir $(SUPD_DIR)/$(1) -GROWS=$(2) -GLANES=$(3) -GCARRIERS=$(4) -GENTRIES=$(6) \
		-CFLAGS "-DTB_ROWS=$(2) -DTB_LANES=$(3) -DTB_CARRIERS=$(4) -DTB_SUITE=$(5)" \
		$(SUPD_RTL) $(SUPD_CHK) $(SUPD_TB) > $(SUPD_DIR)/$(1).log 2>&1 || \
		(tail -40 $(SUPD_DIR)/$(1).log; exit 1)
endef

$(eval $(call SUPD_BUILD,reduced,64,16,2,0,24,exe))
$(eval $(call SUPD_BUILD,proof,8,4,2,0,24,exe))
$(eval $(call SUPD_BUILD,four,64,16,4,2,24,points_exe))
$(eval $(call SUPD_BUILD,full,510,16,2,1,24,points_exe))

TESTS += test-supd test-supd-credit test-supd-one-lane

# the credit exhaustion case of the four-carrier build and the one-lane case of the 64-row build
# run as targets of their own
SUPD_CREDIT_CASE := result credits run out
SUPD_ONE_LANE_CASE := in one lane, one per cycle

.PHONY: test-supd test-supd-credit test-supd-one-lane
SUPD_BINS := $(foreach build,reduced proof four full,$(SUPD_DIR)/$(build)/Vtb_supd_top)

test-supd: $(SUPD_BINS)
	@set -e; for bin in $(SUPD_BINS); do echo "$$bin"; \
		$$bin "+skip=$(SUPD_CREDIT_CASE)" "+skip=$(SUPD_ONE_LANE_CASE)"; done

test-supd-credit: $(SUPD_DIR)/four/Vtb_supd_top
	$(SUPD_DIR)/four/Vtb_supd_top "+case=$(SUPD_CREDIT_CASE)"

test-supd-one-lane: $(SUPD_DIR)/reduced/Vtb_supd_top
	$(SUPD_DIR)/reduced/Vtb_supd_top "+case=$(SUPD_ONE_LANE_CASE)"

# the lane cases of the full-size build, one flip per result with a block arriving and two flips
# of one row per result, also part of test-supd
.PHONY: test-supd-one-lane-full
test-supd-one-lane-full: $(SUPD_DIR)/full/Vtb_supd_top
	$(SUPD_DIR)/full/Vtb_supd_top "+case=corrected results in one lane"

# the case of test-supd in which the candidates behind the head wait for the carrier's own flip
# credit until credit_ok falls, alone
.PHONY: test-supd-own-flips
test-supd-own-flips: $(SUPD_DIR)/reduced/Vtb_supd_top
	$(SUPD_DIR)/reduced/Vtb_supd_top "+case=wait for the carrier's flips"

# the two-carrier build of 64 rows alone
.PHONY: test-supd-reduced test-supd-proof-stale
test-supd-reduced: $(SUPD_DIR)/reduced/Vtb_supd_top
	$(SUPD_DIR)/reduced/Vtb_supd_top "+skip=$(SUPD_CREDIT_CASE)" "+skip=$(SUPD_ONE_LANE_CASE)"

# The mutants of kb_supd run against one directed case of the proof-size build. A result
# queue that never drains stops it after 50,000 cycles, where test-supd would take every
# random case to its 400,000-cycle watchdog first.
test-supd-proof-stale: $(SUPD_DIR)/proof/Vtb_supd_top
	$(SUPD_DIR)/proof/Vtb_supd_top "+case=stale discard sets dirty, offset 0"
