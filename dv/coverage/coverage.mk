# COVERAGE=1 builds every test model with line, branch and cover-point counters,
# and each model writes its counters to KB_COVERAGE_DIR from a bound final block
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_SV := $(abspath dv/coverage/coverage.vlt dv/coverage/kb_cov_dump.sv)
COVERAGE_CPP := $(abspath dv/coverage/kb_cov_write.cpp)
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_REPORT := $(PLAIN_BUILD)/coverage/report

ifneq ($(COVERAGE),)
KB_COVERAGE_DIR := $(abspath $(BUILD))/data
export KB_COVERAGE_DIR
endif

# verilator arguments of a model whose top module is $(1): coverage_exe for
# --exe builds, coverage_lib for a library linked by the testbench make file
coverage_exe = $(if $(COVERAGE),$(COVERAGE_FLAGS) +define+KB_COV_TOP=$(1) $(COVERAGE_SV) $(COVERAGE_CPP))
coverage_lib = $(if $(COVERAGE),$(COVERAGE_FLAGS) +define+KB_COV_TOP=$(1) $(COVERAGE_SV))
# the top-level model and the large sizes of a unit count cover points only, because a
# line-instrumented build takes several times the plain one; coverage_points_exe is for --exe builds
coverage_points = $(if $(COVERAGE),--coverage-user +define+KB_COV_TOP=$(1) $(COVERAGE_SV))
coverage_points_exe = $(if $(COVERAGE),--coverage-user +define+KB_COV_TOP=$(1) $(COVERAGE_SV) $(COVERAGE_CPP))

COVERAGE_CHECK = $(PYTHON) scripts/coverage.py --data $(PLAIN_BUILD)/coverage/data \
	--out $(COVERAGE_REPORT) --verilator-coverage $(VERILATOR_COVERAGE)

# a coverage miss listed in dv/known_failures.txt is reported but does not fail the run,
# like a listed test
COVERAGE_KNOWN = { grep -q '^coverage[[:space:]]' dv/known_failures.txt && \
	echo "KNOWN coverage fails as listed in dv/known_failures.txt"; }

# a test run of the same make (COVERAGE=1 ... test coverage) leaves the data,
# otherwise the instrumented tests run here first
.PHONY: coverage coverage-report
ifneq ($(COVERAGE),)
coverage: test
	@$(COVERAGE_CHECK) || $(COVERAGE_KNOWN)
else
coverage:
	@status=0; $(MAKE) --no-print-directory COVERAGE=1 test || status=1; \
	$(COVERAGE_CHECK) || $(COVERAGE_KNOWN) || status=1; exit $$status
endif

# report of the data already there, without running anything
coverage-report:
	@$(COVERAGE_CHECK)
