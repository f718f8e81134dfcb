BUILD ?= build
VERILATOR_JOBS ?= 2
VERILATOR ?= verilator

SYN_BUILD := $(BUILD)/syn
SYN_SIZES := 510 64 8
SYN_SOURCES := $(filter rtl/%,$(shell cat rtl/core/kb_syn.f)) rtl/core/kb_syn_chk.sv rtl/include/kb_defs.vh \
	dv/tb/syn/tb_syn.cpp
SYN_VERILATE := $(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) -O2 -Wall --assert --x-assign unique --x-initial unique \
	$(VERILATOR_CFLAGS) \
	-f rtl/core/kb_syn.f rtl/core/kb_syn_chk.sv --top-module kb_syn

$(SYN_BUILD)/rows%/Vkb_syn: $(SYN_SOURCES)
	@mkdir -p $(SYN_BUILD)
	$(SYN_VERILATE) $(call coverage_exe,kb_syn) -GROWS=$* -CFLAGS -DTB_ROWS=$* --Mdir $(SYN_BUILD)/rows$* \
		-o Vkb_syn $(abspath dv/tb/syn/tb_syn.cpp) > $(SYN_BUILD)/rows$*.log 2>&1 \
		|| { tail -30 $(SYN_BUILD)/rows$*.log; exit 1; }

TESTS += test-syn

.PHONY: test-syn
test-syn: $(foreach rows,$(SYN_SIZES),$(SYN_BUILD)/rows$(rows)/Vkb_syn)
	@status=0; for rows in $(SYN_SIZES); do \
		echo "kb_syn at ROWS $$rows"; \
		$(SYN_BUILD)/rows$$rows/Vkb_syn +verilator+seed+1 +verilator+rand+reset+2 || status=1; \
	done; exit $$status

# one size alone, for the mutants
SYN_SIZE_TESTS := $(addprefix test-syn-rows,$(SYN_SIZES))
.PHONY: $(SYN_SIZE_TESTS)
$(SYN_SIZE_TESTS): test-syn-rows%: $(SYN_BUILD)/rows%/Vkb_syn
	$(SYN_BUILD)/rows$*/Vkb_syn +verilator+seed+1 +verilator+rand+reset+2
