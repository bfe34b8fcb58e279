# ----------------------------------------------------------------------------
# tb.mk : code-constructor testbench sources and test runs
# ----------------------------------------------------------------------------
# Included by the top Makefile together with dv/model/model.mk and ahead of
# its bench rules. The model variables are expanded late, so the order of the
# two includes does not matter.

CODE_RTL_SRCS := \
	rtl/hfs_pkg.sv \
	rtl/hfs_polar_tables_pkg.sv \
	rtl/hfs_hyp_if.sv \
	rtl/hfs_code_if.sv \
	rtl/hfs_polar_rom.sv \
	rtl/hfs_code_pi_table.sv \
	rtl/hfs_code_node_table.sv \
	rtl/hfs_code_constructor.sv

code_TOP   := tb_code
code_SRCS   = \
	$(CODE_RTL_SRCS) \
	rtl/checkers/hfs_code_checker.sv \
	$(MODEL_DPI_PKG) \
	dv/tb/code/tb_code.sv
code_CSRCS  = $(MODEL_DPI_SRCS)
code_DEPS   = $(MODEL_HDRS) dv/tb/code/tb_code.vlt
code_FLAGS  = $(MODEL_VFLAGS) dv/tb/code/tb_code.vlt

# Tests as <bench>/<test>.<seed>
CODE_TESTS := \
	code/single.1 \
	code/single.2 \
	code/stream.1 \
	code/stream.2 \
	code/reset.1

# ----------------------------------------------------------------------------
# Tables against py3gpp
# ----------------------------------------------------------------------------
# The package is checked against py3gpp, and so is what the constructor built
# for every case of one run: crc_init always, frozen set and pattern where the
# code repeats.

CODE_OBSERVED := $(BUILD)/code/observed.txt

.PHONY: code-tables
code-tables: $(BUILD)/code/sim
	@$(BUILD)/code/sim +test=single +seed=1 +observed=$(CODE_OBSERVED) \
	  > $(BUILD)/code/observed.log 2>&1
	@grep -qx "TEST PASSED" $(BUILD)/code/observed.log
	@python3 dv/tb/code/check_tables.py --observed $(CODE_OBSERVED)
