BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# coverage builds and their data sit apart from the plain builds
ifneq ($(COVERAGE),)
ifneq ($(notdir $(BUILD)),coverage)
override BUILD := $(BUILD)/coverage
endif
endif
PLAIN_BUILD := $(patsubst %/coverage,%,$(BUILD))

# job counts follow the cores: the tests, mutants and proofs share one pool of
# JOBS cores, and a model built alone outside the pool takes two
NPROC := $(shell nproc 2> /dev/null || echo 1)
JOBS ?= $(NPROC)
VERILATOR_JOBS ?= $(shell echo $$(( $(NPROC) < 2 ? $(NPROC) : 2 )))
export VERILATOR_JOBS
POOL = $(PYTHON) scripts/pool.py --jobs $(JOBS)

# verilated C++: the code run every cycle at -O1, which compiles in less than half the
# time of -O2 for a few percent of run time, and the constructors and coverage tables,
# which run once, unoptimized because they are about a third of the code
VERILATOR_CFLAGS ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  $(if $(VERILATOR_GROUPS),--output-groups $(VERILATOR_GROUPS))

# Verilator joins the files of a build with -j N into N large ones, which takes about a
# quarter less CPU time than compiling them one by one. Mutant copies set
# VERILATOR_GROUPS=0 to compile every file alone, so that through ccache a copy
# recompiles only the files that its line changes.
VERILATOR_GROUPS ?=

INCDIRS := +incdir+rtl/include
export BUILD PYTHON

# verilated C++ goes through ccache when it is installed, so mutant copies and
# the unit tests reuse the objects that a one-line change leaves alone
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_NOHASHDIR ?= 1
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR
endif

# shipped builds: one file list per unit, named after its top module
FILELISTS := $(sort $(wildcard rtl/*/*.f))
UNITS := $(basename $(notdir $(FILELISTS)))

TESTS :=
# proofs: each dv/formal/<unit>/formal.mk adds its targets
FORMAL_TARGETS :=

-include dv/coverage/coverage.mk
-include dv/model/model.mk
-include model/model.mk
-include $(sort $(wildcard dv/tb/*/*.mk))
-include $(sort $(wildcard dv/formal/*/formal.mk))

.PHONY: all lint test elab formal coverage ci tables-check vectors-check list-tests list-formal list-checks model ber help

all: lint test elab

help:
	@echo "make lint     verilator -Wall and slang on every shipped file list"
	@echo "make test     unit and top-level tests (summary line at the end)"
	@echo "make elab     yosys elaboration checks of every shipped file list"
	@echo "make formal   every proof listed in FORMAL_TARGETS"
	@echo "make coverage line, branch and cover-point coverage of the tests (COVERAGE=1 reuses a test run)"
	@echo "make mutants  the one-line faults of dv/mutants/mutants.tsv, each against its unit test"
	@echo "make ci       lint, elab, mutants, instrumented tests and proofs in one pool, then coverage"
	@echo "make model    Murphi models (outside CI)"
	@echo "make ber      correction BER sweep of the reference model (outside CI)"

list-tests:
	@echo tables-check vectors-check $(TESTS)

list-formal:
	@echo $(FORMAL_TARGETS)

list-checks:
	@echo $(LINT_UNITS) $(ELAB_UNITS)

tables-check:
	$(PYTHON) rtl/tables/gen_tables.py --check

vectors-check:
	$(PYTHON) dv/model/gen_vectors.py --check

# one lint and one elab target per unit, so make -j runs them side by side
LINT_UNITS := $(addprefix lint-,$(UNITS))
ELAB_UNITS := $(addprefix elab-,$(UNITS))
.PHONY: $(LINT_UNITS) $(ELAB_UNITS)

lint: $(LINT_UNITS)
	@test -n "$(FILELISTS)" || { echo "lint: no file lists found"; exit 1; }

$(LINT_UNITS): lint-%:
	@echo "lint $*"
	@$(VERILATOR) --lint-only -Wall $(INCDIRS) --top-module $* -f $(filter %/$*.f,$(FILELISTS))
	@$(SLANG) -q $(INCDIRS:+incdir+%=-I %) --top $* -f $(filter %/$*.f,$(FILELISTS))

elab: $(ELAB_UNITS)
	@test -n "$(FILELISTS)" || { echo "elab: no file lists found"; exit 1; }

$(ELAB_UNITS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*"
	@sh scripts/elab.sh $(filter %/$*.f,$(FILELISTS)) $* $(BUILD)/elab > $(BUILD)/elab/$*.log 2>&1 \
	  || { tail -40 $(BUILD)/elab/$*.log; exit 1; }

test:
	@$(POOL) test

# every proof must pass; a target with no proofs is a failure, not a pass
formal:
	@test -n "$(FORMAL_TARGETS)" || { echo "formal: no proofs found"; exit 1; }
	@$(POOL) formal

# unit synthesis at full size on ASAP7, outside CI
.PHONY: syn-bch syn-syn syn-sched syn-supd mutants
syn-bch:
	sh syn/bch/run.sh $(BUILD)/syn/bch

syn-syn:
	sh syn/syn/run.sh $(BUILD)/syn/syn

syn-sched:
	sh syn/sched/run.sh $(BUILD)/syn/sched

syn-supd:
	sh syn/supd/run.sh $(BUILD)/syn/supd

# the whole kb_top, one Yosys process per unit, then timing at the slow corner
.PHONY: synth pnr pnr-report
synth:
	sh syn/synth.sh $(BUILD)/synth

# layouts of the units of syn/pnr/units.txt, one at a time (PNR_UNITS picks some), after a
# check that the rows lay out every unit of kb_top
PNR_WORK ?= $(BUILD)/pnr
PNR_UNITS ?=
pnr:
	sh syn/pnr/all.sh $(PNR_WORK) $(PNR_UNITS)

pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_WORK) $(PNR_UNITS)

# kb_top in Icarus, outside CI: from X on a netlist of make gl-synth with the flow's ASAP7
# cell models and the macro models (gl-reset), the same on the RTL (gl-reset-rtl), and a
# line loopback with corrected errors and the client words, latency and counters checked
# (gl-loop, gl-loop-rtl). GL_PARAMS is the size of gl-synth and of the netlist benches,
# GL_RTL_PARAMS that of the RTL benches, and GL_NETLIST the netlist folder. A block must
# hold whole client words (kb_txfrm_chk) and kb_rxsync needs 320 rows or more, so 354 rows
# is the smallest size that carries traffic. The full-size netlist of make synth is too
# large for Icarus on this machine (doc/known_issues.rst).
ASAP7_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_PARAMS ?= CARRIERS=1 LANES=2 ROWS=354 INTERVAL=975 FLOOR=1600
GL_RTL_PARAMS ?= $(GL_PARAMS)
GL_SYNTH ?= $(BUILD)/gl/synth
GL_NETLIST ?= $(GL_SYNTH)/netlist
GL_BLOCKS ?= 2
# carriers looped back, the first GL_LOOPED of them (all unless set)
GL_LOOPED ?=
GL_MACROS := $(sort $(wildcard rtl/ram/models/*.v))
GL_RTL = $(shell grep -v '^\s*\(//\|+\|$$\)' rtl/top/kb_top.f)
gl_bench_params = $(foreach param,$(2),-P$(1).$(param))
gl_loop_params = $(call gl_bench_params,tb_gl_loop,$(1)) -Ptb_gl_loop.BLOCKS=$(GL_BLOCKS) \
  $(if $(GL_LOOPED),-Ptb_gl_loop.LOOPED=$(GL_LOOPED))
# Icarus and Yosys memory is capped, so a netlist too large for the machine fails the run
# at once instead of starving the other jobs
GL_MEMORY_KB ?= 8000000
GL_SYNTH_MEMORY_KB ?= 9000000

# check_gl_netlist(target): the tools and a finished netlist must be there
define check_gl_netlist
	@test -n "$(FLOW_HOME)" || { echo "$(1): FLOW_HOME is not set"; exit 1; }
	@test -n "$(strip $(ASAP7_CELLS))" || { echo "$(1): no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -s $(GL_NETLIST)/kb_top.v || { echo "$(1): no kb_top netlist in $(GL_NETLIST), run make gl-synth"; exit 1; }
	@mkdir -p $(BUILD)/gl
endef

# run_gl(name, log, pass line): a bench binary, its log and the pass line it must print
define run_gl
	ulimit -v $(GL_MEMORY_KB) && /usr/bin/time -v -o $(BUILD)/gl/$(1).time vvp -n $(BUILD)/gl/$(1) \
	  > $(BUILD)/gl/$(1).log; status=$$?; cat $(BUILD)/gl/$(1).log; \
	  grep -h "Elapsed\|Maximum resident" $(BUILD)/gl/$(1).time; test $$status = 0
	@grep -q "^$(2): pass" $(BUILD)/gl/$(1).log
endef

.PHONY: gl-synth gl-reset gl-reset-rtl gl-loop gl-loop-rtl
gl-synth:
	@mkdir -p $(GL_SYNTH)
	ulimit -v $(GL_SYNTH_MEMORY_KB) && DESIGN_NAME=kb_top KB_PARAMS="$(GL_PARAMS)" sh syn/synth.sh $(GL_SYNTH)

gl-reset:
	$(call check_gl_netlist,gl-reset)
	ulimit -v $(GL_MEMORY_KB) && /usr/bin/time -v -o $(BUILD)/gl/reset-compile.time iverilog -g2005 -DGL_NETLIST \
	  -I rtl/include $(call gl_bench_params,tb_gl_reset,$(GL_PARAMS)) -s tb_gl_reset -o $(BUILD)/gl/reset \
	  dv/gl/tb_gl_reset.v $(GL_NETLIST)/*.v $(ASAP7_CELLS) $(GL_MACROS); status=$$?; \
	  grep -h "Elapsed\|Maximum resident" $(BUILD)/gl/reset-compile.time; test $$status = 0
	$(call run_gl,reset,gl-reset)

gl-reset-rtl:
	@mkdir -p $(BUILD)/gl
	iverilog -g2005 -DSYNTHESIS -I rtl/include $(call gl_bench_params,tb_gl_reset,$(GL_RTL_PARAMS)) \
	  -s tb_gl_reset -o $(BUILD)/gl/reset-rtl dv/gl/tb_gl_reset.v $(GL_RTL)
	$(call run_gl,reset-rtl,gl-reset)

gl-loop:
	$(call check_gl_netlist,gl-loop)
	ulimit -v $(GL_MEMORY_KB) && /usr/bin/time -v -o $(BUILD)/gl/loop-compile.time iverilog -g2005 -DGL_NETLIST \
	  -I rtl/include $(call gl_loop_params,$(GL_PARAMS)) -s tb_gl_loop -o $(BUILD)/gl/loop \
	  dv/gl/tb_gl_loop.v dv/gl/tb_gl_carrier.v $(GL_NETLIST)/*.v $(ASAP7_CELLS) $(GL_MACROS); status=$$?; \
	  grep -h "Elapsed\|Maximum resident" $(BUILD)/gl/loop-compile.time; test $$status = 0
	$(call run_gl,loop,gl-loop)

gl-loop-rtl:
	@mkdir -p $(BUILD)/gl
	iverilog -g2005 -DSYNTHESIS -I rtl/include $(call gl_loop_params,$(GL_RTL_PARAMS)) -s tb_gl_loop \
	  -o $(BUILD)/gl/loop-rtl dv/gl/tb_gl_loop.v dv/gl/tb_gl_carrier.v $(GL_RTL)
	$(call run_gl,loop-rtl,gl-loop)

# mutants of the units whose tests pass, each run on a plain build of a copy of the tree
MUTANT_UNITS ?= kb_bch,kb_syn,kb_wmem,kb_sched,kb_supd,kb_txfrm,kb_enc,kb_rxsync,kb_out,kb_regs,kb_stat
mutants:
	@$(POOL) mutants --units $(MUTANT_UNITS) --mutant-build $(PLAIN_BUILD)

# what CI runs: lint and elab of every unit, the instrumented tests, the mutants and the
# proofs share one pool, longest first, and the coverage check follows the tests
ifneq ($(COVERAGE),)
ci:
	@$(POOL) checks test mutants formal coverage --units $(MUTANT_UNITS) --mutant-build $(PLAIN_BUILD)
else
ci:
	@$(MAKE) --no-print-directory COVERAGE=1 ci
endif
