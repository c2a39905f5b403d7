# Ingress sequence unit test, at the product window and the proof window

SEQING_DIR   := dv/unit/seqing
SEQING_BUILD := $(BUILD)/seqing
SEQING_SEED  ?= 1
SEQING_WINS  := 1024 16
SEQING_RTL   := rtl/common/sk_ram_1r1w.v rtl/common/sk_fifo.v \
                rtl/common/sk_secded_enc.v rtl/common/sk_secded_dec.v rtl/seq/sk_seq_ing.v
SEQING_SVA   := dv/sva/sk_fifo_sva.sv dv/sva/sk_seq_ing_sva.sv
SEQING_VLT   := verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -Irtl/include --top-module tb_seq_ing \
                --timescale 1ns/1ps

UNIT_TESTS += test-seqing

.PHONY: test-seqing

# Build and run each window size, failing on a non-zero exit or a missing pass line
test-seqing:
	@mkdir -p $(SEQING_BUILD)
	@for win in $(SEQING_WINS); do \
	  echo "test-seqing: building tb_seq_ing with a window of $$win"; \
	  $(SEQING_VLT) -GWIN=$$win -Mdir $(SEQING_BUILD)/w$$win \
	    $(SEQING_RTL) $(SEQING_SVA) $(SEQING_DIR)/tb_seq_ing.sv \
	    > $(SEQING_BUILD)/w$$win.build.log 2>&1 \
	    || { cat $(SEQING_BUILD)/w$$win.build.log; exit 1; }; \
	  echo "test-seqing: running tb_seq_ing with a window of $$win"; \
	  $(SEQING_BUILD)/w$$win/Vtb_seq_ing +verilator+seed+$(SEQING_SEED) +verilator+rand+reset+2 \
	    | tee $(SEQING_BUILD)/w$$win.log; \
	  grep -q "^seqing: [0-9]* passed, 0 failed" $(SEQING_BUILD)/w$$win.log || exit 1; \
	done
