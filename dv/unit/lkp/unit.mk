# SA table unit test

LKP_UNIT_DIR   := dv/unit/lkp
LKP_UNIT_BUILD := $(BUILD)/lkp
LKP_UNIT_RTL   := rtl/common/sk_ram_sp.v rtl/common/sk_fifo.v rtl/lkp/sk_lkp.v
LKP_UNIT_SVA   := dv/sva/sk_fifo_sva.sv dv/sva/sk_lkp_sva.sv
LKP_UNIT_TB    := $(LKP_UNIT_DIR)/tb_lkp.sv
LKP_UNIT_VLT   := verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique -Irtl/include -Irtl/common

UNIT_TESTS += test-lkp

.PHONY: test-lkp

# Build, run, and fail on a non-zero exit or a missing pass line
test-lkp:
	@echo "test-lkp: building tb_lkp"
	@mkdir -p $(LKP_UNIT_BUILD)
	@$(LKP_UNIT_VLT) --top-module tb_lkp -Mdir $(LKP_UNIT_BUILD)/tb_lkp \
	  $(LKP_UNIT_RTL) $(LKP_UNIT_SVA) $(LKP_UNIT_TB) \
	  > $(LKP_UNIT_BUILD)/tb_lkp.build.log 2>&1 \
	  || (cat $(LKP_UNIT_BUILD)/tb_lkp.build.log; exit 1)
	@echo "test-lkp: running tb_lkp"
	@status=0; $(LKP_UNIT_BUILD)/tb_lkp/Vtb_lkp +verilator+seed+1 +verilator+rand+reset+2 \
	  > $(LKP_UNIT_BUILD)/tb_lkp.log 2>&1 || status=$$?; \
	  cat $(LKP_UNIT_BUILD)/tb_lkp.log; \
	  test $$status -eq 0 && grep -q "^lkp: [0-9]* passed, 0 failed" $(LKP_UNIT_BUILD)/tb_lkp.log
