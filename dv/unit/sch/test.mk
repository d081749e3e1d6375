TESTS += sch-spectra-sim

.PHONY: test-sch-spectra-sim

# The testbench switches off the checker of the forward engine's contract by scope, which Verilator
# applies to every assertion, so it runs in the first simulator only.
test-sch-spectra-sim:
	@$(call sim_run,build/sim/sch-spectra-sim,dv/unit/sch/tb.f,tb_sch_spectra,1)
