TESTS += common-sim common-verilator
COVERAGE_TESTS += common-verilator

.PHONY: test-common-sim test-common-verilator

test-common-sim:
	@$(call sim_run,build/sim/common-sim,dv/unit/common/tb.f,tb_common,1)

test-common-verilator:
	@$(call verilator_run,build/sim/common-verilator,dv/unit/common/tb.f,tb_common,1)
