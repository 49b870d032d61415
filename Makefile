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

.PHONY: help lint elab test synth format model mutants formal clean

help:
	@echo "make lint     Verilator -Wall and slang on the shipped file list"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     slice testbench and top-level tests"
	@echo "make synth    synthesis and timing of the whole block (outside CI)"
	@echo "make format   reformat the SystemVerilog sources with Verible"
	@echo "make model    model-check the line protocol and pipeline"
	@echo "make mutants  run the mutant table against its tests (dv/mutants/run.sh)"
	@echo "make formal   run the formal proofs of dv/formal (dv/formal/run.sh)"
	@echo "make clean    remove the build folder"

lint:
	@echo "lint: verilator on $(SHIPPED)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(SHIPPED)
	@echo "lint: slang on $(SHIPPED)"
	$(SLANG) -f lint/slang.f --top $(TOP) -f $(SHIPPED)
	@echo "lint: passed"

elab:
	$(ELAB) $(TOP) $(SHIPPED) $(MACROS) $(BUILD)/elab

UNIT_TBS     := $(filter-out dv/slice/run.sh dv/mutants/run.sh,$(wildcard dv/*/run.sh))

test:
	SLICE_SIM=$(SIM_SV) ./dv/slice/run.sh
	for tb in $(UNIT_TBS); do ./$$tb || exit 1; done
	./dv/run_tests.sh

synth:
	$(SYNTH_SCRIPT) $(TOP) $(SHIPPED) syn/pt_llc.sdc $(BUILD)/synth

format:
	$(VERIBLE) --flagfile=.verible-format --inplace $(FORMAT_FILES)

model:
	$(MAKE) -C model

mutants:
	./dv/mutants/run.sh $(MUTANTS)

formal:
	./dv/formal/run.sh $(PROOFS)

clean:
	rm -rf $(BUILD)
