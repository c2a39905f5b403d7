# Back editor unit test

BACK_BUILD := $(BUILD)/back
BACK_SEED ?= 1

BACK_SRC := \
	rtl/common/sk_fifo.v \
	rtl/common/sk_ram_sp.v \
	rtl/common/sk_ram_1r1w.v \
	rtl/common/sk_bank_ram.v \
	rtl/frm/sk_frm_back_hdr.v \
	rtl/frm/sk_frm_back_emit.v \
	rtl/frm/sk_frm_back_merge.v \
	rtl/frm/sk_frm_back_disp.v \
	rtl/frm/sk_frm_back.v \
	dv/sva/sk_fifo_sva.sv \
	dv/sva/sk_bank_ram_sva.sv \
	dv/sva/sk_frm_back_sva.sv \
	dv/sva/sk_frm_back_disp_sva.sv \
	dv/unit/back/tb_frm_back.sv

# Testbench warnings do not stop the build, the lint target covers the RTL
BACK_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include --top-module tb_frm_back --timescale 1ns/1ps -CFLAGS -O1

UNIT_TESTS += test-back

.PHONY: test-back

$(BACK_BUILD)/Vtb_frm_back: $(BACK_SRC)
	@echo "back: building tb_frm_back"
	@mkdir -p $(BACK_BUILD)
	verilator $(BACK_VFLAGS) --Mdir $(BACK_BUILD) $(BACK_SRC) > $(BACK_BUILD)/build.log 2>&1 \
		|| (cat $(BACK_BUILD)/build.log; exit 1)

test-back: $(BACK_BUILD)/Vtb_frm_back
	$< +verilator+seed+$(BACK_SEED) +verilator+rand+reset+2 | tee $(BACK_BUILD)/run.log
	@grep -q "^back: [0-9]* passed, 0 failed" $(BACK_BUILD)/run.log
