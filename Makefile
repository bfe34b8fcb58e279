# ----------------------------------------------------------------------------
# Makefile : lint, elaboration and tests of Heifer-SCL
# ----------------------------------------------------------------------------

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD        := build
TOP          := hfs_top
FILELIST     := rtl/hfs_top.f
WAIVERS      := rtl/lint_waivers.vlt
MACRO_MODEL  := dv/models/fakeregfile_32x46.sv
MACRO_STUB   := syn/fakeregfile_32x46_bb.v
SHIPPED      := L_MAX=8 L_MAX=2

DEMOD_TOP          := hfs_demod_top
DEMOD_FILELIST     := rtl/hfs_demod_top.f
DEMOD_MACRO_MODELS := dv/models/fakeregfile_128x64.sv dv/models/fakeram7_128x64.sv
DEMOD_MACRO_STUBS  := syn/fakeregfile_128x64_bb.v syn/fakeram7_128x64_bb.v

VERILATOR    := verilator
SLANG        := slang
YOSYS        := yosys
TEST_TIMEOUT := 1800
JOBS         := $(shell nproc)

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# Each entry is <bench>/<test>.<seed>. It runs as build/coverage/<bench>/sim
# with +test=<test> +seed=<seed> and logs to
# build/coverage/<bench>/<test>.<seed>.log. The seed must be above 0, because
# Verilator draws a fresh seed for 0.

include dv/model/model.mk
include dv/tb/code/tb.mk
include dv/tb/rate/tb.mk
include dv/tb/core/tb.mk
include dv/tb/top/tb.mk
include dv/model/demod_model.mk
include dv/tb/demod/tb.mk
include dv/tb/demod_units/tb.mk
include dv/tb/chain/tb.mk

DEMOD_SCRIPT_TESTS += demod-stimulus

TESTS := \
	mem/random.1 \
	mem/random.2 \
	mem_full/random.1 \
	$(CODE_TESTS) \
	$(RATE_TESTS) \
	$(CORE_TESTS) \
	$(TOP_TESTS) \
	$(DEMOD_UNIT_TESTS) \
	$(DEMOD_TESTS) \
	$(CHAIN_TESTS)

# Checks run by scripts: each is a make target below whose output is logged
# to $(BUILD)/script/<name>.log and judged like a test log.
SCRIPT_TESTS := stimulus model code-tables $(DEMOD_SCRIPT_TESTS)

# Tests that are known to fail, each listed with its reason in
# doc/known_issues.rst. They still run and their result is printed, but a
# failure does not fail the target, and their runs are left out of coverage.
TESTS_KNOWN_FAILING :=

.PHONY: script/stimulus script/model script/code-tables script/demod-stimulus
script/stimulus:
	$(PYTHON) dv/scripts/check_cases.py
script/demod-stimulus:
	$(PYTHON) dv/scripts/check_demod_cases.py
script/model: model-check
script/code-tables: code-tables

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
# <bench>_TOP    top module of a Verilator bench, empty for a plain C program
# <bench>_SRCS   SystemVerilog sources in compile order
# <bench>_CSRCS  C sources (DPI-C, or the whole C program)
# <bench>_DEPS   other files whose change forces a rebuild (headers)
# <bench>_FLAGS  extra Verilator options
# <bench>_ARGS   extra run-time arguments

mem_TOP        := tb_rf
mem_SRCS       := $(MACRO_MODEL) rtl/hfs_flop_array.sv rtl/hfs_rf_1r1w.sv dv/tb/mem/tb_rf.sv

mem_full_TOP   := tb_rf
mem_full_SRCS  := $(mem_SRCS)
mem_full_FLAGS := -GWIDTH=92 -GDEPTH=32

# ----------------------------------------------------------------------------
# Top-level targets
# ----------------------------------------------------------------------------
.PHONY: all lint elab test clean

all: lint elab test

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Verilator gets the macro model, because it needs the port list of every
# instance. slang runs its default warnings as errors.

lint:
	@for build in $(SHIPPED); do \
	  echo "lint: $(TOP) $$build"; \
	  $(VERILATOR) --lint-only -Wall --quiet --top-module $(TOP) -G$$build \
	    $(WAIVERS) $(MACRO_MODEL) -f $(FILELIST); \
	  $(SLANG) -q -Werror --top $(TOP) -G $$build \
	    $(MACRO_MODEL) -f $(FILELIST); \
	done
	@echo "lint: $(DEMOD_TOP)"
	@$(VERILATOR) --lint-only -Wall --quiet --top-module $(DEMOD_TOP) \
	  $(WAIVERS) $(DEMOD_MACRO_MODELS) -f $(DEMOD_FILELIST)
	@$(SLANG) -q -Werror --top $(DEMOD_TOP) $(DEMOD_MACRO_MODELS) -f $(DEMOD_FILELIST)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# read_slang lowers an incomplete always_comb to a mux loop rather than a
# latch, so check -assert catches it as a logic loop. It also drives an
# undriven variable with x, which only Verilator's UNDRIVEN reports. A missing
# source gives no more than "Bad command", so the file list is checked first.

ELAB_CHECKS := hierarchy -check -top $(TOP); proc; flatten; \
	select -assert-none t:\$$*latch* t:\$$sr; check -assert

elab:
	@mkdir -p $(BUILD)/elab
	@for file in $$(grep -h -v -e '^ *//' -e '^ *[-+]' $(FILELIST) $(DEMOD_FILELIST)); do \
	  [ -f $$file ] || { echo "elab: $$file is missing"; exit 1; }; \
	done
	@echo "elab: $(DEMOD_TOP)"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(DEMOD_TOP).log \
	  -p "read_slang --top $(DEMOD_TOP) $(DEMOD_MACRO_STUBS) -f $(DEMOD_FILELIST); $(subst $(TOP),$(DEMOD_TOP),$(ELAB_CHECKS))"
	@for build in $(SHIPPED); do \
	  echo "elab: $(TOP) $$build"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(TOP)_$${build//=/_}.log \
	    -p "read_slang --top $(TOP) -G $$build $(MACRO_STUB) -f $(FILELIST); $(ELAB_CHECKS)"; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Every Verilator bench is built once with line and user coverage under
# $(COVERAGE)/<bench>/, and every test runs once there, writing its log and
# its coverage data side by side. make test judges these runs and make
# coverage merges their data, so make test coverage runs each test once. With
# TEST_COVERAGE empty the benches are built without coverage under
# $(BUILD)/<bench>/ and the runs log there, which is how the mutants run.
#
# The runs target removes every log first, builds all benches, then starts
# the runs and the script checks, JOBS at a time, and keeps going past
# failures. Every sub-make is given its goals explicitly and is skipped when
# it has none, because a bare make would run the default goal and recurse. The generated headers in the benches' dependencies are made
# before the benches, because a bench that waits for one loses its place in
# the build order. A test passes when its last line, skipping the lines
# Verilator adds at $finish, is TEST PASSED or a closing count with no
# failure. A missing binary or log counts as a failure.

VERILATOR_FLAGS := --binary -j 2 --timing --assert -Wall \
	--x-assign unique --x-initial unique
CFLAGS          := -std=c11 -O2 -Wall -Wextra -Werror

# Coverage counters keep Verilator from splitting vectors that are built bit
# by bit, so it reports UNOPTFLAT on them. The warning is about speed only.

COVERAGE        := $(BUILD)/coverage
COVERAGE_VFLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT
TEST_COVERAGE   := yes
RUNS            := $(if $(TEST_COVERAGE),$(COVERAGE),$(BUILD))

reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
unique  = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))

test_bench = $(firstword $(subst /, ,$(1)))
test_name  = $(basename $(notdir $(1)))
test_seed  = $(patsubst .%,%,$(suffix $(notdir $(1))))

# The top-level benches come last in the list and build and run longest, so
# the runs start from the end of the list.
BENCHES     := $(call unique,$(foreach test,$(TESTS),$(call test_bench,$(test))))
RUN_ORDER   := $(call reverse,$(TESTS))
RUN_LOGS    := $(addprefix $(RUNS)/,$(addsuffix .log,$(TESTS)))
RUN_DATA    := $(RUN_LOGS:.log=.dat)
RUN_SIMS    := $(addprefix $(RUNS)/,$(addsuffix /sim,$(call reverse,$(BENCHES))))
RUN_DEPS     = $(sort $(foreach bench,$(BENCHES),$($(bench)_DEPS)))
SCRIPT_LOGS := $(addprefix $(BUILD)/script/,$(addsuffix .log,$(SCRIPT_TESTS)))

.PHONY: runs

runs:
	@rm -f $(RUN_LOGS) $(RUN_DATA) $(SCRIPT_LOGS)
	@mkdir -p $(BUILD)/script
	@$(if $(RUN_DEPS),$(MAKE) --no-print-directory -s -k -j $(JOBS) $(RUN_DEPS) || true)
	@$(if $(RUN_SIMS),$(MAKE) --no-print-directory -k -j $(JOBS) $(RUN_SIMS) || true)
	@goals="$(addprefix script-run/,$(SCRIPT_TESTS))"; \
	for test in $(RUN_ORDER); do \
	  if [ -x $(RUNS)/$${test%%/*}/sim ]; then goals="$$goals run/$$test"; fi; \
	done; \
	if [ -n "$${goals// /}" ]; then \
	  $(MAKE) --no-print-directory -k -j $(JOBS) $$goals || true; \
	fi

test: runs
	@passed=0; failed=0; \
	for check in $(SCRIPT_TESTS); do \
	  log=$(BUILD)/script/$$check.log; \
	  if [ ! -f $$log ]; then \
	    echo "FAIL script/$$check: no log"; failed=$$((failed + 1)); \
	  elif grep -v -e '^- ' -e '^make' $$log | tail -n 1 | grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$$'; then \
	    echo "PASS script/$$check"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL script/$$check: see $$log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	known=0; \
	for test in $(TESTS); do \
	  bench=$${test%%/*}; log=$(RUNS)/$$test.log; \
	  verdict=""; \
	  if [ ! -x $(RUNS)/$$bench/sim ]; then \
	    verdict="no binary, see $(RUNS)/$$bench/build.log"; \
	  elif [ ! -f $$log ]; then \
	    verdict="no log"; \
	  elif ! grep -v '^- ' $$log | tail -n 1 | grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$$'; then \
	    verdict="see $$log"; \
	  fi; \
	  if [ -z "$$verdict" ]; then \
	    echo "PASS $$test"; passed=$$((passed + 1)); \
	  elif [[ " $(TESTS_KNOWN_FAILING) " == *" $$test "* ]]; then \
	    echo "KNOWN FAIL $$test: $$verdict, listed in doc/known_issues.rst"; known=$$((known + 1)); \
	  else \
	    echo "FAIL $$test: $$verdict"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures, listed in doc/known_issues.rst"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Bench build, Verilator or C, in folder $(2) with extra Verilator options
# $(3). The old binary is removed first, so a failed build leaves none.
define BENCH_RULES
$(2)/$(1)/sim: $$($(1)_SRCS) $$($(1)_CSRCS) $$($(1)_DEPS) $(WAIVERS)
	@mkdir -p $(2)/$(1)
	@rm -f $$@
	@echo "build: $(2)/$(1)"
	@$$(if $$($(1)_TOP), \
	  $(VERILATOR) $(VERILATOR_FLAGS) $(3) --top-module $$($(1)_TOP) \
	    -Mdir $(2)/$(1)/obj -o ../sim $$($(1)_FLAGS) $(WAIVERS) \
	    $$($(1)_SRCS) $$($(1)_CSRCS), \
	  $$(if $$($(1)_CSRCS), \
	    $(CC) $(CFLAGS) -o $$@ $$($(1)_CSRCS) -lm, \
	    { echo "bench $(1) has no sources"; false; })) \
	  > $(2)/$(1)/build.log 2>&1 || { tail -n 40 $(2)/$(1)/build.log; exit 1; }
endef

# Test run; a non-zero exit appends a line, so the log no longer passes
define TEST_RULE
.PHONY: run/$(1)
run/$(1): $(RUNS)/$(2)/sim
	@echo "run: $(1)"
	@timeout $(TEST_TIMEOUT) $(RUNS)/$(2)/sim +test=$(3) +seed=$(4) \
	  $$(if $$($(2)_TOP),+verilator+rand+reset+2 +verilator+seed+$(4) +verilator+quiet \
	    $(if $(TEST_COVERAGE),+verilator+coverage+file+$(RUNS)/$(1).dat)) \
	  $$($(2)_ARGS) > $(RUNS)/$(1).log 2>&1 \
	  || echo "exit status $$$$?" >> $(RUNS)/$(1).log
endef

# Script check; a non-zero exit appends a line, as above
define SCRIPT_RULE
.PHONY: script-run/$(1)
script-run/$(1):
	@echo "run: script/$(1)"
	@$(MAKE) --no-print-directory script/$(1) > $(BUILD)/script/$(1).log 2>&1 \
	  || echo "exit status $$$$?" >> $(BUILD)/script/$(1).log
endef

$(foreach bench,$(BENCHES),$(eval $(call BENCH_RULES,$(bench),$(BUILD),)))
$(foreach bench,$(BENCHES),$(eval $(call BENCH_RULES,$(bench),$(COVERAGE),$(COVERAGE_VFLAGS))))
$(foreach check,$(SCRIPT_TESTS),$(eval $(call SCRIPT_RULE,$(check))))
$(foreach test,$(TESTS), \
	$(if $(filter-out 0,$(call test_seed,$(test))),,$(error test $(test) needs a seed above 0)) \
	$(eval $(call TEST_RULE,$(test),$(call test_bench,$(test)),$(call test_name,$(test)),$(call test_seed,$(test)))))

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The report merges the coverage data of the test runs with
# verilator_coverage and counts the line points of rtl/*.sv, which hold every
# branch arm. The unit benches reach what the top level cannot, such as N = 32
# and 64 in the decode core.

COVERAGE_MIN        := 90
COVERAGE_CHECKER    := rtl/checkers/hfs_cover_checker.sv
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_GENERATED  := rtl/hfs_polar_tables_pkg.sv

# The PDCCH demodulator's RTL is left out of the gate until its coverage
# closure, which doc/known_issues.rst lists.
COVERAGE_LATER      := $(wildcard rtl/hfs_demod_*.sv) rtl/hfs_rf_1r1w_128x64.sv rtl/hfs_ram_1p_128x64.sv
COVERAGE_BENCHES    := $(foreach bench,$(BENCHES),$(if $($(bench)_TOP),$(bench)))
# The chain bench is left out of the merge. After a reset of both blocks it
# leaves the decoder idle for a whole load with unreset datapath registers
# holding random values, and the combinational logic behind them then reaches
# branches that the exclusions show no hypothesis can take.
COVERAGE_TESTS      := $(filter-out $(TESTS_KNOWN_FAILING) chain/%,$(filter $(addsuffix /%,$(COVERAGE_BENCHES)),$(TESTS)))

.PHONY: coverage

coverage: runs
	@[ -n "$(TEST_COVERAGE)" ] || { echo "coverage: TEST_COVERAGE is empty, so the runs carry no data"; exit 1; }
	@$(PYTHON) dv/coverage/coverage_report.py --build $(COVERAGE) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --checker $(COVERAGE_CHECKER) \
	  $(addprefix --skip ,$(COVERAGE_GENERATED) $(COVERAGE_LATER)) --minimum $(COVERAGE_MIN) $(COVERAGE_TESTS)

# ----------------------------------------------------------------------------
# Link level
# ----------------------------------------------------------------------------
# Not part of CI, because it takes several minutes. The frames and jobs are
# written under $(BUILD)/link, and each RTL run logs beside its job.

LINK_DIR := $(BUILD)/link

.PHONY: link

link: $(MODEL_CLI) $(BUILD)/top/sim
	$(PYTHON) dv/scripts/gen_link.py --out $(LINK_DIR)
	$(PYTHON) dv/scripts/link_compare.py --cli $(MODEL_CLI) --sim $(BUILD)/top/sim \
	  --link $(LINK_DIR)

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
# Both run the OpenROAD flow in $(FLOW_HOME) from syn/config.mk and
# syn/constraints.sdc, and both start from empty folders, because the flow
# does not notice a change of parameters. synth takes the whole block and
# stops at the floorplan, where the netlist is timed before any buffer is
# added. pnr lays out the pieces of syn/config.mk one after another, each in
# $(PNR_DIR)/<piece>, and stops a piece after synthesis when it is past the
# cell limit. One piece runs alone as pnr/<piece>.

FLOW_CONFIG := $(CURDIR)/syn/config.mk
FLOW_REPORT := $(CURDIR)/syn/report.tcl
FLOW_JOBS   := 4
FLOW_STEPS  := logs objects reports results
SYNTH_DIR   := $(abspath $(BUILD)/syn)
SYNTH_DEMOD_DIR := $(abspath $(BUILD)/syn_demod)
SYNTH_L_MAX := 8
PNR_DIR     := $(abspath $(BUILD)/pnr)
PNR_PIECES  := control result front chan core code

flow_make = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(1) HFS_PIECE=$(2) L_MAX=$(SYNTH_L_MAX) \
	NUM_CORES=$(FLOW_JOBS)

flow_report = HFS_STAGE=$(3) $(call flow_make,$(1),$(2)) run \
	RUN_SCRIPT=$(FLOW_REPORT) RUN_LOG_NAME_STEM=hfs_$(3)

.PHONY: synth synth-demod pnr flow-home $(addprefix pnr/,$(PNR_PIECES)) $(addprefix pnr-report/,$(PNR_PIECES))

flow-home:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold the OpenROAD flow"; exit 1; }

synth: flow-home
	rm -rf $(addprefix $(SYNTH_DIR)/,$(FLOW_STEPS))
	$(call flow_make,$(SYNTH_DIR),top) synth 2_1_floorplan
	$(call flow_report,$(SYNTH_DIR),top,synth)

# The PDCCH demodulator alone, with its own limits in the report
synth-demod: flow-home
	rm -rf $(addprefix $(SYNTH_DEMOD_DIR)/,$(FLOW_STEPS))
	$(call flow_make,$(SYNTH_DEMOD_DIR),demod) synth 2_1_floorplan
	$(call flow_report,$(SYNTH_DEMOD_DIR),demod,synth)

# The pieces run one at a time whatever -j says, because one layout takes
# most of the memory of the machine.
pnr: flow-home
	@rm -f $(foreach piece,$(PNR_PIECES),$(PNR_DIR)/$(piece)/verdict)
	@$(MAKE) --no-print-directory -j1 -k $(addprefix pnr/,$(PNR_PIECES)) || true
	@passed=0; failed=0; \
	for piece in $(PNR_PIECES); do \
	  if [ "$$(cat $(PNR_DIR)/$$piece/verdict 2>/dev/null)" = pass ]; then \
	    echo "PASS pnr/$$piece"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL pnr/$$piece: see $(PNR_DIR)/$$piece/logs"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(addprefix pnr/,$(PNR_PIECES)): pnr/%: flow-home
	rm -rf $(addprefix $(PNR_DIR)/$*/,$(FLOW_STEPS) verdict)
	$(call flow_make,$(PNR_DIR)/$*,$*) synth
	$(call flow_report,$(PNR_DIR)/$*,$*,size)
	$(call flow_make,$(PNR_DIR)/$*,$*) finish
	$(call flow_report,$(PNR_DIR)/$*,$*,pnr)
	echo pass > $(PNR_DIR)/$*/verdict

# Times a piece that is already laid out against the present SDC, with no new
# layout.
$(addprefix pnr-report/,$(PNR_PIECES)): pnr-report/%: flow-home
	$(call flow_report,$(PNR_DIR)/$*,$*,pnr)

include dv/gl/gl.mk

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
# Each task of dv/formal/<unit>.sby runs as its own sby call in
# $(FORMAL)/<unit>_<task>/, JOBS tasks at a time. Units with a longer sby
# timeout start first, because they are expected to run longest. A task
# passes only on sby's PASS, so FAIL, ERROR, UNKNOWN, TIMEOUT and a missing
# status all fail, and so does a file without a [tasks] section. Each line
# names the mode, engine and depth of its task: a k-induction proof states its
# k, a bounded check its depth in cycles.

FORMAL          := $(BUILD)/formal
FORMAL_UNITS    := $(basename $(notdir $(shell \
	for file in $(wildcard dv/formal/*.sby); do \
	  echo "$$(awk '$$1 == "timeout" { print $$2; exit }' $$file) $$file"; \
	done | sort -k 1,1nr | cut -d ' ' -f 2)))
FORMAL_SBY_JOBS := 2
FORMAL_TIMEOUT  := 900
SBY             := sby

# Tasks that are known to fail and are listed with their reason in
# doc/known_issues.rst. They still run, and their result is printed, but a
# failure does not fail the target. A listed task that passes counts as a pass.
FORMAL_KNOWN_FAILING :=

formal_tasks = $(or $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;p;}' dv/formal/$(1).sby),untasked)
FORMAL_TASKS = $(foreach unit,$(FORMAL_UNITS),$(addprefix $(unit)/,$(call formal_tasks,$(unit))))

.PHONY: formal

formal:
	@mkdir -p $(FORMAL)
	@$(if $(FORMAL_TASKS),$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix formal-run/,$(FORMAL_TASKS)) || true)
	@passed=0; failed=0; known=0; \
	for unit_task in $(FORMAL_TASKS); do \
	  run=$(FORMAL)/$${unit_task/\//_}; \
	  status=$$(cut -d ' ' -f 1 $$run/status 2>/dev/null || true); \
	  seconds=$$(cut -d ' ' -f 3 $$run/status 2>/dev/null || true); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$run/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$run/config.sby 2>/dev/null); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' $$run/config.sby 2>/dev/null); \
	  case "$$mode:$$engine" in \
	    prove:abc*) kind="proof by $$engine" ;; \
	    prove:*)    kind="proof by k-induction with k=$$depth, $$engine" ;; \
	    bmc:*)      kind="bounded check to depth $$depth, $$engine" ;; \
	    cover:*)    kind="covers within depth $$depth, $$engine" ;; \
	    *)          kind="no result" ;; \
	  esac; \
	  if [ "$$status" = PASS ]; then \
	    echo "PASS $$unit_task: $$kind, $${seconds}s"; passed=$$((passed + 1)); \
	  elif [[ " $(FORMAL_KNOWN_FAILING) " == *" $$unit_task "* ]]; then \
	    echo "KNOWN FAIL $$unit_task: $${status:-no status} ($$kind), see $$run/logfile.txt and doc/known_issues.rst"; \
	    known=$$((known + 1)); \
	  else \
	    echo "FAIL $$unit_task: $${status:-no status} ($$kind), see $$run/logfile.txt"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures, listed in doc/known_issues.rst"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# One task in a folder of its own. The folder also holds the task's status
# database, because tasks of one unit that share sby's default database can
# meet in it and fail with an I/O error. A file without tasks runs untasked and
# leaves no <unit>_untasked status, so it fails as above.
define FORMAL_RULE
.PHONY: formal-run/$(1)/$(2)
formal-run/$(1)/$(2):
	@echo "formal: $(1)/$(2)"
	@rm -rf $(FORMAL)/$(1)_$(2)
	@TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -j $(FORMAL_SBY_JOBS) \
	  -d $(FORMAL)/$(1)_$(2) dv/formal/$(1).sby $(filter-out untasked,$(2)) \
	  > $(FORMAL)/$(1)_$(2).log 2>&1 || true
endef

$(foreach unit_task,$(FORMAL_TASKS), \
	$(eval $(call FORMAL_RULE,$(firstword $(subst /, ,$(unit_task))),$(lastword $(subst /, ,$(unit_task))))))

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Every row of the table is a deliberate bug, applied to its own copy of the
# tree under $(BUILD)/mutants/<id>/ and run there against its test. A
# Verilator build compiles two files at a time, so the runner starts at most
# half of JOBS builds at once. A row keeps only its logs once it has a result,
# because 33 kept builds take about 7.5 GB. A row whose test is eqy/<id> runs
# the proof dv/mutants/eqy/<id>.eqy and its controls instead of a test.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_JOBS  := $(JOBS)
EQY          := eqy

.PHONY: mutants

mutants:
	python3 dv/mutants/mutants.py run --table $(MUTANT_TABLE) \
	  --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --eqy $(EQY)
