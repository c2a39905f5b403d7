# CBC pool unit test

CBH_BUILD := $(BUILD)/cbh
CBH_SEED ?= 1
CBH_PACKETS ?= 200
CBH_PERF_PACKETS ?= 72

CBH_POOL_RTL := \
	rtl/common/sk_fifo.v \
	rtl/common/sk_ram_sp.v \
	rtl/common/sk_ram_1r1w.v \
	rtl/common/sk_bank_ram.v \
	rtl/cbh/sk_cbh_dist.v \
	rtl/cbh/sk_cbh_ring.v \
	rtl/cbh/sk_cbh_coll.v \
	rtl/cbh/sk_cbh.v

CBH_ENGINE_RTL := \
	rtl/common/sk_aes_sbox.v \
	rtl/common/sk_aes_key_step.v \
	rtl/common/sk_aes_round.v \
	rtl/common/sk_aes_inv_round.v \
	rtl/common/sk_sha256_round.v \
	rtl/cbh/sk_cbh_eng_aes.v \
	rtl/cbh/sk_cbh_eng_key.v \
	rtl/cbh/sk_cbh_eng_sha.v \
	rtl/cbh/sk_cbh_eng.v

CBH_SRC := \
	dv/unit/cbh/sk_cbh.vlt \
	$(CBH_POOL_RTL) \
	$(CBH_ENGINE_RTL) \
	dv/sva/sk_fifo_sva.sv \
	dv/sva/sk_bank_ram_sva.sv \
	dv/sva/sk_cbh_sva.sv \
	dv/unit/cbh/tb_cbh.sv

CBH_INC := rtl/include/sk_defs.vh rtl/include/sk_cbh_defs.vh rtl/include/sk_cbh_eng_defs.vh \
	rtl/include/sk_aes_func.vh rtl/include/sk_aes_tower.vh

CBH_VFLAGS := --binary --timing --assert -Wall -j 2 \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl/include --top-module tb_cbh

UNIT_TESTS += test-cbh

.PHONY: test-cbh lint-cbh

lint-cbh:
	@echo "cbh: lint of the pool, both directions"
	@for direction in 0 1; do \
	  $(VERILATOR) --lint-only -Wall -GDIRECTION=$$direction -Irtl/include $(LINT_VLT) \
	    dv/unit/cbh/sk_cbh.vlt $(CBH_POOL_RTL) $(CBH_ENGINE_RTL) \
	    --top-module sk_cbh || exit 1; \
	done

# Build the testbench for one direction
define cbh_build
	@echo "cbh: building $(1) testbench"
	@mkdir -p $(CBH_BUILD)
	@$(VERILATOR) $(CBH_VFLAGS) -GDIRECTION=$(2) --Mdir $(CBH_BUILD)/$(1) $(CBH_SRC) \
	  > $(CBH_BUILD)/$(1).log 2>&1 || { tail -40 $(CBH_BUILD)/$(1).log; exit 1; }
endef

$(CBH_BUILD)/egress/Vtb_cbh: $(CBH_SRC) $(CBH_INC)
	$(call cbh_build,egress,0)

$(CBH_BUILD)/ingress/Vtb_cbh: $(CBH_SRC) $(CBH_INC)
	$(call cbh_build,ingress,1)

# Make vectors, run both builds, then total the results
test-cbh: lint-cbh $(BUILD)/venv/.done $(CBH_BUILD)/egress/Vtb_cbh $(CBH_BUILD)/ingress/Vtb_cbh
	@rm -f $(CBH_BUILD)/run_*.log
	@for direction in 0 1; do \
	  build=$$( [ $$direction = 0 ] && echo egress || echo ingress ); \
	  for mode in mixed aes256 aes128; do \
	    count=$$( [ $$mode = mixed ] && echo $(CBH_PACKETS) || echo $(CBH_PERF_PACKETS) ); \
	    $(PY) dv/unit/cbh/cbh_vectors.py --direction $$direction --seed $(CBH_SEED) \
	      --count $$count --mode $$mode --out $(CBH_BUILD)/$${build}_$$mode.txt || exit 1; \
	  done; \
	  echo "cbh: running $$build"; \
	  $(CBH_BUILD)/$$build/Vtb_cbh +verilator+rand+reset+2 +verilator+seed+$(CBH_SEED) \
	    +mixed=$(CBH_BUILD)/$${build}_mixed.txt +perf256=$(CBH_BUILD)/$${build}_aes256.txt \
	    +perf128=$(CBH_BUILD)/$${build}_aes128.txt > $(CBH_BUILD)/run_$$build.log 2>&1 || true; \
	  sed -n 's/^cbh: //p' $(CBH_BUILD)/run_$$build.log | sed 's/^/cbh:   /'; \
	  grep -m 5 -i "assert\|error" $(CBH_BUILD)/run_$$build.log || true; \
	done
	@awk '/^cbh: [0-9]+ passed, [0-9]+ failed$$/ { pass += $$2; fail += $$4; runs++ } \
		END { if (runs != 2) fail++; \
		      printf "cbh: %d passed, %d failed\n", pass, fail; exit fail != 0 }' \
		$(CBH_BUILD)/run_*.log
