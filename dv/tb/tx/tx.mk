BUILD ?= build
VERILATOR_JOBS ?= 2
VERILATOR ?= verilator

TX_BUILD := $(BUILD)/tx
TX_RTL := $(shell sed -n 's/^rtl/rtl/p' rtl/tx/kb_txfrm.f rtl/tx/kb_enc.f | sort -u)
TX_ENC_RTL := $(shell sed -n 's/^rtl/rtl/p' rtl/tx/kb_enc.f)
TX_CHECKERS := rtl/common/kb_fifo_chk.sv rtl/tx/kb_txfrm_chk.sv rtl/tx/kb_enc_chk.sv
TX_MODEL := dv/model/kb_model.cpp dv/model/kb_model.h rtl/include/kb_defs.vh dv/tb/tx/tx_bench.h
TX_ENC_ROWS := 64
TX_VERILATE := $(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) -Wall --assert --x-assign unique --x-initial unique \
	$(VERILATOR_CFLAGS) -CFLAGS -std=c++17 \
	-CFLAGS -I$(abspath dv/model) +incdir+rtl/include

# framer and encoder at full size
$(TX_BUILD)/full/Vkb_tx_tb: $(TX_RTL) $(TX_CHECKERS) dv/tb/tx/kb_tx_tb.sv dv/tb/tx/tb_tx.cpp $(TX_MODEL)
	@mkdir -p $(dir $@)
	$(TX_VERILATE) $(call coverage_exe,kb_tx_tb) --Mdir $(dir $@) -o Vkb_tx_tb --top-module kb_tx_tb \
		$(TX_RTL) $(TX_CHECKERS) dv/tb/tx/kb_tx_tb.sv \
		$(abspath dv/tb/tx/tb_tx.cpp dv/model/kb_model.cpp)

# encoder alone at a reduced block size
$(TX_BUILD)/enc$(TX_ENC_ROWS)/Vkb_enc: $(TX_ENC_RTL) rtl/common/kb_fifo_chk.sv rtl/tx/kb_enc_chk.sv \
		dv/tb/tx/tb_enc.cpp $(TX_MODEL)
	@mkdir -p $(dir $@)
	$(TX_VERILATE) $(call coverage_exe,kb_enc) --Mdir $(dir $@) -o Vkb_enc --top-module kb_enc -GROWS=$(TX_ENC_ROWS) \
		-CFLAGS -DTB_ROWS=$(TX_ENC_ROWS) $(TX_ENC_RTL) rtl/common/kb_fifo_chk.sv rtl/tx/kb_enc_chk.sv \
		$(abspath dv/tb/tx/tb_enc.cpp dv/model/kb_model.cpp)

TESTS += test-tx

# framer and encoder, and the encoder alone, as targets of their own so that a mutant
# needs one build only
.PHONY: test-tx test-tx-full test-tx-enc test-tx-long
test-tx: test-tx-full test-tx-enc

test-tx-full: $(TX_BUILD)/full/Vkb_tx_tb
	$(TX_BUILD)/full/Vkb_tx_tb --cases=dv/tests/cases

test-tx-enc: $(TX_BUILD)/enc$(TX_ENC_ROWS)/Vkb_enc
	$(TX_BUILD)/enc$(TX_ENC_ROWS)/Vkb_enc

# 240 and 100 blocks at full size, outside CI
test-tx-long: $(TX_BUILD)/full/Vkb_tx_tb
	$(TX_BUILD)/full/Vkb_tx_tb --long
