SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
ABS_BUILD := $(abspath $(BUILD))
JOBS ?= $(shell nproc)

# verilated C++ goes through ccache, kept in the build folder, so that a mutant's build
# compiles little more than the files its change touches
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(ABS_BUILD)/ccache
endif

RTL_F := rtl/eel_core.f
TOP := eel_core
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top iss clean

all: lint test elab

# lint

lint: lint-verilator lint-slang lint-layout

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP) -GNUM_THREADS=2 -GNUM_GPRS=16
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP) -GTRACE=1

lint-slang:
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror -G NUM_THREADS=2 -G NUM_GPRS=16
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror -G TRACE=1

# Every unit of make pnr is also linted alone at the size it is laid out at.
# The parameters are read through make from syn/config.mk, as the flow reads
# them. A unit without a line there fails, because the flow would quietly lay
# it out at its defaults.
LAYOUT_UNITS := eel_ctl eel_du eel_sched eel_flow eel_xu eel_fetch_issue eel_bypass eel_fetch eel_regfile
LINT_LAYOUT := $(addprefix lint-layout-,$(LAYOUT_UNITS))
.PHONY: lint-layout $(LINT_LAYOUT)

layout_query = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/config.mk \
  --eval='layout-params: ; @echo $$(origin EEL_LAYOUT_PARAMS_$(1)) $$(EEL_LAYOUT_PARAMS_$(1))' layout-params)
layout_params = $(if $(filter file,$(firstword $(1))),$(wordlist 2,$(words $(1)),$(1)),\
  $(error syn/config.mk gives no EEL_LAYOUT_PARAMS_$(2)))
# NAME VALUE pairs to -GNAME=VALUE
overrides = $(if $(1),-G$(word 1,$(1))=$(word 2,$(1)) $(call overrides,$(wordlist 3,$(words $(1)),$(1))))
layout_overrides = $(call overrides,$(call layout_params,$(call layout_query,$(1)),$(1)))

lint-layout: $(LINT_LAYOUT)

$(LINT_LAYOUT): lint-layout-%:
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $* $(call layout_overrides,$*)
	$(SLANG) -q -F $(RTL_F) --top $* -Werror $(call layout_overrides,$*)

# elaboration checks

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s scripts/elab.ys

# tests

test: test-unit test-top

test-unit:
	$(PYTHON) dv/run_unit.py --build $(BUILD)/unit --jobs $(JOBS)

test-top: iss
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS)

# random programs of new seeds, run outside CI, for example
# make soak SOAK_FIRST=N SOAK_SEEDS=500 JOBS=2, or with SOAK_SHAPES=1,6 SOAK_CROWD=1
.PHONY: soak
SOAK_SEEDS ?= 100
soak: iss
	@test -n "$(SOAK_FIRST)" || { echo "soak: SOAK_FIRST, the first seed, is not set" >&2; exit 1; }
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --soak $(SOAK_SEEDS) --soak-first $(SOAK_FIRST) \
	  $(if $(SOAK_SHAPES),--soak-shapes $(SOAK_SHAPES)) $(if $(SOAK_CROWD),--soak-crowd)

.PHONY: measure
measure: iss
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --measure

iss:
	$(MAKE) -C dv/iss BUILD=$(ABS_BUILD)/iss

# the ISS and the plain testbenches of the test target are reused
.PHONY: coverage
coverage: iss
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --bin-build $(BUILD) --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# proofs
.PHONY: formal
formal:
	FORMAL_BUILD=$(ABS_BUILD)/formal FORMAL_JOBS=$(JOBS) formal/run.sh

# protocol models, run outside CI
.PHONY: model
model:
	model/run.sh

# synthesis and timing of the full core, run outside CI
.PHONY: synth synth-unit
synth:
	syn/synth.sh $(BUILD)/synth

# one unit alone, for example make synth-unit UNIT=eel_fetch PARAMS="NUM_THREADS 4"
synth-unit:
	EEL_TOP=$(UNIT) EEL_PARAMS="$(PARAMS)" syn/synth.sh $(BUILD)/synth-$(UNIT)

# layout unit by unit, run outside CI, for example make pnr PNR_UNITS=eel_du;
# PNR_STAGE=grt stops after global routing and reports timing with the
# parasitics of the global routes, which is no sign-off, and PNR_STAGE=synth
# or floorplan stops there to check the set-up of a unit
.PHONY: pnr
PNR_UNITS ?= $(LAYOUT_UNITS)
PNR_CORES ?= 2
PNR_STAGE ?= finish
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(BUILD)/pnr
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES) \
	    WORK_HOME=$(abspath $(BUILD))/pnr EEL_TOP=$$unit EEL_LAYOUT=1 $(PNR_STAGE) \
	    >$(BUILD)/pnr/$$unit.log 2>&1 || echo "pnr: the flow stopped on $$unit"; \
	done
	$(PYTHON) syn/pnr_report.py --stage $(PNR_STAGE) $(BUILD)/pnr $(PNR_UNITS)

# gate-level tests of the netlist of make synth, run outside CI
.PHONY: gatesim
NETLIST ?= $(BUILD)/synth/orfs/results/asap7/eel_core/base/1_2_yosys.v
gatesim:
	$(PYTHON) dv/gate/run.py --netlist $(NETLIST) --build $(BUILD)/gate --jobs $(JOBS)

# mutation table
.PHONY: mutants
mutants: iss
	$(PYTHON) scripts/mutants.py run --build $(BUILD) --jobs $(JOBS) --record
