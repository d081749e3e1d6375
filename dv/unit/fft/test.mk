TESTS += fft-poppy fft-verilator
COVERAGE_TESTS += fft-verilator

.PHONY: test-fft-poppy test-fft-verilator

# $(call fft_vectors,BUILD_DIR): transform vectors of the bit-true model for one run
fft_vectors = mkdir -p $(1) && python3 dv/model/gen_vectors.py fft --out $(1)/vectors > $(1)/vectors.log && \
	python3 dv/unit/fft/extra_cases.py --out $(1)/vectors

test-fft-poppy:
	@$(call fft_vectors,build/sim/fft-poppy)
	@$(call poppy_run,build/sim/fft-poppy,dv/unit/fft/tb.f,tb_fft,1,+vectors=build/sim/fft-poppy/vectors)

test-fft-verilator:
	@$(call fft_vectors,build/sim/fft-verilator)
	@$(call verilator_run,build/sim/fft-verilator,dv/unit/fft/tb.f,tb_fft,1,,+vectors=build/sim/fft-verilator/vectors)
