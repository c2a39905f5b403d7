# Synthesis and timing on ASAP7 through the reference flow

SYN_DIR := $(abspath $(BUILD))/synth
SYN_RTL ?= $(abspath rtl)
SYN_CORES ?= 2
SYN_BUILDS ?= egress $(if $(wildcard rtl/ingress.f),ingress)

# Call the flow for one build, clear of this make's flags
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	make --no-print-directory -C "$$FLOW_HOME" \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(SYN_DIR)/$(1) \
	SK_RTL=$(SYN_RTL) SK_FLIST=$(SYN_RTL)/$(1).f SK_TOP=sk_$(1)_top \
	NUM_CORES=$(SYN_CORES)

# Slow-corner timing of the synthesized netlist
define SYN_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set rpt $$::env(REPORTS_DIR)/sk_timing.rpt
file delete $$rpt
proc sk_section {rpt name} {
  set out [open $$rpt a]
  puts $$out "### $$name"
  close $$out
}
puts "sta: worst and total slack"
sk_section $$rpt setup
report_worst_slack -max -digits 1 >> $$rpt
sk_section $$rpt wns
report_wns -digits 1 >> $$rpt
sk_section $$rpt tns
report_tns -digits 1 >> $$rpt
sk_section $$rpt hold
report_worst_slack -min -digits 1 >> $$rpt
sk_section $$rpt hold_path
report_checks -path_delay min -group_path_count 1 -digits 1 >> $$rpt
puts "sta: 20 worst setup paths"
sk_section $$rpt paths
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout} -digits 1 >> $$rpt
sk_section $$rpt end
endef
export SYN_STA_TCL

.PHONY: synth synth-report

# Summarize every build, failing on a missing report
syn_report = for build in $(SYN_BUILDS); do \
	  python3 syn/report.py $(SYN_DIR)/$$build/reports/asap7/sk_$${build}_top/base sk_$${build}_top || exit 1; \
	done

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for build in $(SYN_BUILDS); do \
	  echo "synth: $$build: yosys with slang, ASAP7 macros, slow corner"; \
	  mkdir -p $(SYN_DIR)/$$build; \
	  $(call syn_flow,$${build}) clean_synth > $(SYN_DIR)/$$build/clean.log; \
	  $(call syn_flow,$${build}) synth > $(SYN_DIR)/$$build/synth.log 2>&1 \
	    || { tail -n 30 $(SYN_DIR)/$$build/synth.log; echo "synth: $$build: synthesis failed"; exit 1; }; \
	  echo "synth: $$build: static timing"; \
	  echo "$$SYN_STA_TCL" > $(SYN_DIR)/$$build/sta.tcl; \
	  $(call syn_flow,$${build}) run RUN_SCRIPT=$(SYN_DIR)/$$build/sta.tcl RUN_LOG_NAME_STEM=sk_sta \
	    > $(SYN_DIR)/$$build/sta.log 2>&1 \
	    || { tail -n 30 $(SYN_DIR)/$$build/sta.log; echo "synth: $$build: timing failed"; exit 1; }; \
	done
	@$(syn_report)

synth-report:
	@$(syn_report)
