# Ingress front editor and GCM unit test

FRONTING_BUILD := $(BUILD)/fronting
FRONTING_SEED ?= 1

FRONTING_RTL := \
	rtl/common/sk_aes_sbox.v \
	rtl/common/sk_aes_round.v \
	rtl/common/sk_gf128_mul.v \
	rtl/common/sk_fifo.v \
	rtl/common/sk_ram_1r1w.v \
	rtl/gcm/sk_gcm_ctr.v \
	rtl/gcm/sk_gcm_aes.v \
	rtl/gcm/sk_gcm_rfifo.v \
	rtl/gcm/sk_gcm_xor.v \
	rtl/gcm/sk_gcm_ghash.v \
	rtl/gcm/sk_gcm.v \
	rtl/frm/sk_frm_front_ing.v

FRONTING_SRC := \
	$(FRONTING_RTL) \
	dv/sva/sk_fifo_sva.sv \
	dv/sva/sk_gcm_rfifo_sva.sv \
	dv/sva/sk_gcm_sva.sv \
	dv/sva/sk_frm_front_ing_sva.sv \
	dv/unit/fronting/tb_fronting.sv \
	dv/unit/fronting/fronting_dpi.c

FRONTING_INC := rtl/include/sk_defs.vh rtl/include/sk_gcm_defs.vh rtl/include/sk_aes_func.vh

# Testbench warnings do not stop the build, lint-fronting covers the RTL
FRONTING_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -Irtl/include --top-module tb_fronting \
	--timescale 1ns/1ps -CFLAGS "-O1 -Wno-deprecated-declarations" -LDFLAGS -lcrypto

UNIT_TESTS += test-fronting

.PHONY: test-fronting lint-fronting

lint-fronting:
	@echo "test-fronting: lint of sk_frm_front_ing"
	@$(VERILATOR) --lint-only -Wall -Irtl/include $(LINT_VLT) \
	  rtl/common/sk_fifo.v rtl/frm/sk_frm_front_ing.v --top-module sk_frm_front_ing

$(FRONTING_BUILD)/Vtb_fronting: $(FRONTING_SRC) $(FRONTING_INC)
	@echo "test-fronting: building tb_fronting"
	@mkdir -p $(FRONTING_BUILD)
	@$(VERILATOR) $(FRONTING_VFLAGS) --Mdir $(FRONTING_BUILD) $(FRONTING_SRC) \
	  > $(FRONTING_BUILD)/build.log 2>&1 || (tail -40 $(FRONTING_BUILD)/build.log; exit 1)

# Run, and fail on a non-zero exit or a missing pass line. The shell's
# pipefail carries the exit status through tee.
test-fronting: lint-fronting $(FRONTING_BUILD)/Vtb_fronting
	@echo "test-fronting: running tb_fronting"
	@$(FRONTING_BUILD)/Vtb_fronting +verilator+seed+$(FRONTING_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(FRONTING_BUILD)/run.log
	@grep -q "^fronting: [0-9]* passed, 0 failed" $(FRONTING_BUILD)/run.log
