TESTS += map-sim map-verilator
COVERAGE_TESTS += map-verilator

.PHONY: test-map-sim test-map-verilator

# vectors of the bit-true model's metric and soft-value functions, on a fixed seed
map_vectors = mkdir -p $(1) && python3 dv/unit/map/gen_cases.py --out $(1)/vectors > $(1)/vectors.log

test-map-sim:
	@$(call map_vectors,build/sim/map-sim) && \
	$(call sim_run,build/sim/map-sim,dv/unit/map/tb.f,tb_map,1,+vectors=build/sim/map-sim/vectors)

test-map-verilator:
	@$(call map_vectors,build/sim/map-verilator) && \
	$(call verilator_run,build/sim/map-verilator,dv/unit/map/tb.f,tb_map,1,,+vectors=build/sim/map-verilator/vectors)
