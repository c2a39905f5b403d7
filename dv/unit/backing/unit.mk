# Ingress back editor unit test

BACKING_BUILD := $(BUILD)/backing
BACKING_SEED ?= 1

BACKING_SRC := \
	rtl/common/sk_fifo.v \
	rtl/common/sk_ram_sp.v \
	rtl/common/sk_ram_1r1w.v \
	rtl/common/sk_bank_ram.v \
	rtl/frm/sk_frm_back_ing_chk.v \
	rtl/frm/sk_frm_back_ing_emit.v \
	rtl/frm/sk_frm_back_ing_rel.v \
	rtl/frm/sk_frm_back_ing_jobs.v \
	rtl/frm/sk_frm_back_disp.v \
	rtl/frm/sk_frm_back_ing.v \
	dv/sva/sk_fifo_sva.sv \
	dv/sva/sk_bank_ram_sva.sv \
	dv/sva/sk_frm_back_ing_sva.sv \
	dv/sva/sk_frm_back_disp_sva.sv \
	dv/unit/backing/tb_frm_back_ing.sv

BACKING_INC := rtl/include/sk_defs.vh rtl/include/sk_frm_back_ing_defs.vh

# Testbench warnings do not stop the build, the lint target covers the RTL
BACKING_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -Irtl/include --top-module tb_frm_back_ing \
	--timescale 1ns/1ps -CFLAGS -O1

UNIT_TESTS += test-backing

.PHONY: test-backing

$(BACKING_BUILD)/Vtb_frm_back_ing: $(BACKING_SRC) $(BACKING_INC)
	@echo "test-backing: building tb_frm_back_ing"
	@mkdir -p $(BACKING_BUILD)
	@verilator $(BACKING_VFLAGS) --Mdir $(BACKING_BUILD) $(BACKING_SRC) \
	  > $(BACKING_BUILD)/build.log 2>&1 || (cat $(BACKING_BUILD)/build.log; exit 1)

# Run, and fail on a non-zero exit or a missing pass line
test-backing: $(BACKING_BUILD)/Vtb_frm_back_ing
	@echo "test-backing: running tb_frm_back_ing"
	@status=0; $< +seed=$(BACKING_SEED) +verilator+seed+$(BACKING_SEED) +verilator+rand+reset+2 \
	  > $(BACKING_BUILD)/run.log 2>&1 || status=$$?; \
	  cat $(BACKING_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q "^backing: [0-9]* passed, 0 failed" $(BACKING_BUILD)/run.log
