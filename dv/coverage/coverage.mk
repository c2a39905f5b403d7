# Line, branch and cover-point coverage of both builds

COV_DIR := dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_EG_BIN := $(COV_BUILD)/egress/obj/tb_egress
COV_ING_BIN := $(COV_BUILD)/ingress/obj/tb_ingress
COV_MERGED := $(COV_BUILD)/merged.dat
COV_JOBS ?= 2
COVERAGE_STRICT ?= 0
VERILATOR_COVERAGE ?= verilator_coverage

# Runs as in TB_RUNS and TB_ING_RUNS, longest first. They are the runs that
# added coverage in a measurement of every run, less the long rate runs.
COV_EG_RUNS ?= $(filter-out $(TB_KNOWN_FAIL),random:3 cbc_mixed:51 counters:22 dr11:9 \
	dr07_flush:46 cbc_inval:53 ecc_clean:40 dr06:42 cbc:50 limits:15 dr08:43 fault_burst:21 \
	axi_err:11 regs:14 seq_top:16 rf_err:45 cmd_full:23 exceptions:4 dr05:7 ecc_corr:41 \
	first_access:31 modes:2 store_full:62 install_park:61 ecc_pair:63 axil_hold:60 \
	install_held:65 fault_pileup:66)
COV_ING_RUNS ?= $(filter-out $(TB_ING_KNOWN_FAIL),random.3 cbc_mixed.51 cbc_inval.54 \
	counters.15 dr01.11 dr06.42 lkp.10 ecc_clean.40 cbc.50 sa_checks.8 bypass.7 replay.5 \
	forged.4 dr09.41 axi_err.14 cases.2 cmd_full.19 first_access.17 first_access.18 trailer.6 \
	regs.16 cmd_wb_err.60 ecc_corr.61 ecc_unc.62 install_park.63 cbc_full.64)

# Bind the cover modules. A bind to a module that a build lacks is ignored.
COV_SV := $(wildcard $(COV_DIR)/*_cov.sv)

# Compile the slow-path code, which holds the coverage tables and runs once,
# without optimization to shorten the build
COV_VFLAGS := $(COV_DIR)/coverage.vlt --coverage-line --coverage-user -j $(COV_JOBS) --output-groups 8 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
COV_EG_VFLAGS := $(patsubst "-O1,",$(TB_VFLAGS)) $(COV_VFLAGS)
COV_ING_VFLAGS := $(patsubst "-O1,",$(TB_ING_VFLAGS)) $(COV_VFLAGS)

COV_EG_SRCS := $(TB_SVA) $(COV_SV) $(TB_DIR)/sk_tb_if.sv $(TB_DIR)/sk_tb_pkg.sv $(TB_DIR)/tb_egress.sv
COV_ING_SRCS := $(TB_ING_SVA) $(COV_SV) $(TB_DIR)/sk_tb_if.sv $(TB_DIR)/tb_ingress.sv

COV_EG_DATS := $(foreach run,$(subst :,.,$(COV_EG_RUNS)),$(COV_BUILD)/egress/runs/$(run).dat)
COV_ING_DATS := $(foreach run,$(COV_ING_RUNS),$(COV_BUILD)/ingress/runs/$(run).dat)

.PHONY: coverage cov-build cov-runs cov-report

# Time the whole target, failures included
coverage:
	@start=$$(date +%s); echo "coverage: started $$(date -u +%H:%M:%S) UTC"; \
	rc=0; $(MAKE) --no-print-directory cov-report || rc=$$?; \
	echo "coverage: took $$(( $$(date +%s) - start )) s"; \
	exit $$rc

cov-build: $(COV_EG_BIN) $(COV_ING_BIN)

# Build the instrumented testbenches
$(COV_EG_BIN): $(COV_EG_SRCS) $(COV_DIR)/coverage.vlt $(TB_HDRS) $(MODEL_SRCS) $(filter %.v %.sv,$(shell cat $(EGRESS_F) 2>/dev/null))
	@echo "coverage: building tb_egress"
	@mkdir -p $(dir $@)
	@$(VERILATOR) $(COV_EG_VFLAGS) --Mdir $(dir $@) -o tb_egress -f $(EGRESS_F) $(COV_EG_SRCS) \
		$(abspath $(MODEL_SRCS)) > $(COV_BUILD)/egress/build.log 2>&1 || \
		{ tail -40 $(COV_BUILD)/egress/build.log; echo "coverage: tb_egress build FAILED"; exit 1; }
	@echo "coverage: tb_egress built"

$(COV_ING_BIN): $(COV_ING_SRCS) $(COV_DIR)/coverage.vlt $(TB_ING_HDRS) $(MODEL_SRCS) $(TB_ING_RTL)
	@echo "coverage: building tb_ingress"
	@mkdir -p $(dir $@)
	@$(VERILATOR) $(COV_ING_VFLAGS) --Mdir $(dir $@) -o tb_ingress -f $(TB_ING_DUT_F) \
		$(COV_ING_SRCS) $(abspath $(MODEL_SRCS)) > $(COV_BUILD)/ingress/build.log 2>&1 || \
		{ tail -40 $(COV_BUILD)/ingress/build.log; echo "coverage: tb_ingress build FAILED"; exit 1; }
	@echo "coverage: tb_ingress built"

# Run one test and keep its data file only when the run passed. A failed run
# leaves no data file, which the report counts as a failure.
$(COV_BUILD)/egress/runs/%.dat: $(COV_EG_BIN)
	@mkdir -p $(dir $@)
	@test=$(basename $*); seed=$(subst .,,$(suffix $*)); log=$(basename $@).log; \
	echo "coverage: egress $$test seed $$seed started"; \
	$(COV_EG_BIN) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed \
		$(filter-out +DUMP=%,$(TB_ARGS_$(basename $*))) \
		+verilator+coverage+file+$@.tmp > $$log 2>&1 || true; \
	if grep -q "^$$test: [0-9]* passed, 0 failed$$" $$log && test -s $@.tmp; then \
		mv $@.tmp $@; echo "coverage: egress $$test seed $$seed passed, $$(grep -o 'walltime [0-9.]* s' $$log)"; \
	else \
		rm -f $@.tmp; echo "coverage: egress $$test seed $$seed FAILED (log $$log)"; \
	fi

$(COV_BUILD)/ingress/runs/%.dat: $(COV_ING_BIN)
	@mkdir -p $(dir $@)
	@test=$(basename $*); seed=$(subst .,,$(suffix $*)); log=$(basename $@).log; \
	echo "coverage: ingress $$test seed $$seed started"; \
	$(COV_ING_BIN) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed $(TB_ING_ARGS_$(basename $*)) \
		+verilator+coverage+file+$@.tmp > $$log 2>&1 || true; \
	if grep -q "^$$test: [0-9]* passed, 0 failed$$" $$log && test -s $@.tmp; then \
		mv $@.tmp $@; echo "coverage: ingress $$test seed $$seed passed, $$(grep -o 'walltime [0-9.]* s' $$log)"; \
	else \
		rm -f $@.tmp; echo "coverage: ingress $$test seed $$seed FAILED (log $$log)"; \
	fi

cov-runs: $(COV_EG_DATS) $(COV_ING_DATS)

# Merge the runs and report against the target
cov-report: cov-runs
	@missing=""; found=""; \
	for dat in $(COV_EG_DATS) $(COV_ING_DATS); do \
		if test -f $$dat; then found="$$found $$dat"; else missing="$$missing $$dat"; fi; \
	done; \
	echo "coverage: merging $$(echo $$found | wc -w) of $(words $(COV_EG_DATS) $(COV_ING_DATS)) runs"; \
	test -n "$$found" || { echo "coverage: no run passed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$found; \
	rm -rf $(COV_BUILD)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	$(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/merged.info $(COV_MERGED); \
	rc=0; python3 $(COV_DIR)/cov_report.py --data $(COV_MERGED) --exclusions $(COV_DIR)/exclusions.tsv \
		--points $(COV_DIR)/cover_points.tsv --target 90 --strict $(COVERAGE_STRICT) || rc=$$?; \
	for dat in $$missing; do echo "coverage: run $$(basename $$dat .dat) in $$(basename $$(dirname $$(dirname $$dat))) FAILED"; done; \
	test -z "$$missing" || rc=1; \
	exit $$rc
