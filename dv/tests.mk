HG_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export HG_ROOT

TEST_BUILD ?= $(HG_ROOT)/build/test
TEST_BIN := $(TEST_BUILD)/obj/Vhg_tb_top
TEST_JOBS ?= $(shell nproc)
TEST_SEED ?= 1
TEST_RAND_RESET ?= 2
TEST_FILELIST ?= $(HG_ROOT)/rtl/hg_top.f

TESTS := forwarding registers buffer_exhaustion throughput_random throughput_mix host_min_size \
	reset_core reset_tx reset_rx ecc_multicast table_full stream_update rc_policing be_rate timestamps \
	line_rate_64 line_rate_69 multicast_all class_order stream_rewrite queue_ecc queue_ecc_multicast queue_ecc_double_fault mac_errors tx_underrun \
	host_tkeep reset_tx_last_beat sync_target sync_faulty sync_coldstart sync_integrating_loss sync_checks sync_residence \
	tt_accuracy tt_guard tt_gap_drop tt_late_full_empty tt_window_wrap tt_empty_gap \
	reconfig_target reconfig_corners reconfig_refusals reconfig_races reconfig_jumbo_commit schedule_start step_guard sync_late_launch sync_settings \
	cycle_timing sync_reconfig cycle_one_second tt_window_edges sync_eight_masters sync_lost_step time_increment \
	sync_negative_step \
	arrival_rx_reset reset_tx_first_cycle servo_step_schedule reset_first_access \
	high_words counter_carry sync_mark_below_delay sync_step_collections \
	sync_step_back_delay sync_step_below_zero tt_time_wrap \
	register_access admission_limits policing_edges mac_start_in_frame \
	irq_ecc_logs counter_snapshot tt_multicast_slot class_wait_drr be_bucket_rules \
	policing_wrap_short_cut table_status_cycles rx_dropped_init \
	ecc_link_b_multicast schedule_start_short_cycle host_arrival_stamps \
	tt_admission_after_set time_set_burst cycle_len_burst tt_admission_set_burst \
	tt_admission_set_burst_host tt_admission_inside_burst tt_admission_inside_long_burst \
	bank_after_set walker_far_set walker_far_sets set_chain_tt_frame set_chain_tt_frame_fast \
	length_chain_tt_frame set_chain_commit length_chain_commit recv_chain_min_gap \
	recv_chain_cycle_len recv_chain_end sync_frames_chain sync_frames_chain_mix \
	runt_chain_probe runt_chain_sets runt_chain_long lower_chain_stopped \
	lower_chain_stopped_buffer sync_launch_backlog

# about 17 and 8 CPU minutes, so they run by make test-long and not by make test
LONG_TESTS := throughput_random_long throughput_mix_long

# tests of a few CPU minutes each, started first when tests run side by side
SLOW_TESTS := sync_target sync_faulty sync_coldstart sync_integrating_loss tt_accuracy tt_guard reconfig_target sync_eight_masters sync_negative_step tt_multicast_slot

# protocols that tshark must find in a test's egress captures
forwarding_PROTOCOLS := eth vlan ieee8021ad ip ipv6 arp udp tcp icmp

# copies of one multicast frame are discarded in two queues, so the buffer
# checker accepts the specification's limits on the double count
queue_ecc_double_fault_ARGS := +DOUBLE_COUNT

# the core clock runs 80 ppm slow while the links drift around it
timestamps_ARGS := +CORE_PPM=80

# the switch's core clock is offset against the sync masters' reference
sync_target_ARGS := +CORE_PPM=95 +BUDGET=5000000
sync_faulty_ARGS := +CORE_PPM=-70
sync_coldstart_ARGS := +CORE_PPM=40
sync_integrating_loss_ARGS := +CORE_PPM=-55
sync_checks_ARGS := +CORE_PPM=-60
sync_residence_ARGS := +CORE_PPM=-100
sync_eight_masters_ARGS := +CORE_PPM=-50
sync_lost_step_ARGS := +CORE_PPM=30
sync_negative_step_ARGS := +CORE_PPM=30
sync_step_collections_ARGS := +CORE_PPM=-45
sync_step_back_delay_ARGS := +CORE_PPM=35
sync_step_below_zero_ARGS := +CORE_PPM=-25

# the servo corrects a core clock 90 ppm fast while the schedule runs
sync_reconfig_ARGS := +CORE_PPM=-90

# 110 integration cycles of 50 us take about 6.5 CPU minutes
sync_target_TIMEOUT := 1800

# one millisecond of full load per permutation, seven and three permutations
throughput_random_long_ARGS := +BUDGET=20000000
throughput_mix_long_ARGS := +BUDGET=10000000
throughput_random_long_TIMEOUT := 14400
throughput_mix_long_TIMEOUT := 7200

# TT starts are measured with the core clock 100 ppm slower than the transmit clock
tt_accuracy_ARGS := +CORE_PPM=100

TB_SOURCES := $(HG_ROOT)/dv/tb/hg_tb_pkg.sv $(HG_ROOT)/dv/tb/hg_xgmii_if.sv $(HG_ROOT)/dv/tb/hg_axil_if.sv \
	$(HG_ROOT)/dv/tb/hg_axis_if.sv $(HG_ROOT)/dv/tb/hg_tb_ctrl_if.sv $(HG_ROOT)/dv/tb/hg_tb_top.sv \
	$(HG_ROOT)/dv/tb/hg_tb_guard_check.sv $(HG_ROOT)/dv/tb/hg_tb_slot_check.sv \
	$(HG_ROOT)/dv/tb/hg_tb_buffer_check.sv $(HG_ROOT)/dv/tb/hg_tb_epoch_check.sv $(HG_ROOT)/dv/tb/hg_tb_cuckoo_check.sv \
	$(HG_ROOT)/dv/tb/hg_tb_backdoor.sv
TB_DEPENDS := $(TB_SOURCES) $(wildcard $(HG_ROOT)/dv/tb/*.svh) $(wildcard $(HG_ROOT)/rtl/*/*.sv) \
	$(wildcard $(HG_ROOT)/rtl/*/*.svh) $(HG_ROOT)/rtl/hg_top.f
CASE_SCRIPTS := $(wildcard $(HG_ROOT)/dv/tests/cases/*.py)
CASE_PCAPS := $(patsubst $(HG_ROOT)/dv/tests/cases/%.py,$(TEST_BUILD)/cases/%.pcap,$(CASE_SCRIPTS))

# hooks for the coverage build: Verilator flags and sources added after the
# testbench, run arguments (expanded per test, so $* names the test) and a
# longer run limit
TEST_BUILD_FLAGS ?=
TEST_RUN_FLAGS ?=
TEST_TIMEOUT ?= 600
TB_DEPENDS += $(filter %.sv %.v %.vlt,$(TEST_BUILD_FLAGS))

# random initial state needs unique x values at compile time
#
# Verilator joins the split C++ into output groups only when there are
# more than about five files of a kind per group. The plain build has 80
# slow files, so it is joined at 12 groups and not at 16. Each compile loads
# the 120 MB precompiled header, and joining cuts the CPU time of the build
# by nearly half.
VERILATOR_TB_FLAGS := --main --exe --timing --assert -O2 --timescale 1ps/1fs --x-assign unique --x-initial unique \
	--output-split 12000 --output-split-cfuncs 3000 --output-groups 12 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	--top-module hg_tb_top -j $(TEST_JOBS)

# -O2 in place of Verilator's -Os on the model's fast path runs the tests
# 7 to 9% faster and costs 13 to 19% more compile time
TEST_OPT_FAST ?= -O2

.PHONY: test test-top test-long test-build test-cases $(addprefix test-,$(TESTS) $(LONG_TESTS))

# the C++ is compiled by a child make, which takes its jobs from the
# jobserver of a parallel make or runs TEST_JOBS of them
TEST_MAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(TEST_JOBS))

# Verilator reads the sources by paths relative to the tree, so the C++ it
# writes is the same in every copy of the tree. ccache still caches little
# beyond the runtime library, because it hands every compile that includes the
# precompiled header straight to the compiler.
$(TEST_BIN): $(TB_DEPENDS)
	@mkdir -p $(TEST_BUILD)
	cd $(HG_ROOT) && HG_ROOT=. verilator $(VERILATOR_TB_FLAGS) -Mdir $(TEST_BUILD)/obj \
		-f $(patsubst $(HG_ROOT)/%,%,$(TEST_FILELIST)) -Idv/tb $(patsubst $(HG_ROOT)/%,%,$(TB_SOURCES) $(TEST_BUILD_FLAGS)) \
		> $(TEST_BUILD)/build.log 2>&1 || (tail -40 $(TEST_BUILD)/build.log; exit 1)
	$(MAKE) --no-print-directory $(TEST_MAKE_JOBS) -C $(TEST_BUILD)/obj -f Vhg_tb_top.mk OPT_FAST=$(TEST_OPT_FAST) \
		>> $(TEST_BUILD)/build.log 2>&1 || (tail -40 $(TEST_BUILD)/build.log; exit 1)

$(TEST_BUILD)/cases/%.pcap: $(HG_ROOT)/dv/tests/cases/%.py
	@mkdir -p $(TEST_BUILD)/cases
	python3 $< $@

test-build: $(TEST_BIN)
test-cases: $(CASE_PCAPS)

# one test: simulate, decode the captures, leave the verdict in <name>.result
$(TEST_BUILD)/%.result: $(TEST_BIN) $(CASE_PCAPS) FORCE
	@rm -rf $(TEST_BUILD)/capture/$* && mkdir -p $(TEST_BUILD)/capture/$*
	@cd $(TEST_BUILD) && timeout $(or $($*_TIMEOUT),$(TEST_TIMEOUT)) $(TEST_BIN) +TEST=$* +CASES=$(TEST_BUILD)/cases +CAPTURE=$(TEST_BUILD)/capture/$* \
		+verilator+rand+reset+$(TEST_RAND_RESET) +verilator+seed+$(TEST_SEED) $($*_ARGS) $(TEST_RUN_FLAGS) > $*.log 2>&1; echo "exit $$?" >> $*.log
	@if grep -q "^TEST $* PASS" $(TEST_BUILD)/$*.log && grep -q "^exit 0$$" $(TEST_BUILD)/$*.log \
		&& python3 $(HG_ROOT)/dv/tests/check_capture.py $(TEST_BUILD)/$*.log $($*_PROTOCOLS) >> $(TEST_BUILD)/$*.log; \
	then echo PASS > $@; else echo FAIL > $@; fi
	@grep -E "^(RESULTS|TEST) " $(TEST_BUILD)/$*.log \
		|| echo "TEST $* FAIL: $$(grep -m1 -E '%Error|ERROR' $(TEST_BUILD)/$*.log | cut -c1-200)"
	@grep "^tshark: " $(TEST_BUILD)/$*.log | tail -3 || true

FORCE:

$(addprefix test-,$(TESTS) $(LONG_TESTS)): test-%: $(TEST_BUILD)/%.result
	@grep -q PASS $<

test: test-top

# verdicts of the named tests, known failures listed but not counted
define summarize_tests
	@passed=0; failed=0; known=0; \
	for name in $(1); do \
		verdict=$$(cat $(TEST_BUILD)/$$name.result 2>/dev/null || echo FAIL); \
		reason=$$(grep -E "^$$name( |$$)" $(HG_ROOT)/dv/known_failures.txt | cut -d' ' -f2-); \
		if [ "$$verdict" = PASS ]; then passed=$$((passed + 1)); \
		elif grep -qE "^$$name( |$$)" $(HG_ROOT)/dv/known_failures.txt; then \
			known=$$((known + 1)); echo "known failure: $$name ($$reason)"; \
		else failed=$$((failed + 1)); echo "failed: $$name"; fi; \
	done; \
	echo "$$known known failures not counted below"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

test-top: $(TEST_BIN) $(CASE_PCAPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(TEST_JOBS) $(patsubst %,$(TEST_BUILD)/%.result,$(TESTS))
	$(call summarize_tests,$(TESTS))

test-long: $(TEST_BIN) $(CASE_PCAPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(TEST_JOBS) $(patsubst %,$(TEST_BUILD)/%.result,$(LONG_TESTS))
	$(call summarize_tests,$(LONG_TESTS))

# The silicon configuration: HG_RAM_MACROS with the behavioral register file
# models, in a build of its own. One test per kind of macro RAM user is enough,
# as every configuration-specific line is in the two RAM wrappers.
MACRO_BUILD ?= $(HG_ROOT)/build/test_macros
MACRO_MODELS := $(wildcard $(HG_ROOT)/syn/models/*.v $(HG_ROOT)/syn/models/cells/*.v)
MACRO_TESTS := forwarding line_rate_64 tt_gap_drop ecc_multicast

.PHONY: test-macros test-macros-run

test-macros:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) TEST_BUILD=$(MACRO_BUILD) \
		TEST_BUILD_FLAGS="+define+HG_RAM_MACROS $(MACRO_MODELS)" test-macros-run

test-macros-run: $(TEST_BIN) $(CASE_PCAPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(TEST_MAKE_JOBS) \
		$(patsubst %,$(TEST_BUILD)/%.result,$(MACRO_TESTS))
	$(call summarize_tests,$(MACRO_TESTS))

# coverage: line, branch and cover point figures of the RTL from a second,
# instrumented build, every top-level test and every unit testbench; its test
# verdicts are those of make test, with twice the run limit of each test
COVERAGE_BUILD ?= $(HG_ROOT)/build/coverage
COVERAGE_JOBS ?= 4
COVERAGE_VERDICTS ?=

.PHONY: coverage
coverage:
	python3 $(HG_ROOT)/scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) \
		--tests "$(TESTS)" --slow "$(SLOW_TESTS)" --default-limit $(TEST_TIMEOUT) \
		--limits "$(foreach name,$(TESTS),$(if $($(name)_TIMEOUT),$(name)=$($(name)_TIMEOUT)))" \
		$(if $(COVERAGE_VERDICTS),--verdicts $(COVERAGE_VERDICTS))
