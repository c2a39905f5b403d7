# Gate-level simulation of the synthesized builds in Icarus

GLS_DIR := $(abspath $(BUILD))/gls
GLS_NETLIST_DIR ?= $(abspath $(BUILD))/synth
GLS_NETLIST_FILE ?= 1_2_yosys.v
GLS_TIMEOUT ?= 3600
GLS_MEMORY_MB ?= 11000
GLS_BUILDS ?= egress ingress
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS := $(wildcard dv/gls/fake*.v) dv/gls/sk_gls_sram.v dv/gls/sk_gls_regfile.v

gls_netlist = $(GLS_NETLIST_DIR)/$(1)/results/asap7/sk_$(1)_top/base/$(GLS_NETLIST_FILE)
gls_env = PY=$(PY) GLS_TIMEOUT=$(GLS_TIMEOUT) GLS_MEMORY_MB=$(GLS_MEMORY_MB)

.PHONY: gls gls-rtl

# Reset from X and one traffic test on each synthesized netlist
gls: $(addprefix gls-,$(GLS_BUILDS))
	@echo "gls: all builds passed"

gls-egress gls-ingress: gls-%: $(BUILD)/venv/.done
	@test -n "$$FLOW_HOME" || { echo "gls: $*: FAILED, FLOW_HOME is not set"; exit 1; }
	@test -f $(call gls_netlist,$*) || { echo "gls: $*: FAILED, no netlist $(call gls_netlist,$*)"; exit 1; }
	@echo "gls: $*: netlist $(call gls_netlist,$*)"
	@$(gls_env) bash dv/gls/gls_run.sh $* $(GLS_DIR)/$* $(GLS_MODELS) \
		$(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v $(call gls_netlist,$*)

# The same testbench on the RTL, as a check of the testbench itself. With
# GLS_RTL_MACROS=1 the RAM wrappers take their macro branch onto the models
# above.
GLS_RTL_MACROS ?= 0
GLS_RTL_EXTRA = $(if $(filter 1,$(GLS_RTL_MACROS)),$(wildcard rtl/common/sk_ram_macro_*.v) $(GLS_MODELS))

gls-rtl: $(addprefix gls-rtl-,$(GLS_BUILDS))
	@echo "gls-rtl: all builds passed"

gls-rtl-egress gls-rtl-ingress: gls-rtl-%: $(BUILD)/venv/.done
	@$(gls_env) $(if $(filter 1,$(GLS_RTL_MACROS)),GLS_DEFINES=-DSK_SYNTH_MACROS) \
		bash dv/gls/gls_run.sh $* $(GLS_DIR)/rtl_$* -Irtl/include -c rtl/$*.f $(GLS_RTL_EXTRA)
