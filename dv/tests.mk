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
	line_rate_64 line_rate_69 multicast_all class_order stream_rewrite queue_ecc mac_errors

# protocols that tshark must find in a test's egress captures
forwarding_PROTOCOLS := eth vlan ieee8021ad ip ipv6 arp udp tcp icmp

# the core clock runs 80 ppm slow while the links drift around it
timestamps_ARGS := +CORE_PPM=80

TB_SOURCES := $(HG_ROOT)/dv/tb/hg_tb_pkg.sv $(HG_ROOT)/dv/tb/hg_xgmii_if.sv $(HG_ROOT)/dv/tb/hg_axil_if.sv \
	$(HG_ROOT)/dv/tb/hg_axis_if.sv $(HG_ROOT)/dv/tb/hg_tb_ctrl_if.sv $(HG_ROOT)/dv/tb/hg_tb_top.sv
TB_DEPENDS := $(TB_SOURCES) $(wildcard $(HG_ROOT)/dv/tb/*.svh) $(wildcard $(HG_ROOT)/rtl/*/*.sv) \
	$(wildcard $(HG_ROOT)/rtl/*/*.svh) $(HG_ROOT)/rtl/hg_top.f
CASE_SCRIPTS := $(wildcard $(HG_ROOT)/dv/tests/cases/*.py)
CASE_PCAPS := $(patsubst $(HG_ROOT)/dv/tests/cases/%.py,$(TEST_BUILD)/cases/%.pcap,$(CASE_SCRIPTS))

# random initial state needs unique x values at compile time
VERILATOR_TB_FLAGS := --binary --timing --assert -O2 --timescale 1ps/1fs --x-assign unique --x-initial unique \
	--output-split 12000 --output-split-cfuncs 3000 --output-groups 64 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	--top-module hg_tb_top -j $(TEST_JOBS)

.PHONY: test test-top test-build test-cases $(addprefix test-,$(TESTS))

$(TEST_BIN): $(TB_DEPENDS)
	@mkdir -p $(TEST_BUILD)
	verilator $(VERILATOR_TB_FLAGS) -Mdir $(TEST_BUILD)/obj -f $(TEST_FILELIST) -I$(HG_ROOT)/dv/tb \
		$(TB_SOURCES) > $(TEST_BUILD)/build.log 2>&1 || (tail -40 $(TEST_BUILD)/build.log; exit 1)

$(TEST_BUILD)/cases/%.pcap: $(HG_ROOT)/dv/tests/cases/%.py
	@mkdir -p $(TEST_BUILD)/cases
	python3 $< $@

test-build: $(TEST_BIN)
test-cases: $(CASE_PCAPS)

# one test: simulate, decode the captures, leave the verdict in <name>.result
$(TEST_BUILD)/%.result: $(TEST_BIN) $(CASE_PCAPS) FORCE
	@rm -rf $(TEST_BUILD)/capture/$* && mkdir -p $(TEST_BUILD)/capture/$*
	@cd $(TEST_BUILD) && timeout 600 $(TEST_BIN) +TEST=$* +CASES=$(TEST_BUILD)/cases +CAPTURE=$(TEST_BUILD)/capture/$* \
		+verilator+rand+reset+$(TEST_RAND_RESET) +verilator+seed+$(TEST_SEED) $($*_ARGS) > $*.log 2>&1; echo "exit $$?" >> $*.log
	@if grep -q "^TEST $* PASS" $(TEST_BUILD)/$*.log && grep -q "^exit 0$$" $(TEST_BUILD)/$*.log \
		&& python3 $(HG_ROOT)/dv/tests/check_capture.py $(TEST_BUILD)/$*.log $($*_PROTOCOLS) >> $(TEST_BUILD)/$*.log; \
	then echo PASS > $@; else echo FAIL > $@; fi
	@grep -E "^(RESULTS|TEST) " $(TEST_BUILD)/$*.log \
		|| echo "TEST $* FAIL: $$(grep -m1 -E '%Error|ERROR' $(TEST_BUILD)/$*.log | cut -c1-200)"
	@grep "^tshark: " $(TEST_BUILD)/$*.log | tail -3 || true

FORCE:

$(addprefix test-,$(TESTS)): test-%: $(TEST_BUILD)/%.result
	@grep -q PASS $<

test: test-top

test-top: $(TEST_BIN) $(CASE_PCAPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(TEST_JOBS) $(patsubst %,$(TEST_BUILD)/%.result,$(TESTS))
	@passed=0; failed=0; known=0; \
	for name in $(TESTS); do \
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
