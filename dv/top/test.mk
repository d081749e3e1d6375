# top-level tests as NAME:CASE; each runs in both simulators as top-NAME-SIM
TOP_TESTS := eight-users:top_eight_users_cap1 \
	two-antennas:top_two_antennas_cap1 \
	back-to-back:top_back_to_back \
	third-block:top_three_blocks \
	invalid-between:top_invalid_between \
	unqueued-block:top_unqueued_block \
	wrapped-number:top_wrapped_number \
	reset-mid-traffic:top_back_to_back \
	recovery:top_recovery \
	early-termination:top_early_termination \
	early-termination-five:top_early_termination_five \
	zero-user:top_zero_user \
	zero-gain-user:top_zero_gain_user \
	sui5-two-antennas:top_sui5_two_antennas \
	target-five-iterations:top_eight_users_cap5 \
	target-eight-iterations:top_eight_users_cap8 \
	six-users:top_6users \
	real-time:top_real_time \
	idle-gap:top_idle_gap \
	status-cycles:top_status_cycles \
	queue-full-abort:top_queue_full_abort \
	queue-lap:top_queue_lap \
	perm-banks:top_perm_banks \
	reset-ports:top_reset_ports \
	reset-short-pulse:top_reset_ports \
	registers-irq:top_ctl_registers \
	parity:top_parity \
	qam-mixed:top_qam_mixed \
	qam-mixed-cap1:top_qam_mixed_cap1 \
	qam-one-early:top_qam_one_early \
	qam-all-early:top_qam_all_early \
	qam-cap1:top_qam_cap1 \
	qam-cap8:top_qam_cap8 \
	qam-back-to-back:top_qam_back_to_back \
	qam-zero-user:top_qam_zero_user \
	perm-rebuild:top_perm_rebuild \
	abort:top_ctl_abort \
	watchdog:top_ctl_watchdog \
	framing:top_framing \
	framing-run-ahead:top_framing \
	bad-check-ports:top_bad_check_ports \
	missing-back-to-back:top_missing_back_to_back \
	timeout:top_timeout \
	timeout-quiet:top_timeout_quiet \
	errors-on-time:top_errors_on_time \
	random-errors-1:top_random_errors_1 \
	random-errors-2:top_random_errors_2 \
	random-errors-3:top_random_errors_3 \
	random-errors-43:top_random_errors_43 \
	random-errors-59:top_random_errors_59 \
	flush-forward:top_flush \
	flush-decoder:top_flush \
	flush-inverse:top_flush \
	flush-gather:top_flush \
	flush-abort:top_flush_abort \
	flush-push:top_flush \
	flush-stuck-abort:top_flush \
	gather-abort:top_flush \
	builder-parity:top_builder_parity \
	abort-rebuild-wait:top_abort_rebuild_wait \
	flush-parity:top_flush_parity \
	flush-write:top_flush_write \
	flush-pivots:top_flush_pivots \
	chained-rebuilds:top_chained_rebuilds \
	expiry-retire:top_expiry_retire \
	abort-start-beats:top_abort_start_beats \
	perm-rebuild-wait:top_perm_rebuild_wait \
	perm-commit-interlock:top_perm_commit_interlock \
	perm-commit-damage:top_perm_commit_damage \
	invalid-run-abort:top_invalid_run_abort \
	irq-timing:top_irq_timing

# extra testbench arguments per test; the targets are the requirements' cycle counts
TOP_ARGS_unqueued-block := +unqueued_block
TOP_ARGS_wrapped-number := +register_checks
TOP_ARGS_reset-mid-traffic := +reset_after_bits=10
TOP_ARGS_recovery := +gap_percent=3 +max_cycles=1500000 +aligned_blocks
TOP_ARGS_target-five-iterations := +bits_target=45000
TOP_ARGS_target-eight-iterations := +status_target=70000
TOP_ARGS_real-time := +block_period=72500 +status_target=70000 +max_cycles=900000
TOP_ARGS_idle-gap := +push_after_record +block_period=60000
TOP_ARGS_status-cycles := +antennas_after_estimates
TOP_ARGS_queue-full-abort := +registers_with_blocks +hold_inputs +hold_status
TOP_ARGS_queue-lap := +registers_with_blocks +hold_inputs +hold_status
TOP_ARGS_perm-banks := +registers_with_blocks +max_cycles=2000000
TOP_ARGS_reset-ports := +ctl_test=reset
TOP_ARGS_reset-short-pulse := +ctl_test=reset-short-pulse
TOP_ARGS_registers-irq := +ctl_test=registers
TOP_ARGS_parity := +ctl_test=parity +max_cycles=2000000
TOP_ARGS_perm-rebuild := +ctl_test=perm-rebuild +max_cycles=2000000 +status_target=70000
TOP_ARGS_abort := +ctl_test=abort +max_cycles=3000000
TOP_ARGS_watchdog := +ctl_test=watchdog +max_cycles=1500000
TOP_ARGS_framing := +registers_with_blocks +aligned_blocks +max_cycles=2000000
TOP_ARGS_framing-run-ahead := +registers_with_blocks +max_cycles=2000000
TOP_ARGS_bad-check-ports := +aligned_blocks +max_cycles=1500000
TOP_ARGS_missing-back-to-back := +aligned_blocks +gap_percent=0 +max_cycles=1000000
TOP_ARGS_timeout := +aligned_blocks +max_cycles=1500000
TOP_ARGS_timeout-quiet := +aligned_blocks +max_cycles=1500000
TOP_ARGS_errors-on-time := +block_period=72500 +status_target=70000 +max_cycles=1500000
TOP_ARGS_random-errors-1 := +aligned_blocks +idle_limit=300000 +max_cycles=2500000
TOP_ARGS_random-errors-2 := +aligned_blocks +idle_limit=300000 +max_cycles=2500000
TOP_ARGS_random-errors-3 := +aligned_blocks +idle_limit=300000 +max_cycles=2500000
TOP_ARGS_random-errors-43 := +aligned_blocks +idle_limit=300000 +max_cycles=2500000
TOP_ARGS_random-errors-59 := +aligned_blocks +idle_limit=300000 +max_cycles=2500000
TOP_ARGS_flush-forward := +ctl_test=flush-forward +max_cycles=600000
TOP_ARGS_flush-decoder := +ctl_test=flush-decoder +max_cycles=600000
TOP_ARGS_flush-inverse := +ctl_test=flush-inverse +max_cycles=600000
TOP_ARGS_flush-gather := +ctl_test=flush-gather +max_cycles=600000
TOP_ARGS_flush-abort := +ctl_test=flush-abort +max_cycles=600000
TOP_ARGS_flush-push := +ctl_test=flush-push +max_cycles=600000
TOP_ARGS_flush-stuck-abort := +ctl_test=flush-stuck-abort +max_cycles=600000
TOP_ARGS_gather-abort := +ctl_test=gather-abort +max_cycles=600000
TOP_ARGS_builder-parity := +ctl_test=builder-parity +max_cycles=2000000
TOP_ARGS_abort-rebuild-wait := +ctl_test=abort-rebuild-wait +max_cycles=2000000
TOP_ARGS_flush-parity := +ctl_test=flush-parity +max_cycles=600000
TOP_ARGS_flush-write := +ctl_test=flush-write +max_cycles=600000
TOP_ARGS_flush-pivots := +ctl_test=flush-pivots +max_cycles=600000
TOP_ARGS_chained-rebuilds := +ctl_test=chained-rebuilds +max_cycles=2000000
TOP_ARGS_expiry-retire := +ctl_test=expiry-retire +max_cycles=1000000
TOP_ARGS_abort-start-beats := +ctl_test=abort-start-beats +max_cycles=1500000
TOP_ARGS_perm-rebuild-wait := +ctl_test=perm-rebuild-wait +max_cycles=3000000 +status_target=70000
TOP_ARGS_perm-commit-interlock := +ctl_test=perm-commit-interlock +max_cycles=3000000
TOP_ARGS_perm-commit-damage := +ctl_test=perm-commit-damage +max_cycles=3000000
TOP_ARGS_invalid-run-abort := +ctl_test=invalid-run-abort
TOP_ARGS_irq-timing := +ctl_test=irq-timing

TOP_NAMES := $(foreach t,$(TOP_TESTS),$(word 1,$(subst :, ,$(t))))
TESTS += $(foreach n,$(TOP_NAMES),top-$(n)-sim top-$(n)-verilator)
COVERAGE_TESTS += $(foreach n,$(TOP_NAMES),top-$(n)-verilator)

TOP_SEED ?= 1
TOP_VECTORS := build/dv_top/vec
TOP_VERILATOR_DIR := build/dv_top/verilator
TOP_VERILATOR_OBJ := $(TOP_VERILATOR_DIR)/obj$(if $(COVERAGE),_cov)

# $(call top_vectors,CASE): vectors of the bit-true model, made again when the case or the model changes;
# the lock keeps the two simulators' runs of one case from writing the folder at once
top_vectors = mkdir -p $(TOP_VECTORS) && flock $(TOP_VECTORS)/$(1).lock sh -c '\
	if [ -f $(TOP_VECTORS)/$(1)/done ] && [ -z "$$(find dv/tests/cases/$(1).json dv/model -name "*.json" -newer $(TOP_VECTORS)/$(1)/done -o -name "*.py" -newer $(TOP_VECTORS)/$(1)/done)" ]; then exit 0; fi; \
	rm -rf $(TOP_VECTORS)/$(1) && \
	python3 dv/model/gen_vectors.py top --case dv/tests/cases/$(1).json --out $(TOP_VECTORS)/$(1) > $(TOP_VECTORS)/$(1).log && \
	touch $(TOP_VECTORS)/$(1)/done'

# one model of the testbench serves every top-level test in the second simulator
top_verilator_build = mkdir -p $(TOP_VERILATOR_DIR) && flock $(TOP_VERILATOR_DIR)/build.lock sh -c '\
	if [ -x $(TOP_VERILATOR_OBJ)/Vtb_top ] && [ -z "$$(find rtl dv/top dv/checkers -type f -newer $(TOP_VERILATOR_OBJ)/Vtb_top)" ]; then exit 0; fi; \
	$(SIM_VERILATOR) $(VERILATOR_COVERAGE_BUILD) -j $(VERILATOR_JOBS) +1364-2005ext+v --top-module tb_top \
		-Mdir $(TOP_VERILATOR_OBJ) -f dv/top/tb.f > $(TOP_VERILATOR_DIR)/build$(if $(COVERAGE),_cov).log 2>&1 || \
		{ cat $(TOP_VERILATOR_DIR)/build$(if $(COVERAGE),_cov).log; exit 1; }'

.PHONY: top-verilator-build

top-verilator-build:
	@$(call top_verilator_build)

define top_test
.PHONY: test-top-$(1)-sim test-top-$(1)-verilator

test-top-$(1)-sim:
	@$$(call top_vectors,$(2))
	@$$(call sim_run,build/sim/top-$(1)-sim,dv/top/tb.f,tb_top,$(TOP_SEED),+vectors=$(TOP_VECTORS)/$(2) $(TOP_ARGS_$(1)))

test-top-$(1)-verilator:
	@$$(call top_vectors,$(2))
	@$$(call top_verilator_build)
	@set -o pipefail; mkdir -p build/sim/top-$(1)-verilator $(if $(COVERAGE),$(COVERAGE_DIR)) && \
		$(TOP_VERILATOR_OBJ)/Vtb_top +verilator+rand+reset+0 +verilator+seed+$(TOP_SEED) \
		+seed=$(TOP_SEED) +vectors=$(TOP_VECTORS)/$(2) $(TOP_ARGS_$(1)) \
		$$(call VERILATOR_COVERAGE_RUN,build/sim/top-$(1)-verilator) 2>&1 | tee build/sim/top-$(1)-verilator/sim.log && \
		$$(call sim_check,build/sim/top-$(1)-verilator)
endef

$(foreach t,$(TOP_TESTS),$(eval $(call top_test,$(word 1,$(subst :, ,$(t))),$(word 2,$(subst :, ,$(t))))))
