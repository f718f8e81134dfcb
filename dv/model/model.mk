BUILD ?= build
REFMODEL_DIR := dv/model
REFMODEL_BUILD := $(BUILD)/model
REFMODEL_CXX ?= g++
REFMODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
REFMODEL_CASES ?= dv/tests/cases
REFMODEL_JOBS ?= 4

REFMODEL_LIB_SRC := $(REFMODEL_DIR)/kb_model.cpp $(REFMODEL_DIR)/kb_link.cpp
REFMODEL_HDR := $(REFMODEL_DIR)/kb_model.h $(REFMODEL_DIR)/kb_link.h

.PHONY: test-model test-model-replay ber

$(REFMODEL_BUILD)/kb_model_test: $(REFMODEL_LIB_SRC) $(REFMODEL_DIR)/kb_model_test.cpp $(REFMODEL_HDR)
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -I$(REFMODEL_DIR) $(REFMODEL_LIB_SRC) $(REFMODEL_DIR)/kb_model_test.cpp -o $@

$(REFMODEL_BUILD)/ber_sweep: $(REFMODEL_LIB_SRC) $(REFMODEL_DIR)/ber_sweep.cpp $(REFMODEL_HDR)
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -pthread -I$(REFMODEL_DIR) $(REFMODEL_LIB_SRC) $(REFMODEL_DIR)/ber_sweep.cpp -o $@

$(REFMODEL_BUILD)/kb_replay: $(REFMODEL_LIB_SRC) $(REFMODEL_DIR)/kb_replay.cpp $(REFMODEL_HDR)
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -pthread -I$(REFMODEL_DIR) $(REFMODEL_DIR)/kb_model.cpp $(REFMODEL_DIR)/kb_replay.cpp -o $@

# the channel of test-top-correct (seed 201) on the model, both budgets, and the channel of the
# isolation cases (seed 801) on the floor alone, also with skipping off at the rate and line
# phase of test-top-isolation-floor: the specified decoder delivers them clean
test-model-replay: $(REFMODEL_BUILD)/kb_replay
	$(REFMODEL_BUILD)/kb_replay --seed 201 --expect-clean
	$(REFMODEL_BUILD)/kb_replay --seed 201 --unlimited --expect-clean
	$(REFMODEL_BUILD)/kb_replay --seed 801 --expect-clean
	$(REFMODEL_BUILD)/kb_replay --seed 801 --skip-off --ber 2.75e-3 --offset 30 --expect-clean

test-model: $(REFMODEL_BUILD)/kb_model_test
	$(REFMODEL_BUILD)/kb_model_test $(REFMODEL_CASES)

# correction BER of the floor-only model, outside CI, with skipping on and then off
ber: $(REFMODEL_BUILD)/ber_sweep $(REFMODEL_BUILD)/kb_replay
	$(REFMODEL_BUILD)/ber_sweep --jobs $(REFMODEL_JOBS) | tee $(REFMODEL_BUILD)/ber_sweep.txt
	$(REFMODEL_BUILD)/kb_replay --skip-off --grid 2.5e-3 4.0e-3 0.25e-3 --seeds 801 805 \
		--phases 39 25 --jobs $(REFMODEL_JOBS) --list | tee $(REFMODEL_BUILD)/ber_skip_off.txt

TESTS += test-model test-model-replay
