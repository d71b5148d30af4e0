BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
BUILDS     := full single
VFLAGS     := -Wall -Irtl --timescale 1ns/1ps
# Tests count lines, branches and cover points by default. make coverage
# adds toggle counts, which slow a test down several times.
COVERAGE   ?= --coverage-line --coverage-user dv/cover/kmc_cover.vlt
COVER_FLAGS := --coverage-line --coverage-toggle --coverage-user dv/cover/kmc_cover.vlt
# The code that runs once at start-up (Verilator's Slow files) is compiled
# without optimization, and the model at -Og. Over the large generated
# functions g++ takes less than half the time of -O1, while a test runs
# about a fifth longer. Unit testbenches compile one file at a time,
# because Verilator groups the files of a parallel build, and a group that
# holds a mutated module misses the object cache below.
SIM_OPT    ?= -Og
SIMFLAGS   := --binary --timing --assert -O2 -Wno-fatal \
              --x-assign unique --x-initial unique -Idv/tb -Irtl $(COVERAGE) \
              -MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

# C++ OBJECT CACHE
# Every Verilator build goes through ccache where it is installed, so a
# mutant recompiles only the files that its line changes.
export OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 10G

.PHONY: all ci lint lint-format elab test perf coverage coverage-check coverage-build coverage-report coverage-merge cover-merge-only model mutants equiv formal port-shares synth pnr gls gls-synth clean
all: lint test elab

# The test command of the README, run by continuous integration. The stages
# run one after the other, each with JOBS parallel jobs and each to its end,
# so that one failure does not hide another. Each stage prints its wall time
# and the CPU time of its processes, because the machines are shared.
CI_STAGES   := test coverage-check formal mutants
MUTANT_JOBS ?= $(JOBS)

# CPU seconds of the finished children of the recipe shell. times must run
# in that shell itself, not in a command substitution.
cpu_mark = times > $(BUILD)/ci.times
cpu_read = awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
  printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(BUILD)/ci.times

ci:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/ci.*.rc
	@start=$$(date +%s); $(cpu_mark); cpu_start=$$($(cpu_read)); \
	  $(MAKE) -j$(JOBS) lint elab; echo $$? > $(BUILD)/ci.static.rc; \
	  $(cpu_mark); cpu=$$($(cpu_read)); \
	  echo "static took $$(( $$(date +%s) - start )) s, CPU $$(( cpu - cpu_start )) s"; \
	  for stage in $(CI_STAGES); do \
	    begin=$$(date +%s); $(cpu_mark); cpu_begin=$$($(cpu_read)); \
	    $(MAKE) -j$(JOBS) MUTANT_JOBS=$(MUTANT_JOBS) $$stage; echo $$? > $(BUILD)/ci.$$stage.rc; \
	    $(cpu_mark); cpu=$$($(cpu_read)); \
	    echo "$$stage took $$(( $$(date +%s) - begin )) s, CPU $$(( cpu - cpu_begin )) s"; \
	  done; \
	  $(cpu_mark); cpu=$$($(cpu_read)); \
	  echo "make ci took $$(( $$(date +%s) - start )) s, CPU $$(( cpu - cpu_start )) s"
	@for stage in static $(CI_STAGES); do echo "$$stage exit $$(cat $(BUILD)/ci.$$stage.rc)"; done
	@! grep -qv '^0$$' $(BUILD)/ci.*.rc

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every RTL file must be as Verible formats it.
lint-format:
	@status=0; for file in rtl/*.v; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; done; \
	  exit $$status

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
# the others. Simulations write their coverage counts to build/coverage, and
# the C model tests ignore the extra argument.
define run_test
	@mkdir -p $(BUILD)/results $(BUILD)/logs $(BUILD)/coverage
	@rm -f $(BUILD)/coverage/$(1).dat
	@start=$$(date +%s.%N); \
	  if [ ! -x $(firstword $(2)) ]; then echo NOBUILD; \
	  elif $(2) +verilator+coverage+file+$(BUILD)/coverage/$(1).dat > $(BUILD)/logs/$(1).log 2>&1 \
	    && grep -q '^TEST PASSED' $(BUILD)/logs/$(1).log; \
	  then echo PASS; else echo FAIL; fi > $(BUILD)/results/$(1).result; \
	  echo "$$start $$(date +%s.%N)" | awk '{printf "%.2f s\n", $$2 - $$1}' > $(BUILD)/logs/$(1).time
	@echo "$(1): $$(cat $(BUILD)/results/$(1).result)"
endef

UNIT_TESTS :=
TOP_TESTS  :=
PERF_TESTS :=
-include dv/unit/*/unit.mk
-include dv/tests.mk

# Declarations and port lists shared by the testbenches, checkers and harnesses
$(TB_FULL) $(TB_SINGLE): $(wildcard dv/tb/*.svh)

# Top-level tests first, longest first, so that the unit builds fill the
# second job slot while tb_full compiles. The long top-level tests of
# PERF_TESTS run in make perf instead.
CI_TOP_TESTS := $(filter-out $(PERF_TESTS),$(TOP_TESTS))
TEST_ORDER   := $(filter $(CI_TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(CI_TOP_TESTS)) $(UNIT_TESTS)

test: $(TEST_ORDER)
	@dv/summary.sh $(BUILD)/results $(UNIT_TESTS) $(CI_TOP_TESTS)

# LONG TESTS, OUTSIDE CONTINUOUS INTEGRATION
perf: $(filter $(PERF_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(PERF_TESTS))
	@dv/summary.sh $(BUILD)/results $(PERF_TESTS)

# COVERAGE
# The counts of each build are merged. A top-level test belongs to the build
# of its testbench. A unit test counts for the single build only when its
# name ends in _single, because the others are built with the parameters of
# the full build. Only the RTL is counted. The report fails on a module below
# target, a cover point not hit, an exclusion that excludes nothing, a test
# that failed and is not a known issue, or missing data.
# coverage-check reports on the tests of make test, as continuous integration
# runs them. make coverage runs every test of make test and make perf again
# on testbenches with toggle counts, and coverage-merge reports again from the
# data already in build/cover/coverage.
COVER_DIR      := $(BUILD)/coverage
COVER_EXCLUDE  := dv/cover/exclusions.tsv
COVER_NO_RTL   := model_secded petri-selftest phy-model-test regs_header

# The instrumented top-level models are compiled at -Og like the normal
# ones. At -O0 they build faster, but the tests run about ten times slower.
COVER_MAKE     := BUILD=$(BUILD)/cover COVERAGE="$(COVER_FLAGS)" TB_OPT=-Og

# Merge of the top-level tests $(1) and the unit tests $(2)
define cover_merge
	@mkdir -p $(COVER_DIR)
	@status=0; known="$$(dv/summary.sh --known)"; \
	  for build in full single; do \
	    if [ $$build = full ]; then tops="$(filter-out %_single,$(1))"; \
	      units="$(filter-out %_single $(COVER_NO_RTL),$(2))"; covers="$(COVER_FULL)"; \
	    else tops="$(filter %_single,$(1))"; units="$(filter %_single,$(2))"; covers="$(COVER_SINGLE)"; fi; \
	    dv/coverage.py --build $$build --data $(COVER_DIR) --results $(BUILD)/results \
	      --top $$tops --units $$units --known $$known --filelist rtl/kmc_$$build.f --covers $$covers \
	      --exclusions $(COVER_EXCLUDE) --out $(COVER_DIR)/$$build.txt || status=1; \
	  done; \
	  echo $$status > $(COVER_DIR)/merge.rc
endef

coverage-check:
	$(call cover_merge,$(CI_TOP_TESTS),$(UNIT_TESTS))
	@[ "$$(cat $(COVER_DIR)/merge.rc)" -eq 0 ]

coverage:
	@start=$$(date +%s); \
	  $(MAKE) -j$(JOBS) $(COVER_MAKE) coverage-report; status=$$?; \
	  echo "make coverage took $$(( $$(date +%s) - start )) s"; exit $$status

# Longest top-level tests first, the long ones of make perf among them
COVER_ORDER    := $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS)) $(UNIT_TESTS)

coverage-report: $(COVER_ORDER)
	@mkdir -p $(COVER_DIR)
	@dv/summary.sh $(BUILD)/results $(UNIT_TESTS) $(TOP_TESTS); echo $$? > $(COVER_DIR)/test.rc
	$(call cover_merge,$(TOP_TESTS),$(UNIT_TESTS))
	@test=$$(cat $(COVER_DIR)/test.rc); status=$$(cat $(COVER_DIR)/merge.rc); \
	  echo "tests exit $$test, coverage exit $$status"; [ "$$test" -eq 0 ] && [ "$$status" -eq 0 ]

# The two instrumented top-level testbenches alone, for a machine that
# serializes its large compiles
coverage-build:
	$(MAKE) $(COVER_MAKE) $(BUILD)/cover/tb_full/Vtb_top $(BUILD)/cover/tb_single/Vtb_top

coverage-merge:
	@mkdir -p $(BUILD)/cover/coverage
	$(MAKE) --no-print-directory BUILD=$(BUILD)/cover cover-merge-only

cover-merge-only:
	$(call cover_merge,$(TOP_TESTS),$(UNIT_TESTS))
	@[ "$$(cat $(COVER_DIR)/merge.rc)" -eq 0 ]

# FORMAL PROOFS
# Each unit has a prove task (k-induction, or PDR where its .sby says so)
# and a cover task for the preconditions. sby exits non-zero on a failed,
# undecided or timed-out task, which fails the target. The two tasks run
# one after the other in separate sby calls, because one call with both
# tasks and -j 1 hangs without starting the cover task once the proof fails.
# The result file serves the mutant runner: FAIL only for a counterexample
# or an unreached cover, NOBUILD when the design does not read, UNDECIDED
# for the rest.
FORMAL_UNITS := kmc_bank kmc_bank_col kmc_bank_ranks kmc_sched kmc_ref kmc_pwr_channel

formal: $(addprefix formal-,$(FORMAL_UNITS))

formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal $(BUILD)/results
	@start=$$(date +%s); \
	  if sby -f -j 1 --prefix $(BUILD)/formal/$* $< prove > $(BUILD)/formal/$*.log 2>&1 && \
	    sby -f -j 1 --prefix $(BUILD)/formal/$* $< cover >> $(BUILD)/formal/$*.log 2>&1; then result=PASS; \
	  elif grep -q "DONE (ERROR" $(BUILD)/formal/$*.log; then result=NOBUILD; \
	  elif grep -q "DONE (FAIL" $(BUILD)/formal/$*.log; then result=FAIL; else result=UNDECIDED; fi; \
	  echo $$result > $(BUILD)/results/formal-$*.result; \
	  [ $$result = PASS ] || grep -h "summary\|DONE\|ERROR" $(BUILD)/formal/$*.log | tail -20; \
	  echo "$*: $$result in $$(( $$(date +%s) - start )) s"; [ $$result = PASS ]

# ORDERING MODELS
model:
	$(MAKE) -C model

# DELIBERATE TEST BUGS
mutants:
	MAKEFLAGS= MUTANT_JOBS=$(MUTANT_JOBS) BUILD=$(BUILD) dv/mutants/run.sh

# Equivalence proofs of the surviving mutants that the table marks as proved
equiv:
	@for id in $$(awk -F'\t' '$$9 ~ /^equivalent: proved by make equiv/ {print $$1}' dv/mutants/mutants.tsv); do \
	  MAKEFLAGS= BUILD=$(BUILD) dv/mutants/equiv/run_equiv.sh $$id || exit 1; done

# SYNTHESIS AND FLOORPLAN TIMING, OUTSIDE CONTINUOUS INTEGRATION
# Plain make synth takes both builds whole, one after the other. UNIT=<module>
# takes one module with the parameters and port budgets of the full build,
# and BLOCK=single with those of the single build.
UNIT        ?=
BLOCK       ?= full
SYNTH_CORES ?= 4
SYNTH_LIST  := $(if $(filter kmc_single,$(UNIT))$(filter single,$(BLOCK)),kmc_single.f,kmc_full.f)
SYNTH_DIR   := $(BUILD)/syn/$(if $(filter single,$(BLOCK)),single/)$(UNIT)
SYNTH_FLOW   = cd $(SYNTH_DIR) && TMPDIR=/tmp KMC_ROOT=$(CURDIR) DESIGN_NAME=$(UNIT) KMC_FILE_LIST=$(SYNTH_LIST) \
	  KMC_BLOCK=$(BLOCK) KMC_PORT_SHARES=$(CURDIR)/$(SYNTH_DIR)/port_shares.tcl \
	  NUM_CORES=$(SYNTH_CORES) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(SYNTH_DIR)

# PORT BUDGETS
# Every unit input takes the share of the unit output that drives it in its
# build, so the hierarchy is read again whenever the RTL changes. Runs side
# by side may both rebuild it, hence the rename.
$(BUILD)/syn/hierarchy-%.json: rtl/kmc_%.f $(wildcard rtl/*.v rtl/*.vh)
	@mkdir -p $(dir $@)
	yosys -q -l $@.$$$$.log -p "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
	  --unroll-limit=1000000 --top kmc_$* $(foreach macro,$(filter rtl/fake%,$(shell cat rtl/kmc_$*.f)), \
	  --blackboxed-module $(basename $(notdir $(macro)))) -f rtl/kmc_$*.f; \
	  hierarchy -top kmc_$*; proc; opt; write_json $@.$$$$" && mv $@.$$$$ $@ && rm -f $@.$$$$.log

port-shares: $(BUILD)/syn/hierarchy-$(BLOCK).json
	@mkdir -p $(SYNTH_DIR)
	syn/port_budget.py $< syn/port_budget.tsv $(UNIT) $(SYNTH_DIR)/port_shares.tcl

# Both builds whole, each to its end
SYNTH_BLOCKS := kmc_full kmc_single

ifeq ($(UNIT),)
synth:
	@status=0; for block in $(SYNTH_BLOCKS); do \
	  $(MAKE) --no-print-directory synth UNIT=$$block || status=1; done; exit $$status
else
synth: port-shares
	$(SYNTH_FLOW) floorplan
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/corners.tcl > $(CURDIR)/$(SYNTH_DIR)/corners.txt
	syn/report.sh $(SYNTH_DIR) $(UNIT)
endif

# LAYOUT, OUTSIDE CONTINUOUS INTEGRATION
# Placement, clock tree, routing and final reports of one module, from the
# same config, SDC and port budgets. About 60,000 cells take 18 GB to route,
# so neither build is laid out whole. Plain make pnr lays out every unit of
# PNR_UNITS with the full build's parameters, and every unit of
# PNR_UNITS_SINGLE again with the single build's, PNR_JOBS at a time and
# the largest first. Each unit runs to its end and leaves its report in
# build/syn/pnr, and the target fails if any unit fails or has no report.
PNR_CORES        ?= 2
PNR_JOBS         ?= 1
PNR_UNITS        := kmc_axi_port kmc_ecc kmc_sched_queue kmc_bank kmc_dp_write kmc_init kmc_csr \
	kmc_cmdq_wr_cam kmc_cmdq_rd_cam kmc_cmdq_age kmc_dp_ecc kmc_sched_summary kmc_dp_read kmc_dp_rmw \
	kmc_ref kmc_sched_direction kmc_sched_bypass kmc_arb kmc_sched_close kmc_sched_row kmc_pwr \
	kmc_cmdq_hazard kmc_cmdq_issue kmc_sched_refresh kmc_cmdq_count
PNR_UNITS_SINGLE := kmc_axi_port kmc_init kmc_csr kmc_dp_read kmc_arb kmc_pwr kmc_cmdq_count
PNR_RUNS         := $(addprefix full/,$(PNR_UNITS)) $(addprefix single/,$(PNR_UNITS_SINGLE))

ifeq ($(UNIT),)
pnr: $(BUILD)/syn/hierarchy-full.json $(BUILD)/syn/hierarchy-single.json
	@mkdir -p $(BUILD)/syn/pnr
	@rm -f $(BUILD)/syn/pnr/*.result
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-run/,$(PNR_RUNS))
	@status=0; for run in $(PNR_RUNS); do \
	  name=$$(echo $$run | tr / -); result=$$(cat $(BUILD)/syn/pnr/$$name.result 2>/dev/null || echo NORUN); \
	  echo "$$run: $$result"; [ "$$result" = PASS ] || status=1; done; exit $$status

.PHONY: $(addprefix pnr-run/,$(PNR_RUNS))
$(addprefix pnr-run/,$(PNR_RUNS)): pnr-run/%:
	@name=$$(echo $* | tr / -); log=$(BUILD)/syn/pnr/$$name.log; \
	  if $(MAKE) --no-print-directory pnr BLOCK=$(patsubst %/,%,$(dir $*)) UNIT=$(notdir $*) > $$log 2>&1; \
	  then result=PASS; else result=FAIL; fi; echo $$result > $(BUILD)/syn/pnr/$$name.result; \
	  echo "$*: $$result"; sed -n '/^design /,$$p' $$log
else
pnr: port-shares
	$(SYNTH_FLOW) NUM_CORES=$(PNR_CORES) finish
	$(SYNTH_FLOW) NUM_CORES=$(PNR_CORES) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl > $(CURDIR)/$(SYNTH_DIR)/pnr.txt
	syn/pnr_report.sh $(SYNTH_DIR) $(UNIT)
endif

# GATE-LEVEL REPLAY, OUTSIDE CONTINUOUS INTEGRATION
# The single build runs top_gls_single in RTL with its ports recorded,
# then Icarus replays the recorded inputs on the synthesized netlist and
# compares the outputs. The first replay starts every flop unknown. The
# seeded replays start every flop at a random value, through a copy of the
# flop models that is patched in the build folder.
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/syn/kmc_single/results/asap7/kmc_single/base/1_2_yosys.v
GLS_TRACER  := $(GLS_DIR)/tb_trace/Vtb_top
GLS_TRACE   := $(GLS_DIR)/gls_mix.trace
GLS_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEQ     := $(GLS_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GLS_MODELS  := $(filter-out $(GLS_SEQ),$(wildcard $(GLS_CELLS)/*RVT*.v)) $(GLS_CELLS)/empty.v
GLS_SOURCES := syn/gls/kmc_gls_tb.v $(GLS_NETLIST) $(wildcard rtl/fake*.v) $(GLS_MODELS)
GLS_DEPENDS := $(GLS_SOURCES) syn/gls/kmc_gls_ports.vh $(GLS_DIR)/kmc_gls_flops.vh
GLS_SEEDS   := 1 2 3
GLS_IVERILOG = iverilog -g2012 -s kmc_gls_tb -Irtl -Isyn/gls -I$(GLS_DIR)

$(GLS_TRACER): $(TB_DEPENDS) dv/tb/kmc_tests_trace.sv $(COVER_SINGLE) $(call rtl_list,single) rtl/kmc_single.f dv/tb/kmc_dut.sv \
	  syn/gls/kmc_gls_trace.sv syn/gls/kmc_gls_ports.vh
	mkdir -p $(GLS_DIR)
	$(VERILATOR) $(TB_FLAGS) -GNUM_PORTS=1 -GNUM_CHANNELS=1 -GECC_PRESENT=0 +define+KMC_DUT_SINGLE -Isyn/gls \
	  -Mdir $(GLS_DIR)/tb_trace -o Vtb_top -f rtl/kmc_single.f dv/tb/kmc_dut.sv $(TB_SOURCES) \
	  $(COVER_SINGLE) syn/gls/kmc_gls_trace.sv

$(GLS_NETLIST):
	$(MAKE) UNIT=kmc_single gls-synth

gls-synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth

$(GLS_TRACE): $(GLS_TRACER)
	$(GLS_TRACER) $(GLS_RUN) +gls_trace=$@.part > $(GLS_DIR)/rtl.log 2>&1
	grep -q '^TEST PASSED' $(GLS_DIR)/rtl.log
	mv $@.part $@

# Reset bits of the RTL
# With rst_n tied low, a register bit whose next value folds to a constant
# is one that reset sets. The macros are black boxes, as in synthesis. Every
# register is kept, because the hierarchical netlist keeps the flops behind
# module outputs that the single build leaves unused.
$(GLS_DIR)/rtl_reset.json: $(call rtl_list,single) rtl/kmc_single.f
	mkdir -p $(GLS_DIR)
	grep -v '/fake' rtl/kmc_single.f > $(GLS_DIR)/rtl.f
	yosys -q -l $(GLS_DIR)/rtl_reset.log -p "read_verilog -lib $(wildcard rtl/fake*.v); \
	  read_slang --unroll-limit=1000000 --top kmc_single -f $(GLS_DIR)/rtl.f; \
	  hierarchy -check -top kmc_single; proc; setattr -set keep 1 t:\$$dff; \
	  memory -nomap; memory_map; setattr -set keep 1 t:\$$dff; flatten; opt_clean; connect -set rst_n 1'b0; \
	  opt_expr -full; opt_clean; opt_expr -full; opt_clean; write_json $@"

$(GLS_DIR)/kmc_gls_flops.vh: $(GLS_NETLIST) $(GLS_DIR)/rtl_reset.json syn/gls/kmc_gls_flops.py
	syn/gls/kmc_gls_flops.py $(GLS_NETLIST) kmc_single u_build $(GLS_DIR)/rtl_reset.json \
	  $(GLS_DIR)/flops.txt > $@.part
	mv $@.part $@

$(GLS_DIR)/kmc_gls_cells.v: $(GLS_SEQ) syn/gls/kmc_gls_cells.py
	mkdir -p $(GLS_DIR)
	syn/gls/kmc_gls_cells.py $(GLS_SEQ) $@

$(GLS_DIR)/gls.vvp: $(GLS_DEPENDS)
	$(GLS_IVERILOG) -o $@ $(GLS_SOURCES) $(GLS_SEQ) > $(GLS_DIR)/iverilog.log 2>&1

$(GLS_DIR)/gls_random.vvp: $(GLS_DEPENDS) $(GLS_DIR)/kmc_gls_cells.v
	$(GLS_IVERILOG) -DKMC_GLS_RANDOM -o $@ $(GLS_SOURCES) $(GLS_DIR)/kmc_gls_cells.v \
	  > $(GLS_DIR)/iverilog_random.log 2>&1

.PHONY: gls-unknown $(addprefix gls-seed,$(GLS_SEEDS))
gls-unknown: $(GLS_DIR)/gls.vvp $(GLS_TRACE)
	rm -f $(GLS_DIR)/gls_unknown.log
	-vvp -n $< +trace=$(GLS_TRACE) > $(GLS_DIR)/gls_unknown.log 2>&1

$(addprefix gls-seed,$(GLS_SEEDS)): gls-seed%: $(GLS_DIR)/gls_random.vvp $(GLS_TRACE)
	rm -f $(GLS_DIR)/gls_seed$*.log
	-vvp -n $< +trace=$(GLS_TRACE) +start_seed=$* > $(GLS_DIR)/gls_seed$*.log 2>&1

gls: gls-unknown $(addprefix gls-seed,$(GLS_SEEDS))
	@status=0; \
	  for run in unknown $(addprefix seed,$(GLS_SEEDS)); do \
	    log=$(GLS_DIR)/gls_$$run.log; echo "$$run:"; tail -n 3 $$log; \
	    grep -q '^GLS PASSED' $$log || status=1; \
	  done; exit $$status

clean:
	rm -rf $(BUILD)
