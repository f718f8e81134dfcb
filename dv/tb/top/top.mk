BUILD ?= build
VERILATOR ?= verilator

TOP_BUILD := $(BUILD)/top
TOP_FILELIST ?= rtl/top/kb_top.f
TOP_RTL = $(shell test -f $(TOP_FILELIST) && sed -n '/^[^+-].*\.s\?v$$/p' $(TOP_FILELIST))
# every unit in the build brings its bound checker
TOP_CHECKERS = $(wildcard $(patsubst %.v,%_chk.sv,$(TOP_RTL)))
TOP_CPP := dv/tb/top/tb_top.cpp dv/tb/top/top_bench.cpp dv/model/kb_model.cpp dv/model/kb_link.cpp
TOP_HDR := dv/tb/top/top_bench.h dv/tb/top/window_view.h dv/tb/top/sched_shadow.h dv/tb/sched/sched_model.h \
	dv/model/kb_model.h dv/model/kb_link.h sw/kb_regs.h
# signals of the testbench view, read through VPI
TOP_VLT := dv/tb/top/top.vlt
TOP_CPP += dv/tb/top/tb_top_ctrl.cpp
VERILATOR_JOBS ?= 2
# the top build is the longest single step of the test run, so it gets more jobs
TOP_JOBS ?= 4
TOP_SEED := 1
TOP_RUN := +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)
TOP_ARGS ?=
TOP_CASES := tx-match correct correct-202 correct-203 stall syndrome-invariant reset latency \
	correct4 isolation isolation-random sharing sharing-extreme contention syndrome-invariant4 \
	isolation-saturated isolation-saturated-skip sharing-weights-1-255 three-flip-victim guard-boundary \
	latency4 line-stop rate relock relock-lol weights-in-service sharing-after-light rx-reconfig reset-relock \
	miscorrection-retired isolation-floor sharing-half-lanes

# the design is verilated into a library of its own, so harness changes only relink
TOP_LIB := $(TOP_BUILD)/design
TOP_VERILATE := $(VERILATOR) --cc --build -j $(TOP_JOBS) -Wall --assert --vpi \
	--x-assign unique --x-initial unique -O2 \
	$(VERILATOR_CFLAGS) +incdir+rtl/include
TOP_ROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TOP_CXXFLAGS = -O2 -std=c++17 -faligned-new -DVM_COVERAGE=$(if $(COVERAGE),1,0) -DVM_SC=0 -DVM_TRACE=0 \
	-I$(TOP_LIB) -I$(TOP_ROOT)/include -I$(TOP_ROOT)/include/vltstd \
	-Idv/tb/top -Idv/tb/sched -Idv/model -Isw
TOP_OBJ := $(patsubst %.cpp,$(TOP_BUILD)/obj/%.o,$(notdir $(TOP_CPP) $(if $(COVERAGE),$(COVERAGE_CPP))))

$(TOP_LIB)/libVkb_top.a: $(TOP_FILELIST) $(TOP_RTL) $(TOP_CHECKERS) $(TOP_VLT) rtl/include/kb_defs.vh
	@mkdir -p $(TOP_LIB)
	$(TOP_VERILATE) $(call coverage_points,kb_top) --Mdir $(TOP_LIB) --top-module kb_top \
		$(TOP_VLT) -f $(TOP_FILELIST) $(TOP_CHECKERS) > $(TOP_BUILD)/verilate.log 2>&1 \
		|| { tail -40 $(TOP_BUILD)/verilate.log; exit 1; }

$(TOP_BUILD)/obj/%.o: dv/tb/top/%.cpp $(TOP_HDR) $(TOP_LIB)/libVkb_top.a
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CXXFLAGS) -c $< -o $@

$(TOP_BUILD)/obj/%.o: dv/model/%.cpp $(TOP_HDR)
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CXXFLAGS) -c $< -o $@

$(TOP_BUILD)/obj/%.o: dv/coverage/%.cpp $(TOP_LIB)/libVkb_top.a
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CXXFLAGS) -c $< -o $@

$(TOP_BUILD)/Vkb_top: $(TOP_OBJ) $(TOP_LIB)/libVkb_top.a
	$(CXX) $(TOP_OBJ) $(TOP_LIB)/libVkb_top.a $(TOP_LIB)/libverilated.a -pthread -latomic -ldl -o $@

# control and client cases
TOP_CASES += bp-limit tx-underrun uncorr-irq snapshot tx-disable rate-100g reset-traffic \
	carrier-disable flush-full

define top_case
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/Vkb_top
	$(TOP_BUILD)/Vkb_top +test=$(1) $(TOP_RUN) $(TOP_ARGS)
endef
$(foreach case,$(TOP_CASES),$(eval $(call top_case,$(case))))

# every case runs, and the target fails when any of them did
.PHONY: test-top
test-top: $(TOP_BUILD)/Vkb_top
	@failed=""; for case in $(TOP_CASES); do \
	  $(TOP_BUILD)/Vkb_top +test=$$case $(TOP_RUN) $(TOP_ARGS) || failed="$$failed $$case"; \
	done; \
	test -z "$$failed" || { echo "test-top failed:$$failed"; exit 1; }

TESTS += $(addprefix test-top-,$(TOP_CASES))
