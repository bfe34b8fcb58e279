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

VERILATOR    := verilator
SLANG        := slang
YOSYS        := yosys
TEST_TIMEOUT := 1800

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# Each entry is <bench>/<test>.<seed>. It runs as build/<bench>/sim with
# +test=<test> +seed=<seed> and logs to build/<bench>/<test>.<seed>.log. The
# seed must be above 0, because Verilator draws a fresh seed for 0.

include dv/model/model.mk
include dv/tb/code/tb.mk
include dv/tb/rate/tb.mk
include dv/tb/core/tb.mk
include dv/tb/top/tb.mk

TESTS := \
	mem/random.1 \
	mem/random.2 \
	mem_full/random.1 \
	$(CODE_TESTS) \
	$(RATE_TESTS) \
	$(CORE_TESTS) \
	$(TOP_TESTS)

# Checks run by scripts: each is a make target below whose output is logged
# to $(BUILD)/script/<name>.log and judged like a test log.
SCRIPT_TESTS := stimulus model code-tables

.PHONY: script/stimulus script/model script/code-tables
script/stimulus:
	$(PYTHON) dv/scripts/check_cases.py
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
	@for file in $$(grep -v -e '^ *//' -e '^ *[-+]' $(FILELIST)); do \
	  [ -f $$file ] || { echo "elab: $$file is missing"; exit 1; }; \
	done
	@for build in $(SHIPPED); do \
	  echo "elab: $(TOP) $$build"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(TOP)_$${build//=/_}.log \
	    -p "read_slang --top $(TOP) -G $$build $(MACRO_STUB) -f $(FILELIST); $(ELAB_CHECKS)"; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Every log is removed first and the runs keep going past failures. A test
# passes when its last line, skipping the lines Verilator adds at $finish, is
# TEST PASSED or a closing count with no failure. A missing binary or log counts as a failure.

VERILATOR_FLAGS := --binary -j 2 --timing --assert -Wall \
	--x-assign unique --x-initial unique
CFLAGS          := -std=c11 -O2 -Wall -Wextra -Werror

TEST_LOGS := $(addprefix $(BUILD)/,$(addsuffix .log,$(TESTS)))
BENCHES   := $(sort $(foreach test,$(TESTS),$(firstword $(subst /, ,$(test)))))

test:
	@rm -f $(TEST_LOGS) $(addprefix $(BUILD)/script/,$(addsuffix .log,$(SCRIPT_TESTS)))
	@mkdir -p $(BUILD)/script
	@$(MAKE) --no-print-directory -k $(addprefix run/,$(TESTS)) || true
	@for check in $(SCRIPT_TESTS); do \
	  echo "run: script/$$check"; \
	  $(MAKE) --no-print-directory script/$$check > $(BUILD)/script/$$check.log 2>&1 \
	    || echo "exit status $$?" >> $(BUILD)/script/$$check.log; \
	done
	@passed=0; failed=0; \
	for check in $(SCRIPT_TESTS); do \
	  log=$(BUILD)/script/$$check.log; \
	  if grep -v -e '^- ' -e '^make' $$log | tail -n 1 | grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$$'; then \
	    echo "PASS script/$$check"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL script/$$check: see $$log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	for test in $(TESTS); do \
	  bench=$${test%%/*}; log=$(BUILD)/$$test.log; \
	  if [ ! -x $(BUILD)/$$bench/sim ]; then \
	    echo "FAIL $$test: no binary, see $(BUILD)/$$bench/build.log"; failed=$$((failed + 1)); \
	  elif [ ! -f $$log ]; then \
	    echo "FAIL $$test: no log"; failed=$$((failed + 1)); \
	  elif ! grep -v '^- ' $$log | tail -n 1 | grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$$'; then \
	    echo "FAIL $$test: see $$log"; failed=$$((failed + 1)); \
	  else \
	    echo "PASS $$test"; passed=$$((passed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Bench build, Verilator or C
define BENCH_RULES
$(BUILD)/$(1)/sim: $$($(1)_SRCS) $$($(1)_CSRCS) $$($(1)_DEPS) $(WAIVERS)
	@mkdir -p $(BUILD)/$(1)
	@echo "build: $(1)"
	@$$(if $$($(1)_TOP), \
	  $(VERILATOR) $(VERILATOR_FLAGS) --top-module $$($(1)_TOP) \
	    -Mdir $(BUILD)/$(1)/obj -o ../sim $$($(1)_FLAGS) $(WAIVERS) \
	    $$($(1)_SRCS) $$($(1)_CSRCS), \
	  $$(if $$($(1)_CSRCS), \
	    $(CC) $(CFLAGS) -o $$@ $$($(1)_CSRCS) -lm, \
	    { echo "bench $(1) has no sources"; false; })) \
	  > $(BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
endef

# Test run; a non-zero exit appends a line, so the log no longer passes
define TEST_RULE
.PHONY: run/$(1)
run/$(1): $(BUILD)/$(2)/sim
	@echo "run: $(1)"
	@timeout $(TEST_TIMEOUT) $(BUILD)/$(2)/sim +test=$(3) +seed=$(4) \
	  $$(if $$($(2)_TOP),+verilator+rand+reset+2 +verilator+seed+$(4) +verilator+quiet) \
	  $$($(2)_ARGS) > $(BUILD)/$(1).log 2>&1 \
	  || echo "exit status $$$$?" >> $(BUILD)/$(1).log
endef

test_bench = $(firstword $(subst /, ,$(1)))
test_name  = $(basename $(notdir $(1)))
test_seed  = $(patsubst .%,%,$(suffix $(notdir $(1))))

$(foreach bench,$(BENCHES),$(eval $(call BENCH_RULES,$(bench))))
$(foreach test,$(TESTS), \
	$(if $(filter-out 0,$(call test_seed,$(test))),,$(error test $(test) needs a seed above 0)) \
	$(eval $(call TEST_RULE,$(test),$(call test_bench,$(test)),$(call test_name,$(test)),$(call test_seed,$(test)))))


# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Every row of the table is a deliberate bug, applied to its own copy of the
# tree under $(BUILD)/mutants/<id>/ and run there against its test.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_JOBS  := 2

.PHONY: mutants

mutants:
	python3 dv/mutants/mutants.py run --table $(MUTANT_TABLE) \
	  --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)
