TESTS += common-poppy common-verilator
COVERAGE_TESTS += common-verilator

.PHONY: test-common-poppy test-common-verilator

test-common-poppy:
	@$(call poppy_run,build/sim/common-poppy,dv/unit/common/tb.f,tb_common,1)

test-common-verilator:
	@$(call verilator_run,build/sim/common-verilator,dv/unit/common/tb.f,tb_common,1)
