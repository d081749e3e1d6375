# simulator, elaboration and synthesis commands
# included by the Makefile, which runs from the repository root

POPPY ?= poppy
VERILATOR ?= verilator
GATESYN ?= gatesyn

NPROC := $(shell nproc 2>/dev/null || echo 2)
VERILATOR_JOBS ?= 4

# simulation
SIM_TEAM := $(POPPY) sim --timescale 1ns/1ps
VERILATOR_BUILD_RULES := $(CURDIR)/tools/verilator_build.mk
SIM_VERILATOR := $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique -Wno-fatal \
	-MAKEFLAGS "-f $(VERILATOR_BUILD_RULES)"

COVERAGE_DIR ?= build/coverage
VERILATOR_COVERAGE := $(VERILATOR)_coverage
# the waived constant tables are left out of the coverage build, where each arm of their case
# statements would get a counter and g++ would spend many minutes on the result
VERILATOR_COVERAGE_BUILD := $(if $(COVERAGE),--coverage-line --coverage-user dv/coverage_off.vlt)
VERILATOR_COVERAGE_RUN = $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE_DIR)/$(notdir $(1)).dat)

# a run passes when the simulator exits 0 and the testbench printed its pass line
sim_check = grep -q '^TEST PASSED' $(1)/sim.log || { echo "$(1): no TEST PASSED line"; exit 1; }

# $(call sim_run,BUILD_DIR,FILELIST,TOP,SEED[,EXTRA_ARGS])
sim_run = set -o pipefail; mkdir -p $(1) && \
	$(SIM_TEAM) -f $(2) --top $(3) --seed $(4) +seed=$(4) $(5) 2>&1 | tee $(1)/sim.log && \
	$(call sim_check,$(1))

# gate-level simulation: four states from unknown values, the kit's cell models without their timing
GATE_THREADS ?= 2
SIM_GATE := $(POPPY) sim --timescale 1ns/1ps -nospecify --threads $(GATE_THREADS)

# $(call gate_run,BUILD_DIR,FILELIST,TOP,SEED[,EXTRA_ARGS]); GATE_CELL_MODELS comes from syn/libs.mk
gate_run = set -o pipefail; mkdir -p $(1) && \
	$(SIM_GATE) -f $(2) $(GATE_CELL_MODELS) --top $(3) --seed $(4) +seed=$(4) $(5) 2>&1 | tee $(1)/sim.log && \
	$(call sim_check,$(1))

# $(call verilator_run,BUILD_DIR,FILELIST,TOP,SEED[,EXTRA_BUILD_ARGS[,EXTRA_RUN_ARGS]])
# the build log is shown whole on a failure, and its warnings otherwise
verilator_run = set -o pipefail; mkdir -p $(1) $(if $(COVERAGE),$(COVERAGE_DIR)) && \
	{ $(SIM_VERILATOR) $(VERILATOR_COVERAGE_BUILD) -j $(VERILATOR_JOBS) --top-module $(3) \
		-Mdir $(1)/obj$(if $(COVERAGE),_cov) -f $(2) $(5) > $(1)/build.log 2>&1 || \
		{ cat $(1)/build.log; exit 1; }; } && \
	{ grep '^%Warning' $(1)/build.log || true; } && \
	$(1)/obj$(if $(COVERAGE),_cov)/V$(3) +verilator+rand+reset+0 +verilator+seed+$(4) +seed=$(4) \
		$(call VERILATOR_COVERAGE_RUN,$(1)) $(6) 2>&1 | tee $(1)/sim.log && \
	$(call sim_check,$(1))

# elaboration checks
ELAB_FILELIST ?= rtl/pfd.f
ELAB_TOP ?= pfd_top
MACRO_MODELS := $(shell grep -v '^\s*\(\#\|//\|$$\)' rtl/macros_sim.f 2>/dev/null)
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
ELAB = $(GATESYN) lint --top $(ELAB_TOP) --rules chip --no-latches \
	$(foreach f,$(MACRO_MODELS),--ours $(f)) $(foreach m,$(MACRO_NAMES),--blackbox $(m)) \
	--lists build/elab/ -f $(ELAB_FILELIST)

# synthesis
SYNTH_TOP ?= pfd_top
SYNTH_FILELIST ?= rtl/pfd.f
SYNTH_DIR ?= build/synth
SYNTH_SDC ?= syn/$(SYNTH_TOP).sdc
SYNTH_STAGES ?=
SYNTH_BLACKBOXES ?=
SYNTH = SYNTH_STAGES=$(SYNTH_STAGES) SYNTH_BLACKBOXES="$(SYNTH_BLACKBOXES)" $(GATESYN) tools/synth.tcl $(SYNTH_TOP) $(SYNTH_FILELIST) $(SYNTH_SDC) $(SYNTH_DIR) \
	$(NPROC) "$(SYN_DONT_USE)" "$(SYN_TIE_CELLS)" $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# every tool the CI targets call must be on PATH
CHECKED_TOOLS := $(VERILATOR) $(VERILATOR_COVERAGE) slang $(POPPY) $(GATESYN)

.PHONY: check-tools
check-tools:
	@for tool in $(CHECKED_TOOLS); do \
		command -v $$tool >/dev/null 2>&1 || { echo "check-tools: $$tool is not installed" >&2; exit 1; }; \
	done

# equivalence of module EQUIV_TOP in the tree EQUIV_CANDIDATE with the same module in EQUIV_GOLDEN
# (this tree by default), from reset on; the last line says proved, differs or undecided
EQUIV_GOLDEN ?= .
EQUIV_WALL ?= 1800

.PHONY: equiv
equiv:
	@test -n "$(EQUIV_TOP)" && test -n "$(EQUIV_CANDIDATE)" && test -n "$(EQUIV_DIR)" || \
		{ echo "undecided: equiv needs EQUIV_TOP, EQUIV_CANDIDATE and EQUIV_DIR"; exit 2; }
	@EQUIV_WALL=$(EQUIV_WALL) tools/equiv.sh $(EQUIV_GOLDEN) $(EQUIV_CANDIDATE) $(EQUIV_TOP) $(EQUIV_DIR)
