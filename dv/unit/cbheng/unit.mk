# CBC/HMAC engine unit test

CBHENG_DIR := dv/unit/cbheng
CBHENG_BUILD := $(BUILD)/cbheng
CBHENG_SEED ?= 1
CBHENG_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j 2 \
	--x-assign unique --x-initial unique --timescale 1ns/1ps +incdir+rtl/include $(LINT_VLT)

UNIT_TESTS += test-cbheng

.PHONY: test-cbheng test-cbheng-sha lint-cbheng

CBHENG_RTL := \
	rtl/common/sk_aes_sbox.v \
	rtl/common/sk_aes_key_step.v \
	rtl/common/sk_aes_round.v \
	rtl/common/sk_aes_inv_round.v \
	rtl/common/sk_sha256_round.v \
	rtl/cbh/sk_cbh_eng_aes.v \
	rtl/cbh/sk_cbh_eng_key.v \
	rtl/cbh/sk_cbh_eng_sha.v \
	rtl/cbh/sk_cbh_eng.v
CBHENG_INCLUDES := \
	rtl/include/sk_cbh_eng_defs.vh \
	rtl/include/sk_aes_func.vh \
	rtl/include/sk_aes_tower.vh
CBHENG_SOURCES := $(CBHENG_RTL) dv/sva/sk_cbh_eng_sva.sv $(CBHENG_DIR)/tb_cbh_eng.sv

$(CBHENG_BUILD)/sha/Vtb_sha256_round: rtl/common/sk_sha256_round.v $(CBHENG_DIR)/tb_sha256_round.sv
	@echo "cbheng: building the SHA-256 round testbench"
	@mkdir -p $(CBHENG_BUILD)
	@$(CBHENG_VERILATOR) --top-module tb_sha256_round --Mdir $(CBHENG_BUILD)/sha $^ \
		> $(CBHENG_BUILD)/sha.build.log 2>&1 || { tail -40 $(CBHENG_BUILD)/sha.build.log; exit 1; }

# Vectors come from hashlib and the cryptography package on every run
test-cbheng-sha: $(CBHENG_BUILD)/sha/Vtb_sha256_round
	@$(PY) $(CBHENG_DIR)/cbheng_vectors.py --seed $(CBHENG_SEED) --sha $(CBHENG_BUILD)/sha.txt
	@echo "cbheng: running the SHA-256 round against hashlib"
	@$(CBHENG_BUILD)/sha/Vtb_sha256_round +vectors=$(CBHENG_BUILD)/sha.txt > $(CBHENG_BUILD)/sha.log 2>&1 \
		|| { cat $(CBHENG_BUILD)/sha.log; exit 1; }
	@sed -n 's/^sha256_round: /cbheng:   sha256_round: /p' $(CBHENG_BUILD)/sha.log
	@grep -q "^sha256_round: [0-9]* passed, 0 failed" $(CBHENG_BUILD)/sha.log

lint-cbheng:
	@echo "cbheng: lint of sk_cbh_eng, both directions"
	@for direction in 0 1; do \
		$(VERILATOR) --lint-only -Wall $(LINT_VLT) +incdir+rtl/include -GDIRECTION=$$direction \
			$(CBHENG_RTL) --top-module sk_cbh_eng > /dev/null || exit 1; \
	done

# Build the testbench for one direction
define cbheng_build
	@echo "cbheng: building the $(1) testbench"
	@mkdir -p $(CBHENG_BUILD)
	@$(CBHENG_VERILATOR) -GDIRECTION=$(2) --top-module tb_cbh_eng --Mdir $(CBHENG_BUILD)/$(1) \
		$(CBHENG_SOURCES) > $(CBHENG_BUILD)/$(1).build.log 2>&1 \
		|| { tail -40 $(CBHENG_BUILD)/$(1).build.log; exit 1; }
endef

$(CBHENG_BUILD)/egress/Vtb_cbh_eng: $(CBHENG_SOURCES) $(CBHENG_INCLUDES)
	$(call cbheng_build,egress,0)

$(CBHENG_BUILD)/ingress/Vtb_cbh_eng: $(CBHENG_SOURCES) $(CBHENG_INCLUDES)
	$(call cbheng_build,ingress,1)

test-cbheng: lint-cbheng test-cbheng-sha $(CBHENG_BUILD)/egress/Vtb_cbh_eng \
		$(CBHENG_BUILD)/ingress/Vtb_cbh_eng
	@$(PY) $(CBHENG_DIR)/cbheng_vectors.py --seed $(CBHENG_SEED) \
		--egress $(CBHENG_BUILD)/egress.txt --ingress $(CBHENG_BUILD)/ingress.txt
	@for build in egress ingress; do \
		echo "cbheng: running $$build"; \
		status=0; \
		$(CBHENG_BUILD)/$$build/Vtb_cbh_eng +verilator+rand+reset+2 +verilator+seed+$(CBHENG_SEED) \
			+vectors=$(CBHENG_BUILD)/$$build.txt > $(CBHENG_BUILD)/$$build.log 2>&1 || status=$$?; \
		sed -n 's/^cbheng: /cbheng:   /p' $(CBHENG_BUILD)/$$build.log; \
		test $$status -eq 0 || { tail -20 $(CBHENG_BUILD)/$$build.log; exit 1; }; \
		grep -q "^cbheng: [0-9]* passed, 0 failed" $(CBHENG_BUILD)/$$build.log || exit 1; \
	done
	@echo "cbheng: all checks passed"
