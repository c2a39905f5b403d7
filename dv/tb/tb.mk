# Egress top-level testbench

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/env
TB_OBJ := $(TB_BUILD)/obj
TB_BIN := $(TB_OBJ)/tb_egress
TB_LOGS := $(TB_BUILD)/logs
TB_DUT_F ?= $(EGRESS_F)
TB_JOBS ?= $(shell nproc)
MODEL_SRCS ?= $(wildcard dv/model/*.cc)

# Build the regression with coverage, so that make coverage merges the data
# of the test runs instead of running them again on a second build
TB_COV_SV := $(wildcard dv/coverage/*_cov.sv)
TB_COV_VFLAGS := dv/coverage/coverage.vlt --coverage-line --coverage-user --output-groups 8

TB_SVA ?= $(wildcard dv/sva/*_sva.sv)
TB_SRCS := $(TB_SVA) $(TB_COV_SV) $(TB_DIR)/sk_tb_if.sv $(TB_DIR)/sk_tb_pkg.sv $(TB_DIR)/tb_egress.sv
TB_HDRS := $(wildcard $(TB_DIR)/*.svh) rtl/include/sk_defs.vh dv/coverage/coverage.vlt

# Random initial state needs the unique X options at build time. The slow-path
# code holds the coverage tables and runs once, so it is compiled without
# optimization to shorten the build.
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) --top-module tb_egress \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	-Irtl/include -I$(TB_DIR) --x-assign unique --x-initial unique \
	-CFLAGS "-std=c++17" -LDFLAGS -lcrypto -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	$(TB_COV_VFLAGS)

# Regression list as test:seed
TB_RUNS ?= smoke:1 modes:2 random:3 random:17 exceptions:4 dr02:5 dr04:6 dr05:7 dr07:8 dr07_flush:46 \
	dr11:9 dr11:29 first_access:10 first_access:31 axi_err:11 regs:14 perf:12 perf_miss:13 \
	limits:15 seq_top:16 ordinal_wrap:18 backpressure:19 cmd_traffic:20 fault_burst:21 \
	counters:22 counters:25 cmd_full:23 evt_overflow:24 \
	ecc_clean:40 ecc_corr:41 dr06:42 dr08:43 remiss_wb:44 rf_err:45 \
	cbc:50 cbc_mixed:51 cbc_perf:52 cbc_inval:53 \
	axil_hold:60 install_park:61 store_full:62 ecc_pair:63 cbc_overload:64 install_held:65 \
	fault_pileup:66 cmd_fence:67 ecc_six:68 set_wait:69 cbc_coll_full:70 fault_lost:71 \
	renew_err:80 renew_err:81 irq_latency:82 \
	wb_fault:83 wb_fault:84 wb_fault:85 wb_fault:86 flush_renew:87 flush_renew:88 flush_renew:89 \
	faultsrc:90 faultsrc:91 faultsrc:92 faultsrc:93 faultsrc:94 faultsrc:95

# Runs of TB_RUNS that fail on the present RTL, reported without failing test-top
TB_KNOWN_FAIL ?=

# Single run: make tb-run TEST=<name> SEED=<n> [TB_PLUSARGS=...]
TEST ?= smoke
SEED ?= 1
TB_PLUSARGS ?=
TB_LOG = $(TB_LOGS)/$(TEST)_$(SEED).log
TB_DUMP = $(TB_LOGS)/$(TEST)_$(SEED).dump
TB_DAT = $(TB_LOGS)/$(TEST)_$(SEED).dat

TB_ARGS_first_access := +verilator+rand+reset+2
TB_ARGS_cbc_coll_full := +TIMEOUT=300000
TB_ARGS_fault_lost := +TIMEOUT=100000
TB_ARGS_wb_fault := +TIMEOUT=100000
TB_ARGS_faultsrc := +TIMEOUT=400000
TB_ARGS_modes = +DUMP=$(TB_DUMP)
TB_ARGS_dr04 = +DUMP=$(TB_DUMP)
TB_ARGS_cbc = +DUMP=$(TB_DUMP)
TB_ESP_CHECK := modes dr04 cbc

.PHONY: tb-build tb-run test-top

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(filter %.v %.sv,$(shell cat $(TB_DUT_F) 2>/dev/null))
	@echo "tb-build: verilator on tb_egress"
	mkdir -p $(TB_OBJ)
	@TIMEFORMAT="tb-build: tb_egress built in %0R s, %0U s user and %0S s system CPU"; \
	time { $(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_OBJ) -o tb_egress -f $(TB_DUT_F) $(TB_SRCS) \
		$(abspath $(MODEL_SRCS)) > $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }; }

tb-run: $(TB_BIN)
	@mkdir -p $(TB_LOGS)
	@echo "tb-run: $(TEST) seed $(SEED)"
	$(TB_BIN) +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) $(TB_ARGS_$(TEST)) \
		+verilator+coverage+file+$(TB_DAT) $(TB_PLUSARGS) 2>&1 | tee $(TB_LOG)
	@grep -q "^$(TEST): [0-9]* passed, 0 failed$$" $(TB_LOG)
	@if echo " $(TB_ESP_CHECK) " | grep -q " $(TEST) "; then \
		echo "tb-run: esp_check.py on $(TB_DUMP)"; \
		$(PY) dv/scripts/esp_check.py $(TB_DUMP); \
	fi

# One result file per run, so that make -j runs them side by side. A run
# keeps its coverage data only when it passed.
$(TB_LOGS)/%.result: $(TB_BIN) tb-always
	@mkdir -p $(TB_LOGS)
	@run=$*; test=$${run%.*}; seed=$${run##*.}; log=$(TB_LOGS)/$${test}_$${seed}.log; \
	dump=$(TB_LOGS)/$${test}_$${seed}.dump; dat=$(TB_LOGS)/$${test}_$${seed}.dat; \
	echo "test-top: $$test seed $$seed started"; \
	rm -f $$dat; start=$$(date +%s); \
	args="$(filter-out +DUMP=%,$(TB_ARGS_$(firstword $(subst ., ,$*))))"; \
	if echo " $(TB_ESP_CHECK) " | grep -q " $$test "; then args="$$args +DUMP=$$dump"; fi; \
	$(TB_BIN) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed $$args +verilator+coverage+file+$$dat \
		$(TB_PLUSARGS) > $$log 2>&1 || true; \
	result=fail; \
	if grep -q "^$$test: [0-9]* passed, 0 failed$$" $$log; then result=pass; fi; \
	if [ $$result = pass ] && echo " $(TB_ESP_CHECK) " | grep -q " $$test "; then \
		$(PY) dv/scripts/esp_check.py $$dump >> $$log 2>&1 || result=fail; \
	fi; \
	if [ $$result = fail ]; then rm -f $$dat; fi; \
	echo $$result > $@; \
	summary=$$(grep -E "^$$test: [0-9]+ passed" $$log | tail -1); cpu=$$(grep -o 'cpu [0-9.]* s' $$log | tail -1); \
	echo "test-top: $$test seed $$seed $$result in $$(( $$(date +%s) - start )) s ($$cpu), $$summary"; \
	if [ $$result = fail ]; then tail -20 $$log; fi

test-top: $(foreach run,$(subst :,.,$(TB_RUNS)),$(TB_LOGS)/$(run).result)
	@fail=0; known=0; for run in $(TB_RUNS); do \
		if grep -q pass $(TB_LOGS)/$$(echo $$run | tr : .).result; then \
			case " $(TB_KNOWN_FAIL) " in *" $$run "*) echo "test-top: $$run passes but is listed in TB_KNOWN_FAIL";; esac; \
		else \
			case " $(TB_KNOWN_FAIL) " in \
				*" $$run "*) known=$$((known + 1)); echo "test-top: $$run failed, listed in TB_KNOWN_FAIL";; \
				*) fail=$$((fail + 1)); echo "test-top: $$run FAILED";; \
			esac; \
		fi; \
	done; \
	echo "test-top: $$(( $(words $(TB_RUNS)) - fail - known )) passed, $$fail failed, $$known known failures"; \
	test $$fail -eq 0

.PHONY: tb-always
tb-always:

TOP_TESTS += test-top

include $(TB_DIR)/tb_ing.mk
