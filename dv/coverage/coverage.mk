# Line, branch and cover-point coverage of both builds

COV_DIR := dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_MERGED := $(COV_BUILD)/merged.dat
VERILATOR_COVERAGE ?= verilator_coverage

# Every run of both regressions, less the known failures
COV_EG_RUNS = $(filter-out $(TB_KNOWN_FAIL),$(TB_RUNS))
COV_ING_RUNS = $(filter-out $(TB_ING_KNOWN_FAIL),$(TB_ING_RUNS))
COV_RESULTS := $(foreach run,$(subst :,.,$(TB_RUNS)),$(TB_LOGS)/$(run).result) \
	$(foreach run,$(TB_ING_RUNS),$(TB_ING_LOGS)/$(run).result)

.PHONY: coverage

# Merge the data of the passing runs and check it. A run that failed left no
# data file, which fails the target.
coverage: $(COV_RESULTS)
	@mkdir -p $(COV_BUILD)
	@found=""; missing=""; \
	for run in $(subst :,.,$(COV_EG_RUNS)); do \
		dat=$(TB_LOGS)/$${run%.*}_$${run##*.}.dat; \
		if test -f $$dat; then found="$$found $$dat"; else missing="$$missing egress:$$run"; fi; \
	done; \
	for run in $(COV_ING_RUNS); do \
		dat=$(TB_ING_LOGS)/$${run%.*}_$${run##*.}.dat; \
		if test -f $$dat; then found="$$found $$dat"; else missing="$$missing ingress:$$run"; fi; \
	done; \
	echo "coverage: merging $$(echo $$found | wc -w) of $(words $(COV_EG_RUNS) $(COV_ING_RUNS)) runs"; \
	test -n "$$found" || { echo "coverage: no run passed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$found; \
	rm -rf $(COV_BUILD)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	$(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/merged.info $(COV_MERGED); \
	rc=0; python3 $(COV_DIR)/cov_report.py --data $(COV_MERGED) --exclusions $(COV_DIR)/exclusions.tsv \
		--points $(COV_DIR)/cover_points.tsv --missed $(COV_DIR)/cover_missed.tsv --target 90 || rc=$$?; \
	for run in $$missing; do echo "coverage: FAILED: run $$run has no coverage data"; done; \
	test -z "$$missing" || rc=1; \
	exit $$rc
