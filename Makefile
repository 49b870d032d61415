# Poteau-LLC

include tools/tools.mk

TOP          := pt_llc
SHIPPED      := rtl/pt_llc.f
MACROS       := rtl/pt_llc_macros.f
BUILD        := build
VERILATOR    ?= verilator
SLANG        ?= slang
VERIBLE      ?= verible-verilog-format
FORMAT_FILES ?= $(wildcard rtl/*.sv rtl/*/*.sv dv/*/*.sv dv/*/*/*.sv)

.PHONY: help lint elab test format model clean

help:
	@echo "make lint     Verilator -Wall and slang on the shipped file list"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     unit and top-level tests (dv/run_tests.sh)"
	@echo "make format   reformat the SystemVerilog sources with Verible"
	@echo "make model    model-check the line protocol and pipeline"
	@echo "make clean    remove the build folder"

lint:
	@echo "lint: verilator on $(SHIPPED)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(SHIPPED)
	@echo "lint: slang on $(SHIPPED)"
	$(SLANG) -f lint/slang.f --top $(TOP) -f $(SHIPPED)
	@echo "lint: passed"

elab:
	$(ELAB) $(TOP) $(SHIPPED) $(MACROS) $(BUILD)/elab

test:
	./dv/run_tests.sh

format:
	$(VERIBLE) --flagfile=.verible-format --inplace $(FORMAT_FILES)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
