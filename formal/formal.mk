# formal proofs, included by the Makefile, which runs from the repository root
# Every task of every formal/*.sby runs as formal-PROOF-TASK. make formal runs them all and fails
# unless each one passes, so a failed, undecided or timed-out task fails the target.

SBY ?= sby
FORMAL_DIR ?= build/formal
FORMAL_TIMEOUT ?= 600

FORMAL_SBY := $(sort $(wildcard formal/*.sby))
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$$/d;p;}' $(1))
FORMAL_RUNS := $(foreach f,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(f)))-,$(call formal_tasks,$(f))))

.PHONY: formal formal-tools $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@pass=0; fail=0; \
	for run in $(FORMAL_RUNS); do \
		read -r status seconds < $(FORMAL_DIR)/$$run.result; \
		printf '%-28s %-8s %5s s\n' "$$run" "$$status" "$$seconds"; \
		if [ "$$status" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

formal-tools:
	@for tool in $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do \
		command -v $$tool >/dev/null 2>&1 || { echo "formal: $$tool is not installed" >&2; exit 1; }; \
	done

# the result file holds the status that sby gave (PASS, FAIL, UNKNOWN, ERROR or TIMEOUT) and the
# run time in seconds
$(addprefix formal-,$(FORMAL_RUNS)): formal-%: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); start=$$(date +%s); \
	if TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f formal/$$proof.sby -d $(FORMAL_DIR)/$* $$task \
		> $(FORMAL_DIR)/$*.log 2>&1; then \
		status=PASS; \
	else \
		status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$*.log | tail -n 1); \
		status=$${status:-TIMEOUT}; \
		test "$$status" != PASS || status=ERROR; \
	fi; \
	echo "$$status $$(($$(date +%s) - start))" > $(FORMAL_DIR)/$*.result; \
	echo "formal $*: $$status"
