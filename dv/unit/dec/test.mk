TESTS += dec-sim dec-verilator
COVERAGE_TESTS += dec-verilator

.PHONY: test-dec-sim test-dec-verilator

# vectors of the bit-true model: the decoder cases and the tables with parallel transitions
dec_vectors = mkdir -p $(1) && \
	python3 dv/model/gen_vectors.py decoder --out $(1)/vectors > $(1)/vectors.log && \
	python3 dv/unit/dec/gen_tables.py --out $(1)/tables >> $(1)/vectors.log
dec_args = +vectors=$(1)/vectors +tables=$(1)/tables

test-dec-sim:
	@$(call dec_vectors,build/sim/dec-sim) && \
	$(call sim_run,build/sim/dec-sim,dv/unit/dec/tb.f,tb_dec,1,$(call dec_args,build/sim/dec-sim))

test-dec-verilator:
	@$(call dec_vectors,build/sim/dec-verilator) && \
	$(call verilator_run,build/sim/dec-verilator,dv/unit/dec/tb.f,tb_dec,1,,$(call dec_args,build/sim/dec-verilator))
