BUILD ?= build
VERILATOR_JOBS ?= 2

RX_TB := dv/tb/rx
RX_BUILD := $(BUILD)/rx
RX_FLAGS := --cc --exe --build -j $(VERILATOR_JOBS) -Wall --assert --x-assign unique --x-initial unique \
	$(VERILATOR_CFLAGS) -CFLAGS -std=c++17 \
	+incdir+rtl/include

RXSYNC_SOURCES := $(shell sed -n 's/^rtl/rtl/p' rtl/rx/kb_rxsync.f) rtl/common/kb_fifo_chk.sv \
	rtl/rx/kb_rxsync_chk.sv
OUT_SOURCES := $(shell sed -n 's/^rtl/rtl/p' rtl/rx/kb_out.f) rtl/common/kb_fifo_chk.sv \
	rtl/rx/kb_out_chk.sv

$(RX_BUILD)/rxsync/Vkb_rxsync: $(RXSYNC_SOURCES) $(RX_TB)/tb_rxsync.cpp $(RX_TB)/rx_bench.h \
		rtl/include/kb_defs.vh
	mkdir -p $(RX_BUILD)/rxsync
	verilator $(RX_FLAGS) $(call coverage_exe,kb_rxsync) --top-module kb_rxsync --Mdir $(RX_BUILD)/rxsync -o Vkb_rxsync \
		$(RXSYNC_SOURCES) $(abspath $(RX_TB)/tb_rxsync.cpp)

OUT_DEPS := $(OUT_SOURCES) $(RX_TB)/tb_out.cpp $(RX_TB)/rx_bench.h dv/model/kb_model.cpp \
	dv/model/kb_model.h rtl/include/kb_defs.vh
OUT_VERILATE := verilator $(RX_FLAGS) -CFLAGS -I$(abspath dv/model) --top-module kb_out -o Vkb_out

$(RX_BUILD)/out/Vkb_out: $(OUT_DEPS)
	mkdir -p $(RX_BUILD)/out
	$(OUT_VERILATE) $(call coverage_exe,kb_out) --Mdir $(RX_BUILD)/out \
		$(OUT_SOURCES) $(abspath $(RX_TB)/tb_out.cpp) $(abspath dv/model/kb_model.cpp)

# kb_out also at the rows of the gate-level size
OUT_SMALL_ROWS := 354
OUT_SMALL := $(RX_BUILD)/out$(OUT_SMALL_ROWS)/Vkb_out

$(OUT_SMALL): $(OUT_DEPS)
	mkdir -p $(dir $@)
	$(OUT_VERILATE) $(call coverage_exe,kb_out) -GROWS=$(OUT_SMALL_ROWS) \
		-CFLAGS -DTB_ROWS=$(OUT_SMALL_ROWS) --Mdir $(dir $@) \
		$(OUT_SOURCES) $(abspath $(RX_TB)/tb_out.cpp) $(abspath dv/model/kb_model.cpp)

.PHONY: test-rx test-rx-rxsync test-rx-out test-rx-out-full
test-rx: test-rx-rxsync test-rx-out

# random RAM and register contents at start, fixed seeds
test-rx-rxsync: $(RX_BUILD)/rxsync/Vkb_rxsync
	$(RX_BUILD)/rxsync/Vkb_rxsync

test-rx-out: $(RX_BUILD)/out/Vkb_out $(OUT_SMALL)
	@status=0; \
	echo "kb_out at ROWS 510"; $(RX_BUILD)/out/Vkb_out || status=1; \
	echo "kb_out at ROWS $(OUT_SMALL_ROWS)"; $(OUT_SMALL) || status=1; \
	exit $$status

# the product size alone, for the mutants of kb_out
test-rx-out-full: $(RX_BUILD)/out/Vkb_out
	$(RX_BUILD)/out/Vkb_out

TESTS += test-rx
