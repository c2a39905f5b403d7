# Register block unit test, built once per direction

EVT_BUILD := $(BUILD)/evt
EVT_SEED ?= 1
EVT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -Irtl/include \
              --x-assign unique --x-initial unique
EVT_RUN := +verilator+seed+$(EVT_SEED) +verilator+rand+reset+2
EVT_INC := rtl/include/sk_defs.vh rtl/include/sk_regs.vh
EVT_SRC := rtl/common/sk_fifo.v rtl/common/sk_ram_1r1w.v rtl/evt/sk_evt.v \
           dv/sva/sk_fifo_sva.sv dv/sva/sk_evt_sva.sv dv/unit/evt/tb_evt.sv

UNIT_TESTS += test-evt

.PHONY: test-evt test-evt-egress test-evt-ingress

test-evt: test-evt-egress test-evt-ingress

test-evt-egress: $(EVT_BUILD)/egress/Vtb_evt
	@echo "test-evt: running tb_evt, egress ID"
	@status=0; $< $(EVT_RUN) > $(EVT_BUILD)/egress.log 2>&1 || status=$$?; \
	  cat $(EVT_BUILD)/egress.log; \
	  test $$status -eq 0 && grep -q "^evt: [0-9]* passed, 0 failed" $(EVT_BUILD)/egress.log

test-evt-ingress: $(EVT_BUILD)/ingress/Vtb_evt
	@echo "test-evt: running tb_evt, ingress ID"
	@status=0; $< $(EVT_RUN) > $(EVT_BUILD)/ingress.log 2>&1 || status=$$?; \
	  cat $(EVT_BUILD)/ingress.log; \
	  test $$status -eq 0 && grep -q "^evt: [0-9]* passed, 0 failed" $(EVT_BUILD)/ingress.log

$(EVT_BUILD)/egress/Vtb_evt: $(EVT_SRC) $(EVT_INC)
	@echo "test-evt: building tb_evt, egress ID"
	@mkdir -p $(EVT_BUILD)
	@verilator $(EVT_VFLAGS) --top-module tb_evt -GDIRECTION=0 -Mdir $(EVT_BUILD)/egress $(EVT_SRC) \
	  > $(EVT_BUILD)/egress.build.log 2>&1 || (cat $(EVT_BUILD)/egress.build.log; exit 1)

$(EVT_BUILD)/ingress/Vtb_evt: $(EVT_SRC) $(EVT_INC)
	@echo "test-evt: building tb_evt, ingress ID"
	@mkdir -p $(EVT_BUILD)
	@verilator $(EVT_VFLAGS) --top-module tb_evt -GDIRECTION=1 -Mdir $(EVT_BUILD)/ingress $(EVT_SRC) \
	  > $(EVT_BUILD)/ingress.build.log 2>&1 || (cat $(EVT_BUILD)/ingress.build.log; exit 1)
