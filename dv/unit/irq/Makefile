ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/irq
JOBS  ?= 2
RTL   := $(ROOT)/rtl
include ../initial_state.mk
RUNS  ?= 0:1:0:0 1:2:0:0 0:3:8:8 1:4:8:8 0:5:20:0 1:6:20:10

VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME -Wno-PROCASSINIT \
  -Wno-BLKSEQ -Wno-MULTIDRIVEN -Wno-MULTIDRIVENPROC -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-UNUSEDPARAM \
  $(X_INITIAL) -I$(RTL) --timescale 1ns/1ps --top-module tb_irq -j $(JOBS)

.PHONY: all run clean

all: run

$(BUILD)/image/imem.hex: irq_core.eas
	python3 $(ROOT)/dv/asm/eelasm.py -o $(BUILD)/image irq_core.eas

$(BUILD)/Vtb_irq: $(wildcard $(RTL)/*.sv) tb_irq.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/obj -o $(BUILD)/Vtb_irq $(RTL)/eel_lint.vlt \
	  -F $(RTL)/eel_core.f tb_irq.sv > $(BUILD)/build.log

run: $(BUILD)/Vtb_irq $(BUILD)/image/imem.hex
	@set -e; for r in $(RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  $(BUILD)/Vtb_irq +dir=$(BUILD)/image +mode=$$1 +seed=$$2 +dretry=$$3 +iretry=$$4 \
      $(call initial_state,$$2) \
	    | tee $(BUILD)/run_$$1_$$2.log | grep -v '^-'; \
	  grep -q '^TB PASS' $(BUILD)/run_$$1_$$2.log; \
	done

clean:
	rm -rf $(BUILD)
