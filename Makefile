BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
BUILDS     := full single
VFLAGS     := -Wall -Irtl --timescale 1ns/1ps
SIMFLAGS   := --binary --timing --assert -j $(JOBS) -O2 -Wno-fatal \
              --x-assign unique --x-initial unique -CFLAGS "-O2" -Idv/tb -Irtl

.PHONY: all ci lint elab test model mutants equiv formal synth clean
all: lint test elab

# The test command of the README, run by continuous integration. Tests and
# mutants run side by side, each with a bounded number of parallel compiles
# so that the machine stays within memory.
ci:
	$(MAKE) -j4 lint elab
	@mkdir -p $(BUILD)
	@( $(MAKE) -j4 JOBS=4 test; echo $$? > $(BUILD)/test.rc ) & \
	  MUTANT_JOBS=3 $(MAKE) mutants; mutants=$$?; wait; \
	  test=$$(cat $(BUILD)/test.rc); echo "test exit $$test, mutants exit $$mutants"; \
	  [ "$$test" -eq 0 ] && [ "$$mutants" -eq 0 ]

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only $(VFLAGS) --top-module kmc_$* -f rtl/kmc_$*.f
	slang --top kmc_$* -f rtl/kmc_$*.f -Wextra -Werror -q

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang --unroll-limit=1000000 --top kmc_$* -f rtl/kmc_$*.f; \
	  hierarchy -check -top kmc_$*; proc; flatten; opt_clean; \
	  check -assert -noinit; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr"

# TESTS
# A test passes when its binary exits 0 and prints TEST PASSED. Every test
# leaves a result file (PASS, FAIL or NOBUILD), so one failure does not stop
# the others.
define run_test
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@if [ ! -x $(firstword $(2)) ]; then echo NOBUILD; \
	  elif $(2) > $(BUILD)/logs/$(1).log 2>&1 && grep -q '^TEST PASSED' $(BUILD)/logs/$(1).log; \
	  then echo PASS; else echo FAIL; fi > $(BUILD)/results/$(1).result
	@echo "$(1): $$(cat $(BUILD)/results/$(1).result)"
endef

UNIT_TESTS :=
TOP_TESTS  :=
-include dv/unit/*/unit.mk
-include dv/tests.mk

test: $(UNIT_TESTS) $(TOP_TESTS)
	@dv/summary.sh $(BUILD)/results $(UNIT_TESTS) $(TOP_TESTS)

# FORMAL PROOFS
# Each unit has a prove task (k-induction, or PDR where its .sby says so)
# and a cover task for the preconditions. sby exits non-zero on a failed,
# undecided or timed-out task, which fails the target.
FORMAL_UNITS := kmc_bank kmc_sched kmc_ref kmc_pwr_channel

formal: $(addprefix formal-,$(FORMAL_UNITS))

formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	@if sby -f -j 1 --prefix $(BUILD)/formal/$* $< prove cover > $(BUILD)/formal/$*.log 2>&1; \
	  then echo "$*: PASS"; else grep -h "summary\|DONE\|ERROR" $(BUILD)/formal/$*.log | tail -20; \
	  echo "$*: FAIL"; false; fi

# ORDERING MODELS
model:
	$(MAKE) -C model

# DELIBERATE TEST BUGS
mutants:
	dv/mutants/run.sh

# Equivalence proofs of the surviving mutants that the table marks as proved
equiv:
	@for id in $$(awk -F'\t' '$$9 ~ /^equivalent: proved by make equiv/ {print $$1}' dv/mutants/mutants.tsv); do \
	  dv/mutants/equiv/run_equiv.sh $$id || exit 1; done

# SYNTHESIS AND FLOORPLAN TIMING, OUTSIDE CONTINUOUS INTEGRATION
# The whole full build by default, or one module with UNIT=<module>.
UNIT        ?= kmc_full
SYNTH_CORES ?= 4
SYNTH_DIR   := $(BUILD)/syn/$(UNIT)
SYNTH_LIST  := $(if $(filter kmc_single,$(UNIT)),kmc_single.f,kmc_full.f)
SYNTH_FLOW   = cd $(SYNTH_DIR) && TMPDIR=/tmp KMC_ROOT=$(CURDIR) DESIGN_NAME=$(UNIT) KMC_FILE_LIST=$(SYNTH_LIST) \
	  NUM_CORES=$(SYNTH_CORES) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(SYNTH_DIR)
synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) floorplan
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/corners.tcl > $(CURDIR)/$(SYNTH_DIR)/corners.txt
	syn/report.sh $(SYNTH_DIR) $(UNIT)

clean:
	rm -rf $(BUILD)
