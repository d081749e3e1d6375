TESTS += slv-sim slv-verilator
COVERAGE_TESTS += slv-verilator

.PHONY: test-slv-sim test-slv-verilator

# vectors of the bit-true model: the shared solver cases and the unit's own
slv_vectors = mkdir -p $(1) && \
	python3 dv/model/gen_vectors.py solver --out $(1)/vectors > $(1)/vectors.log && \
	python3 dv/model/gen_vectors.py solver --case dv/tests/cases/solver_slv.json \
		--out $(1)/vectors_extra >> $(1)/vectors.log

slv_plusargs = +vectors=$(1)/vectors +vectors_extra=$(1)/vectors_extra

test-slv-sim:
	@$(call slv_vectors,build/sim/slv-sim) && \
	$(call sim_run,build/sim/slv-sim,dv/unit/slv/tb.f,tb_slv,1,$(call slv_plusargs,build/sim/slv-sim))

test-slv-verilator:
	@$(call slv_vectors,build/sim/slv-verilator) && \
	$(call verilator_run,build/sim/slv-verilator,dv/unit/slv/tb.f,tb_slv,1,,$(call slv_plusargs,build/sim/slv-verilator))
