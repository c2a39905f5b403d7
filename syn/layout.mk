# Unit layout on ASAP7 through the reference flow

LAY_DIR := $(abspath $(BUILD))/layout
LAYOUT_UNIT ?= sk_lkp
LAY_CORES ?= 3
LAY_UNITS = $(basename $(notdir $(wildcard syn/layout/*.mk)))

# Call the flow for one unit, clear of this make's flags
lay_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	make --no-print-directory -C "$$FLOW_HOME" \
	DESIGN_CONFIG=$(abspath syn/layout/$(1).mk) \
	WORK_HOME=$(LAY_DIR)/$(1) \
	NUM_CORES=$(LAY_CORES)

lay_reports = $(LAY_DIR)/$(1)/reports/asap7/$(1)/base

# Flow steps, each with its own log
LAY_STEPS = synth floorplan place cts route do-finish

.PHONY: layout layout-timing layout-report

layout:
	@test -n "$$FLOW_HOME" || { echo "layout: FLOW_HOME is not set"; exit 1; }
	@test -f syn/layout/$(LAYOUT_UNIT).mk || { echo "layout: no syn/layout/$(LAYOUT_UNIT).mk"; exit 1; }
	@mkdir -p $(LAY_DIR)/$(LAYOUT_UNIT)
	@start=$$(date +%s); \
	for step in $(LAY_STEPS); do \
	  echo "layout: $(LAYOUT_UNIT): $$step"; \
	  $(call lay_flow,$(LAYOUT_UNIT)) $$step > $(LAY_DIR)/$(LAYOUT_UNIT)/$$step.log 2>&1 \
	    || { tail -n 30 $(LAY_DIR)/$(LAYOUT_UNIT)/$$step.log; echo "layout: $(LAYOUT_UNIT): $$step failed"; exit 1; }; \
	  echo "layout: $(LAYOUT_UNIT): $$step done after $$(( $$(date +%s) - start )) s"; \
	done
	@$(MAKE) --no-print-directory layout-timing LAYOUT_UNIT=$(LAYOUT_UNIT)

# Time the routed unit at both corners and summarize it
layout-timing:
	@echo "layout: $(LAYOUT_UNIT): timing at both corners"
	@$(call lay_flow,$(LAYOUT_UNIT)) run RUN_SCRIPT=$(abspath syn/layout_sta.tcl) RUN_LOG_NAME_STEM=sk_layout_sta \
	  > $(LAY_DIR)/$(LAYOUT_UNIT)/sta.log 2>&1 \
	  || { tail -n 30 $(LAY_DIR)/$(LAYOUT_UNIT)/sta.log; echo "layout: $(LAYOUT_UNIT): timing failed"; exit 1; }
	@python3 syn/layout_report.py $(call lay_reports,$(LAYOUT_UNIT)) $(LAYOUT_UNIT)

# Summarize every unit that has been laid out, failing on a missing report
layout-report:
	@fail=0; for unit in $(LAY_UNITS); do \
	  python3 syn/layout_report.py $(LAY_DIR)/$${unit}/reports/asap7/$${unit}/base $${unit} || fail=1; \
	done; exit $$fail
