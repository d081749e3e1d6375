TESTS += slv-poppy slv-verilator
COVERAGE_TESTS += slv-verilator

.PHONY: test-slv-poppy test-slv-verilator

# vectors of the bit-true model: the shared solver cases and the unit's own
slv_vectors = mkdir -p $(1) && \
	python3 dv/model/gen_vectors.py solver --out $(1)/vectors > $(1)/vectors.log && \
	python3 dv/model/gen_vectors.py solver --case dv/tests/cases/solver_slv.json \
		--out $(1)/vectors_extra >> $(1)/vectors.log

slv_plusargs = +vectors=$(1)/vectors +vectors_extra=$(1)/vectors_extra

test-slv-poppy:
	@$(call slv_vectors,build/sim/slv-poppy) && \
	$(call poppy_run,build/sim/slv-poppy,dv/unit/slv/tb.f,tb_slv,1,$(call slv_plusargs,build/sim/slv-poppy))

test-slv-verilator:
	@$(call slv_vectors,build/sim/slv-verilator) && \
	$(call verilator_run,build/sim/slv-verilator,dv/unit/slv/tb.f,tb_slv,1,,$(call slv_plusargs,build/sim/slv-verilator))
