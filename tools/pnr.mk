# layout of each unit: synthesis of the unit, then the router under the stock OpenROAD-flow-scripts
# included by the Makefile, which runs from the repository root

LAYPNR ?= laypnr
PNR_UNITS ?= ctl map ilv sch ic fft slv dec
PNR_DIR ?= build/pnr
NUM_CORES ?= $(NPROC)

.PHONY: pnr $(addprefix pnr-,$(UNITS)) $(addprefix pnr-layout-,$(UNITS)) $(addprefix pnr-equiv-,$(UNITS))

# units one after the other, so each run has every core, then one report and the proofs
pnr:
	@status=0; \
	for unit in $(filter-out $(PNR_UNITS),$(UNITS)); do echo "pnr: $$unit is not in PNR_UNITS"; status=1; done; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-layout-$$unit || status=1; done; \
	syn/pnr_report.sh $(PNR_DIR) $(PNR_UNITS) || status=1; \
	for unit in $(PNR_UNITS); do tools/pnr_equiv.sh $(PNR_DIR) $$unit || status=1; done; exit $$status

# one unit with its report and proof
$(addprefix pnr-,$(UNITS)): pnr-%: pnr-layout-%
	@syn/pnr_report.sh $(PNR_DIR) $*
	@tools/pnr_equiv.sh $(PNR_DIR) $*

# the flow's library and LEF lists go to pnr_libs.txt for the report's timing at each corner
$(addprefix pnr-layout-,$(UNITS)): pnr-layout-%:
	@test -f rtl/$*.f || { echo "pnr: rtl/$*.f is missing" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	$(MAKE) --no-print-directory synth SYNTH_TOP=pfd_$* SYNTH_FILELIST=rtl/$*.f SYNTH_SDC=syn/unit.sdc \
		SYNTH_DIR=$(PNR_DIR)/$*/synth SYNTH_STAGES=$(PNR_DIR)/$*/synth/stages NPROC=$(NUM_CORES)
	cd $(PNR_DIR)/$* && \
	macros="$$({ grep -o '\bfake[a-z0-9]*_[0-9]*x[0-9]*\b' synth/pfd_$*.v || true; } | sort -u | tr '\n' ' ')" && \
	flow="$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_TOP=pfd_$* \
		PNR_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/synth/pfd_$*.v PNR_SDC=$(CURDIR)/syn/unit.sdc" && \
	{ $$flow PNR_MACROS="$$macros" OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(NUM_CORES) \
		> flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }; } && \
	wc_libs=$$($$flow -s PNR_MACROS="$$macros" print-WC_LIB_FILES | sed 's/^[A-Z_]*: *//') && \
	bc_libs=$$($$flow -s PNR_MACROS="$$macros" print-BC_LIB_FILES | sed 's/^[A-Z_]*: *//') && \
	lefs=$$($$flow -s PNR_MACROS="$$macros" print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | \
		sed 's/^[A-Z_]*: *//' | tr '\n' ' ') && \
	printf 'WC %s\nBC %s\nLEFS %s\n' "$$wc_libs" "$$bc_libs" "$$lefs" > pnr_libs.txt

# the routed netlist against the unit's RTL, by eqcheck
$(addprefix pnr-equiv-,$(UNITS)): pnr-equiv-%:
	@tools/pnr_equiv.sh $(PNR_DIR) $*

# the assembled block at both corners: glue synthesized with the units as black boxes, routed units
# with their parasitics, and the ports alone of a unit that has not been laid out
ASSEMBLED_DIR := $(PNR_DIR)/assembled
ASSEMBLED_INSTANCES := ctl fft slv ic map ilv dec sch
ASSEMBLED_INSERTION ?= 500
ASSEMBLED_CORNERS ?= WC BC
pnr_result = $(PNR_DIR)/$(1)/results/asap7/pfd_$(1)/base/6_final.$(2)

.PHONY: pnr-assembled
pnr-assembled:
	@mkdir -p $(ASSEMBLED_DIR)
	$(MAKE) --no-print-directory synth SYNTH_TOP=pfd_top SYNTH_SDC=syn/pfd_top.sdc SYNTH_DIR=$(ASSEMBLED_DIR)/glue \
		SYNTH_BLACKBOXES="$(addprefix pfd_,$(ASSEMBLED_INSTANCES))" NPROC=$(NUM_CORES)
	@for unit in $(ASSEMBLED_INSTANCES); do \
		if [ ! -f $(call pnr_result,$$unit,spef) ] && [ ! -f $(PNR_DIR)/$$unit/synth/pfd_$$unit.v ]; then \
			$(MAKE) --no-print-directory synth SYNTH_TOP=pfd_$$unit SYNTH_FILELIST=rtl/$$unit.f \
				SYNTH_SDC=syn/unit.sdc SYNTH_DIR=$(PNR_DIR)/$$unit/synth NPROC=$(NUM_CORES) || exit 1; \
		fi; \
	done
	@routed=""; boxes=""; \
	for unit in $(ASSEMBLED_INSTANCES); do \
		if [ -f $(call pnr_result,$$unit,spef) ] && [ -f $(call pnr_result,$$unit,v) ]; then \
			routed="$$routed u_$$unit $(CURDIR)/$(call pnr_result,$$unit,v) $(CURDIR)/$(call pnr_result,$$unit,spef)"; \
		else \
			awk '/^  wire /{ exit } { print } END { print "endmodule" }' $(PNR_DIR)/$$unit/synth/pfd_$$unit.v \
				> $(ASSEMBLED_DIR)/pfd_$$unit.ports.v; \
			boxes="$$boxes u_$$unit $(CURDIR)/$(ASSEMBLED_DIR)/pfd_$$unit.ports.v"; \
		fi; \
	done; \
	status=0; \
	for corner in $(ASSEMBLED_CORNERS); do \
		libs=$$(PNR_MACROS="$(MACRO_NAMES)" $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
			PNR_TOP=pfd_top PNR_NETLIST=none PNR_SDC=none print-$${corner}_LIB_FILES | sed 's/^[A-Z_]*: *//'); \
		echo "assembled block at $$corner: laid out:$$(echo $$routed | tr ' ' '\n' | grep '^u_' | tr '\n' ' ')"; \
		ASSEMBLED_LIBS="$$libs" ASSEMBLED_GLUE=$(ASSEMBLED_DIR)/glue/pfd_top.v ASSEMBLED_ROUTED="$$routed" \
		ASSEMBLED_BOXES="$$boxes" ASSEMBLED_SDC=syn/pfd_top.sdc ASSEMBLED_INSERTION=$(ASSEMBLED_INSERTION) \
			timeout 3600 sta -no_init -exit syn/assembled.tcl > $(ASSEMBLED_DIR)/$$corner.log 2>&1 || status=1; \
		grep -E '^check |^Error' $(ASSEMBLED_DIR)/$$corner.log | sed "s/^/$$corner /" || status=1; \
		grep -q '^check hold_wns' $(ASSEMBLED_DIR)/$$corner.log || status=1; \
		grep -E '^check (setup|hold)_violations [1-9]' $(ASSEMBLED_DIR)/$$corner.log > /dev/null && status=1; \
	done; exit $$status
