SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

UNITS := fft slv ic map ilv dec ctl sch
TEST_JOBS ?= $(shell n=$$(( $$(nproc) / 2 )); echo $$(( n > 0 ? n : 1 )))

include tools/tools.mk
include syn/libs.mk
include tools/pnr.mk

# test fragments append to TESTS (and COVERAGE_TESTS) and define test-NAME
TESTS :=
COVERAGE_TESTS :=
include $(wildcard dv/model/test.mk dv/unit/*/test.mk dv/top/test.mk dv/ber/ber.mk)
include formal/formal.mk

.PHONY: help lint test elab synth formal coverage mutants clean

help:
	@echo "targets: lint test elab synth formal coverage mutants clean, test-NAME for one test"
	@echo "tests: $(TESTS)"

# lint
VERILATOR_LINT := $(VERILATOR) --lint-only --quiet -Wall +1364-2005ext+v rtl/lint_waivers.vlt
SLANG := slang
SLANG_FLAGS := -q --std 1364-2005 --error-limit 0 -Wextra -Werror

lint_build = test -f $(1) || { echo "lint: $(1) is missing" >&2; exit 1; }; \
	echo "lint $(2) from $(1)"; \
	$(VERILATOR_LINT) --top-module $(2) $(3) -f rtl/macros_sim.f -f $(1) && \
	$(SLANG) $(SLANG_FLAGS) --top $(2) $(3) -f rtl/macros_sim.f -f $(1)

# leaf modules alone, at their defaults and at sizes that tile macros
COMMON_LINT := pfd_rst_sync pfd_rst_local pfd_rst_local:-GFANOUT=4 pfd_skid pfd_fifo pfd_ram_sp pfd_ram_tp pfd_watchdog \
	pfd_ram_sp:-GDEPTH=4096:-GWIDTH=40 pfd_ram_sp:-GDEPTH=256:-GWIDTH=300 \
	pfd_ram_tp:-GDEPTH=256:-GWIDTH=60

LINT_UNITS := $(patsubst rtl/%.f,%,$(wildcard $(patsubst %,rtl/%.f,$(UNITS))))

lint: lint-common $(addprefix lint-,$(LINT_UNITS)) lint-pfd

lint-common:
	@status=0; $(foreach c,$(COMMON_LINT),{ $(call lint_build,rtl/common.f,$(word 1,$(subst :, ,$(c))),$(wordlist 2,9,$(subst :, ,$(c)))); } || status=1;) exit $$status

# a unit's list that does not name the leaf modules itself gets them here
$(addprefix lint-,$(UNITS)): lint-%:
	@$(call lint_build,rtl/$*.f,pfd_$*,$(if $(shell grep -s 'rtl/common.f' rtl/$*.f),,-f rtl/common.f))

lint-pfd:
	@$(call lint_build,rtl/pfd.f,pfd_top)

# tests; with COVERAGE=1 the Verilator runs also write the coverage files that coverage-report reads
test:
	@$(if $(COVERAGE),rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR))
	@MAKE="$(MAKE)" TEST_JOBS=$(TEST_JOBS) ALL_TESTS="$(TESTS)" dv/run_tests.sh $(TESTS)

# line and branch coverage per unit and the test plan's cover points
COVERAGE_MIN ?= 90
COVERAGE_WAIVERS := dv/coverage_waivers.txt
COVER_PLAN := dv/test_plan.rst
COVER_CHECKER := dv/checkers/pfd_cover_points.sv

.PHONY: coverage-report

coverage:
	@test -n "$(strip $(COVERAGE_TESTS))" || { echo "coverage: no test supports coverage yet" >&2; exit 1; }
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@status=0; MAKE="$(MAKE)" TEST_JOBS=$(TEST_JOBS) COVERAGE=1 dv/run_tests.sh $(COVERAGE_TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# every test of COVERAGE_TESTS must have left its file; each check runs even if one before it failed
coverage-report:
	@missing=0; for t in $(COVERAGE_TESTS); do \
		test -s $(COVERAGE_DIR)/$$t.dat || { echo "coverage: $(COVERAGE_DIR)/$$t.dat is missing"; missing=1; }; \
	done; \
	status=$$missing; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.cov $(COVERAGE_DIR)/*.dat && \
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.cov && \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.cov > /dev/null || status=1; \
	python3 dv/coverage_summary.py $(COVERAGE_DIR)/merged.cov $(COVERAGE_WAIVERS) $(COVERAGE_MIN) \
		--detail $(COVERAGE_DIR)/uncovered.txt || status=1; \
	python3 dv/cover_points.py $(COVER_PLAN) $(COVER_CHECKER) $(COVERAGE_DIR)/merged.cov || status=1; \
	exit $$status

# synthesis
elab:
	@test -f $(ELAB_FILELIST) || { echo "elab: $(ELAB_FILELIST) is missing" >&2; exit 1; }
	@mkdir -p build/elab
	$(ELAB)

synth:
	@test -f $(SYNTH_FILELIST) || { echo "synth: $(SYNTH_FILELIST) is missing" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH) 2>&1 | tee $(SYNTH_DIR)/synth.log

mutants:
	@dv/mutants/run.sh --enabled

clean:
	rm -rf build
