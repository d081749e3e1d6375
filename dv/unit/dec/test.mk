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

# 16-QAM blocks, with a QPSK block for the change of tables
TESTS += dec-qam-sim dec-qam-verilator
COVERAGE_TESTS += dec-qam-verilator

.PHONY: test-dec-qam-sim test-dec-qam-verilator

dec_qam_vectors = mkdir -p $(1) && python3 dv/unit/dec/gen_qam.py --out $(1)/vectors > $(1)/vectors.log

test-dec-qam-sim:
	@$(call dec_qam_vectors,build/sim/dec-qam-sim) && \
	$(call sim_run,build/sim/dec-qam-sim,dv/unit/dec/tb_qam.f,tb_dec_qam,1,+vectors=build/sim/dec-qam-sim/vectors)

test-dec-qam-verilator:
	@$(call dec_qam_vectors,build/sim/dec-qam-verilator) && \
	$(call verilator_run,build/sim/dec-qam-verilator,dv/unit/dec/tb_qam.f,tb_dec_qam,1,,+vectors=build/sim/dec-qam-verilator/vectors)
