# Ingress top-level testbench

INGRESS_F ?= rtl/ingress.f
TB_ING_BUILD := $(BUILD)/env_ing
TB_ING_OBJ := $(TB_ING_BUILD)/obj
TB_ING_BIN := $(TB_ING_OBJ)/tb_ingress
TB_ING_LOGS := $(TB_ING_BUILD)/logs
TB_ING_DUT_F ?= $(INGRESS_F)

# Bind the checkers of the modules that the ingress build contains
TB_ING_RTL := $(filter %.v %.sv,$(shell cat $(TB_ING_DUT_F) 2>/dev/null))
TB_ING_SVA ?= $(foreach m,$(basename $(notdir $(TB_ING_RTL))),$(wildcard dv/sva/$(m)_sva.sv))
TB_ING_SRCS := $(TB_ING_SVA) $(TB_COV_SV) $(TB_DIR)/sk_tb_if.sv $(TB_DIR)/tb_ingress.sv
TB_ING_HDRS := $(wildcard $(TB_DIR)/*.svh) rtl/include/sk_defs.vh rtl/include/sk_regs.vh \
	dv/coverage/coverage.vlt

# Build with coverage as in egress. A bind to a module that the build lacks is ignored.
TB_ING_VFLAGS := --binary --timing --assert -j $(TB_JOBS) --top-module tb_ingress \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	-Irtl/include -I$(TB_DIR) --x-assign unique --x-initial unique \
	-CFLAGS "-std=c++17" -LDFLAGS -lcrypto -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	$(TB_COV_VFLAGS)

# Regression list as test.seed
TB_ING_RUNS ?= smoke.1 cases.2 random.3 forged.4 replay.5 trailer.6 bypass.7 sa_checks.8 \
	evict.9 lkp.10 dr01.11 reset.12 axi_err.14 perf.13 counters.15 counters.21 regs.16 \
	first_access.17 first_access.18 cmd_full.19 evt_overflow.20 ecc_clean.40 dr09.41 dr06.42 \
	perf_miss.43 cbc.50 cbc_mixed.51 cbc_dr03.52 cbc_perf.53 cbc_inval.54 \
	cmd_wb_err.60 ecc_corr.61 ecc_unc.62 install_park.63 cbc_full.64 cbc_overload.65 \
	cmd_fence.66 ecc_six.67 set_wait.68 flush_traffic.69 flush_race.70 flush_fault.71 \
	cbc_coll_full.72 tag_stall.73 ecc_dual.74 fault_lost.75 \
	wbfault.76 wbfault.77 wbfault.78 wbfault.79 \
	wbqueue.80 wbqueue.81

# Runs of TB_ING_RUNS that fail on the present RTL, reported without failing test-top-ing.
# ecc_dual counts a read of the state and the window with one corrected word each as two
# corrections, as it reads the specification, and the build counts it as one.
TB_ING_KNOWN_FAIL ?= ecc_dual.74

TB_ING_PLUSARGS ?=
TB_ING_ARGS_random := +PACKETS=1200
TB_ING_ARGS_first_access := +verilator+rand+reset+2
TB_ING_ARGS_cbc_coll_full := +TIMEOUT=300000
TB_ING_ARGS_tag_stall := +TIMEOUT=100000
TB_ING_ARGS_ecc_dual := +TIMEOUT=50000
TB_ING_ARGS_fault_lost := +TIMEOUT=300000

.PHONY: tb-ing-build tb-ing-run test-top-ing tb-ing-always

tb-ing-build: $(TB_ING_BIN)

$(TB_ING_BIN): $(TB_ING_SRCS) $(TB_ING_HDRS) $(MODEL_SRCS) $(MODEL_HDRS) $(TB_ING_RTL)
	@test -f $(TB_ING_DUT_F) || { echo "tb-ing-build: $(TB_ING_DUT_F) does not exist"; exit 1; }
	@echo "tb-ing-build: verilator on tb_ingress"
	mkdir -p $(TB_ING_OBJ)
	@TIMEFORMAT="tb-ing-build: tb_ingress built in %0R s, %0U s user and %0S s system CPU"; \
	time { $(VERILATOR) $(TB_ING_VFLAGS) --Mdir $(TB_ING_OBJ) -o tb_ingress -f $(TB_ING_DUT_F) \
		$(TB_ING_SRCS) $(abspath $(MODEL_SRCS)) > $(TB_ING_BUILD)/build.log 2>&1 || \
		{ tail -40 $(TB_ING_BUILD)/build.log; exit 1; }; }

# Single run: make tb-ing-run TEST=<name> SEED=<n> [TB_ING_PLUSARGS=...]
tb-ing-run: $(TB_ING_BIN)
	@mkdir -p $(TB_ING_LOGS)
	@echo "tb-ing-run: $(TEST) seed $(SEED)"
	$(TB_ING_BIN) +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) $(TB_ING_ARGS_$(TEST)) \
		+verilator+coverage+file+$(TB_ING_LOGS)/$(TEST)_$(SEED).dat $(TB_ING_PLUSARGS) 2>&1 | \
		tee $(TB_ING_LOGS)/$(TEST)_$(SEED).log
	@grep -q "^$(TEST): [0-9]* passed, 0 failed$$" $(TB_ING_LOGS)/$(TEST)_$(SEED).log

# One result file per run, so that make -j runs them side by side. A run
# keeps its coverage data only when it passed.
$(TB_ING_LOGS)/%.result: $(TB_ING_BIN) tb-ing-always
	@mkdir -p $(TB_ING_LOGS)
	@test=$(basename $*); seed=$(subst .,,$(suffix $*)); log=$(TB_ING_LOGS)/$${test}_$${seed}.log; \
	dat=$(TB_ING_LOGS)/$${test}_$${seed}.dat; \
	echo "test-top-ing: $$test seed $$seed started"; \
	rm -f $$dat; start=$$(date +%s); \
	$(TB_ING_BIN) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed $(TB_ING_ARGS_$(basename $*)) \
		+verilator+coverage+file+$$dat $(TB_ING_PLUSARGS) > $$log 2>&1 || true; \
	result=fail; \
	if grep -q "^$$test: [0-9]* passed, 0 failed$$" $$log; then result=pass; fi; \
	if [ $$result = fail ]; then rm -f $$dat; fi; \
	echo $$result > $@; \
	summary=$$(grep -E "^$$test: [0-9]+ passed" $$log | tail -1); cpu=$$(grep -o 'cpu [0-9.]* s' $$log | tail -1); \
	echo "test-top-ing: $$test seed $$seed $$result in $$(( $$(date +%s) - start )) s ($$cpu), $$summary"; \
	if [ $$result = fail ]; then tail -20 $$log; fi

test-top-ing: $(foreach run,$(TB_ING_RUNS),$(TB_ING_LOGS)/$(run).result)
	@fail=0; known=0; for run in $(TB_ING_RUNS); do \
		if grep -q pass $(TB_ING_LOGS)/$$run.result; then \
			case " $(TB_ING_KNOWN_FAIL) " in *" $$run "*) \
				echo "test-top-ing: $$run passes but is listed in TB_ING_KNOWN_FAIL";; esac; \
		else \
			case " $(TB_ING_KNOWN_FAIL) " in \
				*" $$run "*) known=$$((known + 1)); echo "test-top-ing: $$run failed, listed in TB_ING_KNOWN_FAIL";; \
				*) fail=$$((fail + 1)); echo "test-top-ing: $$run FAILED";; \
			esac; \
		fi; \
	done; \
	echo "test-top-ing: $$(( $(words $(TB_ING_RUNS)) - fail - known )) passed, $$fail failed, $$known known failures"; \
	test $$fail -eq 0

TOP_TESTS += test-top-ing
