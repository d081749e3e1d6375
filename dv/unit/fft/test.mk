TESTS += fft-sim fft-verilator
COVERAGE_TESTS += fft-verilator

.PHONY: test-fft-sim test-fft-verilator

# $(call fft_vectors,BUILD_DIR): transform vectors of the bit-true model for one run
fft_vectors = mkdir -p $(1) && python3 dv/model/gen_vectors.py fft --out $(1)/vectors > $(1)/vectors.log && \
	python3 dv/unit/fft/extra_cases.py --out $(1)/vectors

test-fft-sim:
	@$(call fft_vectors,build/sim/fft-sim)
	@$(call sim_run,build/sim/fft-sim,dv/unit/fft/tb.f,tb_fft,1,+vectors=build/sim/fft-sim/vectors)

test-fft-verilator:
	@$(call fft_vectors,build/sim/fft-verilator)
	@$(call verilator_run,build/sim/fft-verilator,dv/unit/fft/tb.f,tb_fft,1,,+vectors=build/sim/fft-verilator/vectors)
