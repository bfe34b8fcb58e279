# ----------------------------------------------------------------------------
# gl.mk : gate-level checks of the synthesized netlist
# ----------------------------------------------------------------------------
# Included by the top Makefile after its synthesis rules. Neither target runs
# in CI, because both need the netlist that make synth leaves behind. Point
# GL_NETLIST at another run's netlist to check that one instead.

GL_NETLIST       ?= $(SYNTH_DIR)/results/asap7/$(TOP)/base/1_2_yosys.v
GL_L_MAX         ?= $(SYNTH_L_MAX)
GL_TEST          ?= job_blind_l2
GL_SEED          ?= 1
GL_TIMEOUT       ?= 7200
GL_BUILD_TIMEOUT ?= 3600
GL_BUILD         := $(BUILD)/gl
GL_CELLS         := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_MODELS        := $(sort $(wildcard $(GL_CELLS)/*RVT*.v)) $(GL_CELLS)/empty.v
GL_GATES         := $(filter-out %_SEQ_RVT_TT_220101.v,$(GL_MODELS))
IVERILOG         := iverilog
VVP              := vvp

.PHONY: gl-test gl-reset gl-inputs

gl-inputs:
	@test -f "$(GL_NETLIST)" || { echo "gl: no netlist at $(GL_NETLIST), run make synth or set GL_NETLIST"; exit 1; }
	@test -f "$(GL_CELLS)/empty.v" || { echo "gl: no ASAP7 cell models in $(GL_CELLS), check FLOW_HOME"; exit 1; }

# ----------------------------------------------------------------------------
# Top-level test on the netlist
# ----------------------------------------------------------------------------
# The bench is the top-level one with the RTL replaced by the netlist and the
# package that the bench itself imports. The bound checkers reach into RTL
# internals, so they are left out. Verilator runs the cells two-state, from
# the random initial state of the RTL tests.
#
# Verilator 5.052 inlines cell instances in a time that grows about with the
# square of their number and had not finished a full-size netlist in 30
# minutes. Yosys therefore reads the netlist with the PDK's gate models,
# flattens it and writes one module of plain gates and flops for Verilator.
# The models are copied without their specify blocks and UDP tables, which
# Yosys cannot parse and no gate uses. The flops come from dv/gl/gl_flops.v
# instead, DFFHQx4 being the only flop cell. Yosys only removes unconnected
# wires and cells on the way, and the macros stay instances of their model.
#
# On the full-size netlist of about 330,000 cells the target takes about
# 15 minutes and at most 5.4 GB, most of it in the Verilator build, and
# job_blind_l2 runs in a few seconds. GL_BUILD_TIMEOUT bounds each build step.

GL_GATE_COPIES := $(addprefix $(GL_BUILD)/cells/,$(notdir $(GL_GATES)))
GL_FLAT        := $(GL_BUILD)/flat/$(TOP).v
GL_FLAT_SOURCE := $(GL_BUILD)/flat/netlist.txt

$(GL_BUILD)/cells/%.v: $(GL_CELLS)/%.v
	@mkdir -p $(@D)
	@sed -e '/^\s*specify/,/^\s*endspecify/d' -e '/^primitive/,/^endprimitive/d' $< > $@

GL_FLAT_SCRIPT := \
	read_verilog -lib $(MACRO_STUB); \
	read_verilog $(GL_GATE_COPIES) dv/gl/gl_flops.v; \
	read_verilog $(GL_NETLIST); \
	hierarchy -check -top $(TOP); \
	flatten; proc -noopt; opt_clean -purge; stat; \
	write_verilog -noattr $(GL_FLAT)

# The stamp holds the netlist's path and changes only with it, so pointing
# GL_NETLIST at an older netlist still rebuilds the flat one.
$(GL_FLAT_SOURCE): FORCE
	@mkdir -p $(@D)
	@echo '$(abspath $(GL_NETLIST))' | cmp -s - $@ || echo '$(abspath $(GL_NETLIST))' > $@

FORCE:

$(GL_FLAT): $(GL_NETLIST) $(GL_FLAT_SOURCE) $(GL_GATE_COPIES) dv/gl/gl_flops.v $(MACRO_STUB) | gl-inputs
	@mkdir -p $(@D)
	@echo "gl flatten: $(GL_NETLIST)"
	@TMPDIR=/tmp timeout $(GL_BUILD_TIMEOUT) $(YOSYS) -q -l $(@D)/yosys.log -p '$(GL_FLAT_SCRIPT)' \
	  > $(@D)/yosys.out 2>&1 || { rm -f $@; tail -n 40 $(@D)/yosys.out; exit 1; }

GL_TOP_SRCS := \
	$(MACRO_MODEL) \
	$(GL_FLAT) \
	rtl/hfs_pkg.sv \
	$(filter-out $(MACRO_MODEL) $(TOP_RTL_SRCS) rtl/checkers/%,$(top_SRCS))

GL_TOP_FLAGS := --binary -j 2 --timing --assert \
	--x-assign unique --x-initial unique --output-split-cfuncs 1000 \
	+define+HFS_GATE_LEVEL -GL_MAX=$(GL_L_MAX) \
	--top-module $(top_TOP) $(top_FLAGS)

$(GL_BUILD)/top/sim: $(GL_TOP_SRCS) $(top_CSRCS) $(top_DEPS) | gl-inputs
	@mkdir -p $(GL_BUILD)/top
	@rm -f $@
	@echo "gl build: $(top_TOP) on $(GL_NETLIST), bound checkers left out"
	@timeout $(GL_BUILD_TIMEOUT) $(VERILATOR) $(GL_TOP_FLAGS) -Mdir $(GL_BUILD)/top/obj -o ../sim \
	  $(GL_TOP_SRCS) $(top_CSRCS) \
	  > $(GL_BUILD)/top/build.log 2>&1 || { tail -n 40 $(GL_BUILD)/top/build.log; exit 1; }

gl-test: gl-inputs $(GL_BUILD)/top/sim
	@log=$(GL_BUILD)/top/$(GL_TEST).$(GL_SEED).log; \
	echo "gl run: $(GL_TEST), seed $(GL_SEED)"; \
	timeout $(GL_TIMEOUT) $(GL_BUILD)/top/sim +test=$(GL_TEST) +seed=$(GL_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GL_SEED) +verilator+quiet \
	  > $$log 2>&1 || echo "exit status $$?" >> $$log; \
	if grep -v '^- ' $$log | tail -n 1 | grep -qE '^(TEST PASSED|[1-9][0-9]* passed, 0 failed)$$'; then \
	  echo "PASS gl/$(GL_TEST).$(GL_SEED)"; \
	else \
	  echo "FAIL gl/$(GL_TEST).$(GL_SEED): see $$log"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Reset from X
# ----------------------------------------------------------------------------
# Icarus starts every flop and macro row at X. It reads the cell models
# unchanged and ignores their specify blocks, so the netlist runs with zero
# delay.

GL_RESET_SRCS := $(MACRO_MODEL) $(GL_MODELS) $(GL_NETLIST) dv/gl/tb_gl_reset.sv

$(GL_BUILD)/reset/sim.vvp: $(GL_RESET_SRCS) | gl-inputs
	@mkdir -p $(GL_BUILD)/reset
	@echo "gl build: tb_gl_reset on $(GL_NETLIST)"
	@$(IVERILOG) -g2012 -s tb_gl_reset -o $@ $(GL_RESET_SRCS) \
	  > $(GL_BUILD)/reset/build.log 2>&1 || { tail -n 40 $(GL_BUILD)/reset/build.log; exit 1; }

gl-reset: gl-inputs $(GL_BUILD)/reset/sim.vvp
	@log=$(GL_BUILD)/reset/reset.log; \
	echo "gl run: reset from X"; \
	timeout $(GL_TIMEOUT) $(VVP) -n $(GL_BUILD)/reset/sim.vvp > $$log 2>&1 \
	  || echo "exit status $$?" >> $$log; \
	if grep -qE '^[1-9][0-9]* passed, 0 failed$$' $$log && ! grep -q '^exit status' $$log; then \
	  echo "PASS gl/reset"; \
	else \
	  grep '^FAIL' $$log | head -n 20; echo "FAIL gl/reset: see $$log"; exit 1; \
	fi
