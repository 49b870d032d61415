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

.PHONY: help lint elab test coverage regress synth pnr gate format model mutants formal clean

help:
	@echo "make lint     Verilator -Wall and slang on the shipped file list"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     unit testbenches, top-level tests and the simulator subset"
	@echo "make coverage the same runs with line, branch and cover-point coverage, and its report"
	@echo "make regress  coverage with every seed of the top-level test lists (outside CI)"
	@echo "make synth    synthesis and timing of the whole block (outside CI)"
	@echo "make pnr      layout of the units of syn/layouts.txt (LAYOUTS=names, outside CI)"
	@echo "make gate     gate-level tests of the synthesized block (after make synth)"
	@echo "make format   reformat the SystemVerilog sources with Verible"
	@echo "make model    model-check the line protocol and pipeline"
	@echo "make mutants  run the mutant table against its tests (dv/mutants/run.sh)"
	@echo "make formal   run the formal proofs of dv/formal (dv/formal/run.sh)"
	@echo "make clean    remove the build folder"

lint:
	@$(MAKE_SLOTS)
	@echo "lint: verilator on $(SHIPPED)"
	@$(IN_SLOT) $(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(SHIPPED)
	@echo "lint: slang on $(SHIPPED)"
	@$(IN_SLOT) $(SLANG) -f lint/slang.f --top $(TOP) -f $(SHIPPED)
	@echo "lint: passed"

elab:
	@$(MAKE_SLOTS)
	@$(IN_SLOT) $(ELAB) $(TOP) $(SHIPPED) $(MACROS) $(BUILD)/elab

# Test runs: parallel jobs, unit testbenches and the top-level tests run in the simulator. A
# JOBS given on the command line also sets the mutants and proofs run at a time.
JOBS         ?= 3
JOBS_GIVEN   := $(if $(filter command line,$(origin JOBS)),$(JOBS))

# Job slots: the runners that a target starts side by side share JOBS slots, so that together
# they run at most JOBS tests, seeds, builds or mutants at a time (dv/lib.sh)
JOB_SLOTS    ?= $(CURDIR)/$(BUILD)/slots/$(JOBS)
export JOB_SLOTS
MAKE_SLOTS   = bash -c 'source dv/lib.sh && make_slots $(JOBS)'
IN_SLOT      = bash -c 'source dv/lib.sh && hold_slot "$$@"' slot
UNIT_TBS     := dv/slice/run.sh dv/sc/run.sh dv/mshr/run.sh dv/walker/run.sh
SIM_TESTLIST := dv/tests/sim_subset

# Modules that start from a random state of the seed in four-state runs; every other register
# starts unknown
SIM_RANDOM   := pt_ram_1p pt_ram_1r1w

# Top-level seeds: tier runs the CI tier of dv/tests/tier, all runs every listed seed
# (make regress)
SEEDS        ?= tier

# Seconds allowed for one top-level test; the coverage build runs slower
TEST_TIMEOUT = $(if $(filter 1,$(COVERAGE)),1800,900)

# The slice testbench runs in the simulator, and in Verilator only for coverage
VERILATOR_TBS = $(if $(filter 1,$(COVERAGE)),$(UNIT_TBS),$(filter-out dv/slice/run.sh,$(UNIT_TBS)))

# Run the top-level suite, every unit testbench and the four-state runs in the simulator side by
# side, in the job slots; with COVERAGE=1 the Verilator runs write coverage for the report
test:
	@$(MAKE_SLOTS)
	@status=0; pids=""; \
	DV_JOBS=$(JOBS) DV_COVERAGE=$(COVERAGE) DV_SEEDS=$(SEEDS) DV_TIMEOUT=$(TEST_TIMEOUT) ./dv/run_tests.sh & pids="$$pids $$!"; \
	for tb in $(VERILATOR_TBS); do \
	  unit=$$(basename $$(dirname $$tb) | tr a-z A-Z); \
	  env $${unit}_JOBS=$(JOBS) UNIT_COVERAGE=$(COVERAGE) ./$$tb & pids="$$pids $$!"; \
	done; \
	SLICE_SIM=$(SIM_SV) SIM_DUT="$(SIM_RANDOM)" SLICE_JOBS=$(JOBS) ./dv/slice/run.sh & pids="$$pids $$!"; \
	FOUR_STATE_SIM=$(SIM_SV) FOUR_STATE_JOBS=$(JOBS) FOUR_STATE_TESTLIST=$(SIM_TESTLIST) FOUR_STATE_RANDOM="$(SIM_RANDOM)" \
	  FOUR_STATE_WORK=$(CURDIR)/$(BUILD)/dv/four_state ./dv/four_state/run.sh & pids="$$pids $$!"; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

# Coverage: the test runs with coverage, then the merged report against the exclusions and
# cover points of dv/coverage
COVERAGE     ?= 0
COVER_DATA   = $(BUILD)/dv/pt_llc_cov/coverage $(foreach tb,$(UNIT_TBS),$(BUILD)/dv_$(notdir $(patsubst %/,%,$(dir $(tb))))_cov/coverage)

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	echo "coverage: merging $(COVER_DATA)"; \
	python3 dv/coverage/report.py --out $(BUILD)/coverage --unique $(BUILD)/coverage/unique.txt $(COVER_DATA) || status=1; \
	exit $$status

# Full regression: every seed, with coverage
regress:
	$(MAKE) --no-print-directory coverage SEEDS=all

synth:
	$(SYNTH_SCRIPT) $(TOP) $(SHIPPED) syn/pt_llc.sdc $(BUILD)/synth syn/netlist_hold.tcl

LAYOUTS      ?=
GATE_TEST    ?= smoke

pnr:
	$(PNR_SCRIPT) syn/layouts.txt $(BUILD)/pnr $(LAYOUTS)

gate:
	$(GATE_SCRIPT) $(BUILD)/synth/$(TOP).v $(BUILD)/gate $(GATE_TEST)

format:
	$(VERIBLE) --flagfile=.verible-format --inplace $(FORMAT_FILES)

model:
	$(MAKE) -C model

# The mutant runner takes the coverage run's passes on the same sources as its unmutated runs
mutants:
	@$(MAKE_SLOTS)
	MUTANT_PASSED=$(BUILD)/dv/pt_llc_cov/verdicts.txt $(JOBS_GIVEN:%=MUTANT_JOBS=%) ./dv/mutants/run.sh $(MUTANTS)

# The proofs run in one job slot, two at a time
formal:
	@$(MAKE_SLOTS)
	@FORMAL_JOBS=$(if $(filter 1,$(JOBS)),1,2) $(IN_SLOT) ./dv/formal/run.sh $(PROOFS)

clean:
	rm -rf $(BUILD)
