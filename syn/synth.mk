# Synthesis and timing on ASAP7 through the reference flow

SYN_DIR := $(abspath $(BUILD))/synth
SYN_RTL ?= $(abspath rtl)
SYN_CORES ?= 2
SYN_BUILDS ?= egress $(if $(wildcard rtl/ingress.f),ingress)

# One module of a build as its own top, for make synth-unit
SYN_UNIT ?= sk_gcm_aes
SYN_UNIT_LIST ?= egress

# Call the flow for one run (name, file list, top), clear of this make's flags
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	make --no-print-directory -C "$$FLOW_HOME" \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(SYN_DIR)/$(1) \
	SK_RTL=$(SYN_RTL) SK_FLIST=$(SYN_RTL)/$(2).f SK_TOP=$(3) \
	NUM_CORES=$(SYN_CORES)

# Slow-corner timing of the synthesized netlist
define SYN_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0

# Leave out the paths launched by the reset synchronizer. Before placement
# its output is one unbuffered net to every flop, so the slack of the data
# pins behind it means nothing until layout has buffered the reset tree.
set reset_sources [get_cells -quiet -hierarchical *rst_sync*]
puts "sta: [llength $$reset_sources] reset synchronizer flops left out"
if {[llength $$reset_sources] > 0} {
  set_false_path -from $$reset_sources
}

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
sk_section $$rpt failing
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1 >> $$rpt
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

# Run synthesis and timing for one run (name, file list, top). The slang
# reader gives every instance its own module, so identical instances (the
# AES rounds, the CBC engines) are merged again before synthesis, and each
# is mapped once.
syn_run = echo "synth: $(1): yosys with slang, ASAP7 macros, slow corner"; \
	mkdir -p $(SYN_DIR)/$(1); \
	$(call syn_flow,$(1),$(2),$(3)) clean_synth > $(SYN_DIR)/$(1)/clean.log; \
	$(call syn_flow,$(1),$(2),$(3)) do-yosys-canonicalize > $(SYN_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$(1)/synth.log; echo "synth: $(1): reading the RTL failed"; exit 1; }; \
	python3 syn/dedup.py $(SYN_DIR)/$(1)/results/asap7/$(3)/base/1_1_yosys_canonicalize.rtlil \
	  || { echo "synth: $(1): merging identical modules failed"; exit 1; }; \
	$(call syn_flow,$(1),$(2),$(3)) synth >> $(SYN_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$(1)/synth.log; echo "synth: $(1): synthesis failed"; exit 1; }; \
	$(call syn_sta,$(1),$(2),$(3))

# Time the synthesized netlist of one run
syn_sta = echo "synth: $(1): static timing"; \
	echo "$$SYN_STA_TCL" > $(SYN_DIR)/$(1)/sta.tcl; \
	$(call syn_flow,$(1),$(2),$(3)) run RUN_SCRIPT=$(SYN_DIR)/$(1)/sta.tcl RUN_LOG_NAME_STEM=sk_sta \
	  > $(SYN_DIR)/$(1)/sta.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$(1)/sta.log; echo "synth: $(1): timing failed"; exit 1; }

syn_reports = $(SYN_DIR)/$(1)/reports/asap7/$(2)/base

.PHONY: synth synth-timing synth-report synth-unit

# Synthesize the builds side by side, each on its own Yosys process
synth: $(addprefix synth-build-,$(SYN_BUILDS))
	@$(MAKE) --no-print-directory synth-report

synth-build-%:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@start=$$(date +%s); \
	$(call syn_run,$*,$*,sk_$*_top); \
	echo "synth: $*: finished in $$(( $$(date +%s) - start )) s"

# Time the netlists of the last synthesis again
synth-timing:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for build in $(SYN_BUILDS); do \
	  $(call syn_sta,$${build},$${build},sk_$${build}_top); \
	done
	@$(MAKE) --no-print-directory synth-report

# Summarize every build, failing on a missing report
synth-report:
	@fail=0; for build in $(SYN_BUILDS); do \
	  python3 syn/report.py $(call syn_reports,$${build},sk_$${build}_top) sk_$${build}_top || fail=1; \
	done; exit $$fail

# Synthesize and time one module of a build, for example make synth-unit SYN_UNIT=sk_gcm_ghash
synth-unit:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@$(call syn_run,$(SYN_UNIT),$(SYN_UNIT_LIST),$(SYN_UNIT))
	@python3 syn/report.py $(call syn_reports,$(SYN_UNIT),$(SYN_UNIT)) $(SYN_UNIT)
