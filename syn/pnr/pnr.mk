# Unit layout of both builds on ASAP7 through the reference flow

PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 2
PNR_JOBS ?= $(shell n=$$(( $$(nproc) / 2 )); m=$$(awk '/MemTotal/ {print int($$2 / 6291456)}' /proc/meminfo); \
	[ $$n -gt $$m ] && n=$$m; [ $$n -lt 1 ] && n=1; echo $$n)
PNR_TABLE := syn/pnr/units.tsv

# Units as build/unit. Each row gives the units laid out before it and kept
# as macros in it ("-" for none), then the unit's parameters.
PNR_UNITS := $(shell awk '!/^\#/ && NF >= 3 {print $$1 "/" $$2}' $(PNR_TABLE))
pnr_field = $(shell awk -v b=$(1) -v u=$(2) '$$1 == b && $$2 == u {print $$$(3)}' $(PNR_TABLE))
pnr_params = $(shell awk -v b=$(1) -v u=$(2) '$$1 == b && $$2 == u {$$1 = $$2 = $$3 = ""; print}' $(PNR_TABLE))
pnr_build = $(firstword $(subst /, ,$(1)))
pnr_unit = $(lastword $(subst /, ,$(1)))
pnr_blocks = $(filter-out -,$(subst $(comma), ,$(call pnr_field,$(call pnr_build,$(1)),$(call pnr_unit,$(1)),3)))
comma := ,

# Call the flow for one unit, clear of this make's flags
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	make --no-print-directory -C "$(FLOW_HOME)" \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	WORK_HOME=$(PNR_DIR)/$(1) \
	SK_BUILD=$(call pnr_build,$(1)) SK_UNIT=$(call pnr_unit,$(1)) \
	SK_BLOCKS="$(call pnr_blocks,$(1))" SK_BLOCK_HOME=$(PNR_DIR)/$(call pnr_build,$(1)) \
	SK_PARAMS="$(strip $(call pnr_params,$(call pnr_build,$(1)),$(call pnr_unit,$(1))))" \
	SK_RTL=$(abspath rtl) NUM_CORES=$(PNR_CORES)

PNR_STEPS = synth floorplan place cts route do-finish

# Sources of every layout, so that a change runs the units again
PNR_SOURCES = $(PNR_TABLE) syn/config.mk $(filter-out $(PNR_TABLE),$(wildcard syn/pnr/*)) \
	$(filter-out +%,$(shell cat rtl/egress.f rtl/ingress.f)) $(wildcard rtl/include/*.vh) \
	rtl/common/sk_ram_macro_sp.v rtl/common/sk_ram_macro_sp_cell.v \
	rtl/common/sk_ram_macro_1r1w.v rtl/common/sk_ram_macro_1r1w_cell.v

.PHONY: pnr pnr-units pnr-report pnr-unit

# Lay out every unit, then simulate the synthesized builds
pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units || fail=1; \
	$(MAKE) --no-print-directory pnr-report || fail=1; \
	$(MAKE) --no-print-directory gls || fail=1; \
	exit $$fail

pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/pnr.done)

# One unit and the units it keeps as macros: make pnr-unit PNR_UNIT=ingress/sk_lkp
pnr-unit: $(PNR_DIR)/$(PNR_UNIT)/pnr.done

# Lay out a unit after the units it holds as macros, check it against its
# limits and write its abstract for the units above it
define pnr_rule
$(PNR_DIR)/$(1)/pnr.done: $(PNR_SOURCES) $(foreach block,$(call pnr_blocks,$(1)),$(PNR_DIR)/$(call pnr_build,$(1))/$(block)/pnr.done)
	@rm -f $$@
	@$(if $(filter synth,$(firstword $(PNR_STEPS))),rm -rf $$(@D);) mkdir -p $$(@D)
	@start=$$$$(date +%s); \
	for step in $(PNR_STEPS); do \
	  echo "pnr: $(1): $$$$step"; \
	  $(call pnr_flow,$(1)) $$$$step > $$(@D)/$$$$step.log 2>&1 \
	    || { tail -n 20 $$(@D)/$$$$step.log; echo "pnr: $(1): $$$$step failed"; exit 1; }; \
	  echo "pnr: $(1): $$$$step done after $$$$(( $$$$(date +%s) - start )) s"; \
	done; \
	echo "pnr: $(1): checks at both corners"; \
	$(call pnr_flow,$(1)) run RUN_SCRIPT=$(abspath syn/pnr/sta.tcl) RUN_LOG_NAME_STEM=sk_pnr_sta \
	  > $$(@D)/sta.log 2>&1 \
	  || { tail -n 20 $$(@D)/sta.log; echo "pnr: $(1): checks failed to run"; exit 1; }; \
	python3 syn/pnr/report.py $(PNR_DIR)/$(1)/reports/asap7/$(call pnr_unit,$(1))/base $(1) \
	  || { echo "pnr: $(1): layout misses its limits"; exit 1; }; \
	$(call pnr_flow,$(1)) do-generate_abstract > $$(@D)/abstract.log 2>&1 \
	  || { tail -n 20 $$(@D)/abstract.log; echo "pnr: $(1): abstract failed"; exit 1; }; \
	echo "pnr: $(1): passed after $$$$(( $$$$(date +%s) - start )) s"; \
	touch $$@
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rule,$(unit))))

# Summarize every unit, failing on a missing, stale or failing one
pnr-report:
	@fail=0; for unit in $(PNR_UNITS); do \
	  test -f $(PNR_DIR)/$${unit}/pnr.done || { echo "pnr: $${unit} has not passed"; fail=1; }; \
	  python3 syn/pnr/report.py $(PNR_DIR)/$${unit}/reports/asap7/$${unit#*/}/base $${unit} || fail=1; \
	done; exit $$fail
