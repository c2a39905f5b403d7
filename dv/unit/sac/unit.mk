# SA cache unit test

SAC_UNIT_DIR   := dv/unit/sac
SAC_UNIT_BUILD := $(BUILD)/sac
SAC_UNIT_RTL   := rtl/common/sk_ram_sp.v rtl/common/sk_ram_1r1w.v rtl/common/sk_fifo.v \
                  rtl/common/sk_secded_enc.v rtl/common/sk_secded_dec.v \
                  rtl/common/sk_sha256_round.v rtl/sac/sk_sac_hmac.v \
                  rtl/sac/sk_sac_fill.v rtl/sac/sk_sac_mem.v rtl/seq/sk_seq.v rtl/seq/sk_seq_ing.v \
                  rtl/sac/sk_sac_dispatch.v rtl/sac/sk_sac_cmd.v \
                  rtl/sac/sk_sac_plru.v rtl/sac/sk_sac_lookup.v rtl/sac/sk_sac_park.v \
                  rtl/sac/sk_sac_refetch.v rtl/sac/sk_sac_lines.v rtl/sac/sk_sac_ctl.v \
                  rtl/sac/sk_sac.v rtl/evt/sk_evt.v
SAC_UNIT_SVA   := dv/sva/sk_fifo_sva.sv $(wildcard dv/sva/sk_sac_mem_sva.sv) \
                  dv/sva/sk_sac_hmac_sva.sv \
                  dv/sva/sk_sac_ctl_sva.sv dv/sva/sk_sac_refetch_sva.sv dv/sva/sk_sac_cmd_sva.sv \
                  dv/sva/sk_sac_lookup_sva.sv dv/sva/sk_seq_sva.sv \
                  $(wildcard dv/sva/sk_seq_ing_sva.sv)
SAC_UNIT_TB    := $(SAC_UNIT_DIR)/sac_if.sv $(SAC_UNIT_DIR)/sac_tb_pkg.sv $(SAC_UNIT_DIR)/tb_sac.sv
SAC_UNIT_VLT   := verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique -Irtl/include -Irtl/common

UNIT_TESTS += test-sac

.PHONY: test-sac

# Build, run, and fail on a non-zero exit or a missing pass line
test-sac:
	@echo "test-sac: building tb_sac_cmd"
	@mkdir -p $(SAC_UNIT_BUILD)
	@$(SAC_UNIT_VLT) --top-module tb_sac_cmd -Mdir $(SAC_UNIT_BUILD)/tb_sac_cmd \
	  rtl/sac/sk_sac_cmd.v $(SAC_UNIT_DIR)/tb_sac_cmd.sv \
	  > $(SAC_UNIT_BUILD)/tb_sac_cmd.build.log 2>&1 \
	  || (cat $(SAC_UNIT_BUILD)/tb_sac_cmd.build.log; exit 1)
	@echo "test-sac: running tb_sac_cmd"
	@$(SAC_UNIT_BUILD)/tb_sac_cmd/Vtb_sac_cmd +verilator+seed+1 +verilator+rand+reset+2 \
	  > $(SAC_UNIT_BUILD)/tb_sac_cmd.log 2>&1; \
	  status=$$?; cat $(SAC_UNIT_BUILD)/tb_sac_cmd.log; \
	  test $$status -eq 0 && grep -q "^sac_cmd: [0-9]* passed, 0 failed" $(SAC_UNIT_BUILD)/tb_sac_cmd.log
	@echo "test-sac: building tb_sac"
	@$(SAC_UNIT_VLT) --top-module tb_sac -Mdir $(SAC_UNIT_BUILD)/tb_sac \
	  $(SAC_UNIT_RTL) $(SAC_UNIT_SVA) $(SAC_UNIT_TB) \
	  > $(SAC_UNIT_BUILD)/tb_sac.build.log 2>&1 \
	  || (cat $(SAC_UNIT_BUILD)/tb_sac.build.log; exit 1)
	@echo "test-sac: running tb_sac"
	@$(SAC_UNIT_BUILD)/tb_sac/Vtb_sac +verilator+seed+1 +verilator+rand+reset+2 > $(SAC_UNIT_BUILD)/tb_sac.log 2>&1; \
	  status=$$?; cat $(SAC_UNIT_BUILD)/tb_sac.log; \
	  test $$status -eq 0 && grep -q "^sac: [0-9]* passed, 0 failed" $(SAC_UNIT_BUILD)/tb_sac.log
	@echo "test-sac: building tb_sac_ing"
	@$(SAC_UNIT_VLT) --top-module tb_sac_ing -Mdir $(SAC_UNIT_BUILD)/tb_sac_ing \
	  $(SAC_UNIT_RTL) $(SAC_UNIT_SVA) $(SAC_UNIT_DIR)/sac_if.sv $(SAC_UNIT_DIR)/sac_tb_pkg.sv \
	  $(SAC_UNIT_DIR)/tb_sac_ing.sv > $(SAC_UNIT_BUILD)/tb_sac_ing.build.log 2>&1 \
	  || (cat $(SAC_UNIT_BUILD)/tb_sac_ing.build.log; exit 1)
	@echo "test-sac: running tb_sac_ing"
	@$(SAC_UNIT_BUILD)/tb_sac_ing/Vtb_sac_ing +verilator+seed+1 +verilator+rand+reset+2 \
	  > $(SAC_UNIT_BUILD)/tb_sac_ing.log 2>&1; \
	  status=$$?; cat $(SAC_UNIT_BUILD)/tb_sac_ing.log; \
	  test $$status -eq 0 && grep -q "^sac_ing: [0-9]* passed, 0 failed" $(SAC_UNIT_BUILD)/tb_sac_ing.log
