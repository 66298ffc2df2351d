ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/sched
JOBS  ?= 2
RTL   := $(ROOT)/rtl
include ../initial_state.mk
SEEDS ?= 1 2 3 4 5

UNIT := $(RTL)/eel_pkg.sv $(RTL)/eel_sched_issue.sv $(RTL)/eel_sched_thread.sv \
  $(RTL)/eel_sched_irq.sv $(RTL)/eel_sched.sv
SRCS := $(RTL)/eel_lint.vlt $(UNIT) tb_sched.sv
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME \
  $(X_INITIAL) -I$(RTL) --timescale 1ns/1ps --top-module tb_sched -j $(JOBS)

.PHONY: all lint run mutants clean

all: run

lint:
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(UNIT) --top-module eel_sched
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(UNIT) --top-module eel_sched -GNUM_THREADS=2
	slang -q -I $(RTL) $(UNIT) --top eel_sched -Werror

$(BUILD)/t%/Vtb_sched: $(SRCS)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) -GNUM_THREADS=$* --Mdir $(BUILD)/t$* -o Vtb_sched $(SRCS) > $(BUILD)/t$*.build.log

run: lint $(BUILD)/t4/Vtb_sched $(BUILD)/t2/Vtb_sched
	@set -e; for t in 4 2; do for s in $(SEEDS); do \
	  $(BUILD)/t$$t/Vtb_sched +seed=$$s $(call initial_state,$$s) | tee $(BUILD)/t$$t.seed$$s.log | grep -v '^-'; \
	  grep -q '^PASS' $(BUILD)/t$$t.seed$$s.log; \
	done; done

mutants:
	SCHED_MUTANT_JOBS=$(JOBS) python3 mutants.py

clean:
	rm -rf $(BUILD)
