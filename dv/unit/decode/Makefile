ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/fetch
JOBS ?= 2
VERILATOR ?= verilator
SEEDS ?= 1 2 3
include ../initial_state.mk

RTL := $(ROOT)/rtl/eel_pkg.sv $(ROOT)/rtl/eel_decode_slot.sv $(ROOT)/rtl/eel_predecode.sv \
  $(ROOT)/rtl/eel_decode.sv $(ROOT)/rtl/eel_fetch_thread.sv $(ROOT)/rtl/eel_fetch_issue.sv \
  $(ROOT)/rtl/eel_fetch.sv
VFLAGS := --binary --timing --assert $(X_INITIAL) -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
  $(ROOT)/rtl/eel_lint.vlt

.PHONY: all lint run clean

all: lint run

lint:
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/eel_lint.vlt -I$(ROOT)/rtl $(RTL) --top-module eel_fetch
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/eel_lint.vlt -I$(ROOT)/rtl $(RTL) --top-module eel_fetch \
	  -GNUM_THREADS=2
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/eel_lint.vlt -I$(ROOT)/rtl $(RTL) --top-module eel_fetch \
	  -GNUM_THREADS=1

$(BUILD)/decode/Vtb_decode: tb_decode.sv $(RTL)
	mkdir -p $(BUILD)/decode
	$(VERILATOR) $(VFLAGS) $(RTL) tb_decode.sv --top-module tb_decode \
	  --Mdir $(BUILD)/decode -o Vtb_decode > $(BUILD)/decode.build.log

$(BUILD)/fetch/Vtb_fetch: tb_fetch.sv $(RTL)
	mkdir -p $(BUILD)/fetch
	$(VERILATOR) $(VFLAGS) $(RTL) tb_fetch.sv --top-module tb_fetch \
	  --Mdir $(BUILD)/fetch -o Vtb_fetch > $(BUILD)/fetch.build.log

run: $(BUILD)/decode/Vtb_decode $(BUILD)/fetch/Vtb_fetch
	$(BUILD)/decode/Vtb_decode $(call initial_state,1) > $(BUILD)/decode.log
	grep '^PASS' $(BUILD)/decode.log
	@set -e; for s in $(SEEDS); do for r in 0 20 60; do \
	  $(BUILD)/fetch/Vtb_fetch +test=random +seed=$$s +iretry=$$r $(call initial_state,$$s) > $(BUILD)/fetch.$$s.$$r.log; \
	  grep '^PASS' $(BUILD)/fetch.$$s.$$r.log; \
	done; done
	@set -e; for t in loop turns rate longloop resv looperr inject; do \
	  $(BUILD)/fetch/Vtb_fetch +test=$$t $(call initial_state,1) > $(BUILD)/fetch.$$t.log; \
	  grep -E "^($$t|PASS|FAIL)" $(BUILD)/fetch.$$t.log; \
	  grep -q '^PASS' $(BUILD)/fetch.$$t.log; \
	done

clean:
	rm -rf $(BUILD)
