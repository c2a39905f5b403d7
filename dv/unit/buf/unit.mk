# Packet store unit test

LIB_BUF_DIR   := dv/unit/buf
LIB_BUF_BUILD := build/lib/buf
LIB_BUF_SRC   := $(LIB_BUF_DIR)/lint.vlt rtl/common/sk_ram_sp.v rtl/common/sk_fifo.v \
                 rtl/common/sk_bank_ram.v rtl/buf/sk_buf_free.v rtl/buf/sk_buf_rd.v \
                 rtl/buf/sk_buf.v dv/sva/sk_fifo_sva.sv dv/sva/sk_bank_ram_sva.sv \
                 dv/sva/sk_buf_sva.sv $(LIB_BUF_DIR)/tb_buf.sv

UNIT_TESTS += test-buf

.PHONY: test-buf

# SYNCASYNCNET is waived because the bound checkers sample rst_n in
# disable iff while the RTL uses it as an asynchronous reset.
test-buf:
	@echo "test-buf: building tb_buf"
	@mkdir -p $(LIB_BUF_BUILD)
	@verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j 2 -Irtl/include \
	  --top-module tb_buf -Mdir $(LIB_BUF_BUILD)/tb_buf $(LIB_BUF_SRC) \
	  > $(LIB_BUF_BUILD)/tb_buf.build.log 2>&1 \
	  || (cat $(LIB_BUF_BUILD)/tb_buf.build.log; exit 1)
	@echo "test-buf: running tb_buf"
	@status=0; $(LIB_BUF_BUILD)/tb_buf/Vtb_buf > $(LIB_BUF_BUILD)/tb_buf.log 2>&1 || status=$$?; \
	  cat $(LIB_BUF_BUILD)/tb_buf.log; \
	  test $$status -eq 0 && grep -q "^buf: [0-9]* passed, 0 failed" $(LIB_BUF_BUILD)/tb_buf.log
