# Common library unit tests

LIB_COMMON_DIR   := dv/unit/common
LIB_COMMON_BUILD := build/lib/common
LIB_COMMON_TESTS := secded aes aes_round gf128 gf128_mul fifo bank_ram ram_1r1w ram_read
# SYNCASYNCNET is waived because the bound checkers sample rst_n in
# disable iff while the RTL uses it as an asynchronous reset.
LIB_VERILATOR    := verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j 2 \
                    -Irtl/include -Idv/include -Irtl/common -I$(LIB_COMMON_DIR)

LIB_COMMON_SRC_secded   := rtl/common/sk_secded_enc.v rtl/common/sk_secded_dec.v
LIB_COMMON_SRC_aes      := $(LIB_COMMON_DIR)/aes_iter.v
LIB_COMMON_SRC_gf128    :=
LIB_COMMON_SRC_aes_round := rtl/common/sk_aes_sbox.v rtl/common/sk_aes_round.v \
                            rtl/common/sk_aes_key_step.v
LIB_COMMON_SRC_gf128_mul := rtl/common/sk_gf128_mul.v
LIB_COMMON_SRC_ram_1r1w := rtl/common/sk_ram_1r1w.v rtl/common/sk_rst_sync.v
LIB_COMMON_SRC_fifo     := rtl/common/sk_fifo.v dv/sva/sk_fifo_sva.sv \
                           $(LIB_COMMON_DIR)/fifo_test.sv
LIB_COMMON_SRC_bank_ram := rtl/common/sk_ram_sp.v rtl/common/sk_bank_ram.v \
                           dv/sva/sk_bank_ram_sva.sv $(LIB_COMMON_DIR)/bank_ram_test.sv
LIB_COMMON_SRC_ram_read := rtl/common/sk_ram_sp.v rtl/common/sk_ram_1r1w.v \
                           rtl/common/sk_bank_ram.v dv/sva/sk_bank_ram_sva.sv

UNIT_TESTS += test-common

.PHONY: test-common $(addprefix test-common-,$(LIB_COMMON_TESTS))

test-common: $(addprefix test-common-,$(LIB_COMMON_TESTS))
	@echo "test-common: $(words $(LIB_COMMON_TESTS)) passed, 0 failed"

# Build and run one test, failing on a non-zero exit or a missing pass line
$(addprefix test-common-,$(LIB_COMMON_TESTS)): test-common-%:
	@echo "test-common: building tb_$*"
	@mkdir -p $(LIB_COMMON_BUILD)
	@$(LIB_VERILATOR) --top-module tb_$* -Mdir $(LIB_COMMON_BUILD)/tb_$* \
	  $(LIB_COMMON_SRC_$*) $(LIB_COMMON_DIR)/tb_$*.sv \
	  > $(LIB_COMMON_BUILD)/tb_$*.build.log 2>&1 \
	  || (cat $(LIB_COMMON_BUILD)/tb_$*.build.log; exit 1)
	@echo "test-common: running tb_$*"
	@status=0; $(LIB_COMMON_BUILD)/tb_$*/Vtb_$* > $(LIB_COMMON_BUILD)/tb_$*.log 2>&1 || status=$$?; \
	  cat $(LIB_COMMON_BUILD)/tb_$*.log; \
	  test $$status -eq 0 && grep -q "^$*: [0-9]* passed, 0 failed" $(LIB_COMMON_BUILD)/tb_$*.log

# Unbounded read-after-write proof of the banked RAM at 8 words by 1 bit,
# run by make formal
FORMAL_RUNS += $(LIB_COMMON_DIR)/formal/sk_bank_ram.sby
