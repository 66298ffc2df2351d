ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/xu
JOBS  ?= 2
RTL   := $(ROOT)/rtl
include ../initial_state.mk
SEEDS ?= 1 2 3 4 5

RTL_SRCS := $(RTL)/eel_pkg.sv $(RTL)/eel_alu32.sv $(RTL)/eel_xu_simd.sv $(RTL)/eel_xu_mul.sv \
  $(RTL)/eel_xu_reduce.sv $(RTL)/eel_xu_final.sv $(RTL)/eel_xu.sv
SRCS := $(RTL_SRCS) tb_xu.sv xu_model.c
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME \
  $(X_INITIAL) $(RTL)/eel_lint.vlt -I$(RTL) --timescale 1ns/1ps --top-module tb_xu -j $(JOBS) -CFLAGS -O1

.PHONY: all lint run clean

all: run

lint:
	verilator --lint-only -Wall $(RTL)/eel_lint.vlt -I$(RTL) $(RTL_SRCS) --top-module eel_xu
	slang -q -I $(RTL) $(RTL_SRCS) --top eel_xu -Werror

$(BUILD)/Vtb_xu: $(SRCS)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/obj -o $(BUILD)/Vtb_xu $(SRCS) > $(BUILD)/build.log

run: lint $(BUILD)/Vtb_xu
	@set -e; for s in $(SEEDS); do \
	  $(BUILD)/Vtb_xu +seed=$$s $(call initial_state,$$s) | tee $(BUILD)/seed$$s.log | grep -v '^-'; \
	  grep -q '^TB PASS' $(BUILD)/seed$$s.log; \
	done

clean:
	rm -rf $(BUILD)
