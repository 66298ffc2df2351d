ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/du
JOBS ?= 2
SEED ?= 1
CYCLES ?= 200000
VERILATOR ?= verilator
include ../initial_state.mk

RTL := $(ROOT)/rtl/eel_pkg.sv $(ROOT)/rtl/eel_alu32.sv $(ROOT)/rtl/eel_agu.sv $(ROOT)/rtl/eel_du.sv

.PHONY: all run lint clean

all: lint run

lint:
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/eel_lint.vlt -I$(ROOT)/rtl $(RTL) --top-module eel_du
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/eel_lint.vlt -I$(ROOT)/rtl $(RTL) --top-module eel_du -GTRACE=1

$(BUILD)/trace/Vtb_du $(BUILD)/notrace/Vtb_du: $(BUILD)/%/Vtb_du: tb_du.sv $(RTL)
	mkdir -p $(BUILD)/$*
	$(VERILATOR) --binary --timing --assert $(X_INITIAL) --timescale 1ns/1ps -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl $(ROOT)/rtl/eel_lint.vlt $(RTL) tb_du.sv --top-module tb_du \
	  -GTRACE=$(if $(filter notrace,$*),0,1) --Mdir $(BUILD)/$*/obj -o $(BUILD)/$*/Vtb_du

run: $(BUILD)/trace/Vtb_du $(BUILD)/notrace/Vtb_du
	$(BUILD)/trace/Vtb_du +seed=$(SEED) +cycles=$(CYCLES) $(call initial_state,$(SEED))
	$(BUILD)/notrace/Vtb_du +seed=$(SEED) +cycles=$(CYCLES) $(call initial_state,$(SEED))

clean:
	rm -rf $(BUILD)
