ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/ctl
JOBS  ?= 2
RTL   := $(ROOT)/rtl
include ../initial_state.mk
SEEDS ?= 1 2 3 4

SRCS := $(RTL)/eel_pkg.sv $(RTL)/eel_ctl.sv
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME -Wno-PROCASSINIT -Wno-BLKSEQ \
  $(X_INITIAL) -I$(RTL) --timescale 1ns/1ps --top-module tb_ctl -j $(JOBS)

.PHONY: all lint run clean

all: run

lint:
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(SRCS) --top-module eel_ctl
	slang -q -I $(RTL) $(SRCS) --top eel_ctl

$(BUILD)/t%/Vtb_ctl: $(SRCS) tb_ctl.sv
	mkdir -p $(BUILD)/t$*
	verilator $(VFLAGS) -GNUM_THREADS=$* -GNUM_GPRS=$(if $(filter 2,$*),16,32) --Mdir $(BUILD)/t$* \
	  -o Vtb_ctl $(RTL)/eel_lint.vlt $(SRCS) tb_ctl.sv > $(BUILD)/t$*.build.log

run: lint $(BUILD)/t4/Vtb_ctl $(BUILD)/t2/Vtb_ctl
	@set -e; for t in 4 2; do for s in $(SEEDS); do \
	  $(BUILD)/t$$t/Vtb_ctl +seed=$$s $(call initial_state,$$s) | tee $(BUILD)/t$$t.seed$$s.log | grep -v '^-'; \
	  grep -q '^TB PASS' $(BUILD)/t$$t.seed$$s.log; \
	done; done

clean:
	rm -rf $(BUILD)
