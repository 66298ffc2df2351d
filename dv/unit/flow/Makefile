ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/flow
JOBS  ?= 2
RTL   := $(ROOT)/rtl
include ../initial_state.mk
SEEDS ?= 1 2 3 4 5 6 7 8
SEEDS_T2 ?= 1 2

SRCS := $(RTL)/eel_pkg.sv $(RTL)/eel_flow_cond.sv $(RTL)/eel_flow_branch.sv \
  $(RTL)/eel_flow_trace.sv $(RTL)/eel_flow_commit.sv $(RTL)/eel_flow.sv
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME \
  $(X_INITIAL) -I$(RTL) --timescale 1ns/1ps --top-module tb_flow -j $(JOBS)

.PHONY: all lint run clean

all: run

lint:
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(SRCS) --top-module eel_flow
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(SRCS) --top-module eel_flow -GTRACE=1
	verilator --lint-only -Wall -I$(RTL) $(RTL)/eel_lint.vlt $(SRCS) --top-module eel_flow -GTRACE=1 \
	  -GNUM_THREADS=2
	slang -q -I $(RTL) $(SRCS) --top eel_flow -Werror
	slang -q -I $(RTL) $(SRCS) --top eel_flow -Werror -G TRACE=1

$(BUILD)/Vtb_flow: $(SRCS) tb_flow.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/obj -o $(BUILD)/Vtb_flow $(SRCS) $(RTL)/eel_lint.vlt tb_flow.sv > $(BUILD)/build.log

# the same testbench with two threads, which reaches the tie-offs of threads 2 and 3
$(BUILD)/Vtb_flow_t2: $(SRCS) tb_flow.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) -GNUM_THREADS=2 --Mdir $(BUILD)/obj_t2 -o $(BUILD)/Vtb_flow_t2 $(SRCS) \
	  $(RTL)/eel_lint.vlt tb_flow.sv > $(BUILD)/build_t2.log

run: lint $(BUILD)/Vtb_flow $(BUILD)/Vtb_flow_t2
	@set -e; for s in $(SEEDS); do \
	  $(BUILD)/Vtb_flow +seed=$$s $(call initial_state,$$s) | tee $(BUILD)/seed$$s.log | grep -v '^-'; \
	  grep -q '^TB PASS' $(BUILD)/seed$$s.log; \
	done
	@set -e; for s in $(SEEDS_T2); do \
	  $(BUILD)/Vtb_flow_t2 +seed=$$s $(call initial_state,$$s) | tee $(BUILD)/t2_seed$$s.log | grep -v '^-'; \
	  grep -q '^TB PASS' $(BUILD)/t2_seed$$s.log; \
	done

clean:
	rm -rf $(BUILD)
