# Model checking of the slice line protocol and pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16
TIMEOUT ?= 300
THREADS ?= 3

# Checks that must pass: model and constant overrides
PASS := line_serial line_parallel line_three pipe_serial pipe_parallel pipe_replay1

THREE := NUM_LINES=3 HOME_WAYS=1 MASK_WRITES=0 NA_WRITES=false NUM_SLOTS=2 WRITE_BUDGET=1

line_serial_MODEL := pt_line
line_serial_SET :=
line_parallel_MODEL := pt_line
line_parallel_SET := SERIAL=false HOME_WAYS=1 MASK_WRITES=0 NA_WRITES=false NUM_SLOTS=2
line_three_MODEL := pt_line
line_three_SET := $(THREE)
pipe_serial_MODEL := pt_pipe
pipe_serial_SET :=
pipe_parallel_MODEL := pt_pipe
pipe_parallel_SET := SERIAL=false MASK_WRITES=0 WRITE_BUDGET=1
pipe_replay1_MODEL := pt_pipe
pipe_replay1_SET := REPLAY_DEPTH=1 MASK_WRITES=0

# Counterexamples: one rule switched off, and the failures that may show it
CEX := dr1_line dr1_victim reject_invalid replay_credit dr2 dr3 dr5 dr11 \
       line_reject_invalid fill_wait na_probe probe_held bypass_victim

DATA_LOST := read returned data older|memory holds the latest data|cached copy holds the latest data
COPIES := one live MSHR per line|one valid copy per slice

dr1_line_MODEL := pt_pipe
dr1_line_SET := FIX_DR1_LINE=false
dr1_line_EXPECT := $(COPIES)|$(DATA_LOST)
dr1_victim_MODEL := pt_pipe
dr1_victim_SET := FIX_DR1_VICTIM=false
dr1_victim_EXPECT := $(COPIES)|$(DATA_LOST)
reject_invalid_MODEL := pt_pipe
reject_invalid_SET := FIX_REJECT_INVALID=false
reject_invalid_EXPECT := $(COPIES)|$(DATA_LOST)
replay_credit_MODEL := pt_pipe
replay_credit_SET := FIX_REPLAY_CREDIT=false REPLAY_DEPTH=1 MASK_WRITES=0
replay_credit_EXPECT := replay queue overflow
bypass_victim_MODEL := pt_pipe
bypass_victim_SET := BYPASS_VICTIM=true MASK_WRITES=0
bypass_victim_EXPECT := $(COPIES)|$(DATA_LOST)
dr2_MODEL := pt_line
dr2_SET := FIX_DR2=false MASK_WRITES=0
dr2_EXPECT := $(COPIES)|$(DATA_LOST)
dr3_MODEL := pt_line
dr3_SET := FIX_DR3=false SERIAL=false MASK_WRITES=0
dr3_EXPECT := $(DATA_LOST)
dr5_MODEL := pt_line
dr5_SET := FIX_DR5=false MASK_WRITES=0
dr5_EXPECT := $(DATA_LOST)
dr11_MODEL := pt_line
dr11_SET := FIX_DR11=false $(THREE)
dr11_EXPECT := SCT count matches retained lines|out of range
line_reject_invalid_MODEL := pt_line
line_reject_invalid_SET := FIX_REJECT_INVALID=false
line_reject_invalid_EXPECT := $(COPIES)|$(DATA_LOST)
fill_wait_MODEL := pt_line
fill_wait_SET := FIX_FILL_WAIT=false SERIAL=false MASK_WRITES=0
fill_wait_EXPECT := fill that the MSHR does not expect|install with its memory read outstanding
na_probe_MODEL := pt_line
na_probe_SET := FIX_NA_PROBE=false MASK_WRITES=0
na_probe_EXPECT := $(DATA_LOST)
probe_held_MODEL := pt_line
probe_held_SET := FIX_PROBE_HELD=false $(THREE)
probe_held_EXPECT := $(DATA_LOST)

.PHONY: all counterexamples clean
all: $(PASS:%=$(BUILD)/%.pass)
counterexamples: $(CEX:%=$(BUILD)/%.cex)

.SECONDEXPANSION:

# Apply the overrides to the constant declarations
$(BUILD)/%.m: $$($$*_MODEL).m Makefile
	@mkdir -p $(BUILD)
	sed -e 's/[[:space:]]*$$//' $(foreach s,$($*_SET),-e 's/^\(  $(word 1,$(subst =, ,$(s)))\) : [a-z0-9]*;/\1 : $(word 2,$(subst =, ,$(s)));/') $< > $@

$(BUILD)/%.bin: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection stuttering --threads $(THREADS) --output $(BUILD)/$*.c $<
	$(CC) $(CFLAGS) -o $@ $(BUILD)/$*.c -lpthread

$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*: running"
	@timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; \
	  grep -E "states, .* rules fired" $(BUILD)/$*.log | tail -1; \
	  if grep -q "No error found" $(BUILD)/$*.log; then echo "model $*: pass"; touch $@; \
	  else echo "model $*: FAIL (see $(BUILD)/$*.log)"; exit 1; fi

$(BUILD)/%.cex: $(BUILD)/%.bin
	@echo "counterexample $*: running"
	@timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; \
	  if grep -qE "$($*_EXPECT)" $(BUILD)/$*.log; then echo "counterexample $*: found"; touch $@; \
	  else echo "counterexample $*: NOT FOUND (see $(BUILD)/$*.log)"; exit 1; fi

clean:
	rm -rf $(BUILD)
