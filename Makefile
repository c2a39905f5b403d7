# Skive-IPsec build, lint and test

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
PY ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(abspath $(BUILD)/venv/bin/python),python3)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

EGRESS_F := rtl/egress.f
INGRESS_F := rtl/ingress.f
BUILDS := egress ingress
LINT_VLT := rtl/lint/waivers.vlt

UNIT_TESTS :=

# Cache the compiles of Verilator's C++ output, so that the planted-fault
# copies, which differ in one line, recompile only the files that changed.
# The copies live under $(BUILD) and inherit these settings.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
endif

-include $(wildcard dv/unit/*/unit.mk)
-include dv/model/model.mk
-include dv/tb/tb.mk
-include syn/synth.mk
-include syn/pnr/pnr.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/gls/gls.mk

.PHONY: help lint lint-verilator lint-slang test test-units elab model mutants formal coverage venv

help:
	@echo "targets: lint test elab model mutants formal coverage synth pnr venv"

# Python packages for the checks
venv: $(BUILD)/venv/.done

$(BUILD)/venv/.done:
	mkdir -p $(BUILD)
	/usr/bin/python3 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --quiet scapy==2.8.0 cryptography
	touch $@

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall on sk_$${build}_top"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_VLT) -f rtl/$$build.f --top-module sk_$${build}_top || exit 1; \
	done
	@echo "lint: verilator clean"

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang on sk_$${build}_top"; \
	  $(SLANG) --quiet --top sk_$${build}_top -f rtl/$$build.f || exit 1; \
	done
	@echo "lint: slang clean"

# Elaborate in Yosys and reject latches, loops and bad drivers
elab:
	mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  echo "elab: yosys on sk_$${build}_top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$build.log -s syn/elab_$$build.ys || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Start the top-level builds first, because their runs are the longest chain
test: $(TOP_TESTS) test-units
	@echo "test: all suites passed"

test-units: $(UNIT_TESTS)

# Murphi models of the SA cache protocol
model:
	bash model/run.sh $(BUILD)/murphi

# Planted-fault runs, one make job for each row of the table
MUTANT_OUT := $(BUILD)/mutants
MUTANT_IDS := $(shell grep -o '^m[0-9]*' dv/mutants/mutants.tsv | grep -E -x '$(or $(MUTANT_ONLY),m[0-9]+)')

.PHONY: mutants-always
mutants-always:

mutants: $(addprefix $(MUTANT_OUT)/,$(addsuffix .result,$(MUTANT_IDS)))
	@MUTANT_ONLY='$(MUTANT_ONLY)' bash scripts/mutants.sh summary $(MUTANT_OUT)

# The + hands the job slots to the make that runs in the copy
$(MUTANT_OUT)/%.result: $(BUILD)/venv/.done mutants-always
	+@MUTANT_VENV=$(abspath $(BUILD))/venv bash scripts/mutants.sh one $* $(MUTANT_OUT)
