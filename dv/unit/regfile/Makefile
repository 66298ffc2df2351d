ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/regfile
JOBS ?= 2
VERILATOR ?= verilator
CYCLES ?= 100000
SEED ?= 1
include ../initial_state.mk

RTL := $(ROOT)/rtl/eel_pkg.sv $(ROOT)/rtl/eel_bypass.sv $(ROOT)/rtl/eel_regfile.sv
VFLAGS := --binary --timing --assert -Wall -Wno-fatal $(X_INITIAL) -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME \
  -I$(ROOT)/rtl $(ROOT)/rtl/eel_lint.vlt --top-module tb_regfile \
  -j $(JOBS) --output-split 5000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

CONFIGS := full small notrace

.PHONY: all run run-full run-small run-notrace clean

all: run

run: $(addprefix run-,$(CONFIGS))

$(BUILD)/full/Vtb_regfile: $(RTL) tb_regfile.sv
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/full -GNUM_THREADS=4 -GNUM_GPRS=32 $(RTL) tb_regfile.sv

$(BUILD)/notrace/Vtb_regfile: $(RTL) tb_regfile.sv
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/notrace -GNUM_THREADS=4 -GNUM_GPRS=32 -GTRACE=0 $(RTL) tb_regfile.sv

$(BUILD)/small/Vtb_regfile: $(RTL) tb_regfile.sv
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/small -GNUM_THREADS=2 -GNUM_GPRS=16 $(RTL) tb_regfile.sv

run-full run-small run-notrace: run-%: $(BUILD)/%/Vtb_regfile
	$< +cycles=$(CYCLES) +seed=$(SEED) $(call initial_state,$(SEED)) | tee $(BUILD)/$*/run.log
	grep -q "^TB PASS" $(BUILD)/$*/run.log

clean:
	rm -rf $(BUILD)
