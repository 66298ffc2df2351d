SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
RTL_F := rtl/eel_core.f
TOP := eel_core
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
MUTANT_JOBS ?= 6

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top iss clean

all: lint test elab

# lint

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP) -GNUM_THREADS=2 -GNUM_GPRS=16
	$(VERILATOR) --lint-only -Wall rtl/eel_lint.vlt -F $(RTL_F) --top-module $(TOP) -GTRACE=1

lint-slang:
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror -G NUM_THREADS=2 -G NUM_GPRS=16
	$(SLANG) -q -F $(RTL_F) --top $(TOP) -Werror -G TRACE=1

# elaboration checks

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s scripts/elab.ys

# tests

test: test-unit test-top

test-unit:
	$(PYTHON) dv/run_unit.py --build $(BUILD)/unit

test-top: iss
	$(PYTHON) dv/run_tests.py --build $(BUILD)

.PHONY: measure
measure: iss
	$(PYTHON) dv/run_tests.py --build $(BUILD) --measure

iss:
	$(MAKE) -C dv/iss BUILD=$(abspath $(BUILD))/iss

.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage

clean:
	rm -rf $(BUILD)

# proofs
.PHONY: formal
formal:
	formal/run.sh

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

# mutation table, run outside CI
.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --record
