# ----------------------------------------------------------------------------
# tb.mk : decode-core testbench sources and test runs
# ----------------------------------------------------------------------------
# Included by the top Makefile after dv/model/model.mk, whose variables give
# the reference model's DPI sources, headers and include flags.

CORE_RTL_SRCS := \
	rtl/hfs_pkg.sv \
	rtl/hfs_polar_tables_pkg.sv \
	rtl/hfs_cfg_if.sv \
	rtl/hfs_chan_if.sv \
	rtl/hfs_code_if.sv \
	rtl/hfs_outcome_if.sv \
	rtl/hfs_decide_if.sv \
	rtl/hfs_bank_if.sv \
	rtl/hfs_store_if.sv \
	rtl/hfs_flop_array.sv \
	rtl/hfs_rf_1r1w.sv \
	rtl/hfs_sc_pe.sv \
	rtl/hfs_llr_mem.sv \
	rtl/hfs_sc_datapath.sv \
	rtl/hfs_psum_network.sv \
	rtl/hfs_path_bits.sv \
	rtl/hfs_path_prune.sv \
	rtl/hfs_path_crc.sv \
	rtl/hfs_path_unit.sv \
	rtl/hfs_sc_sequencer.sv \
	rtl/hfs_scl_core.sv \
	rtl/hfs_bank_array.sv

# Decode core against the model
core_TOP   := tb_core
core_SRCS  := \
	dv/models/fakeregfile_32x46.sv \
	$(CORE_RTL_SRCS) \
	rtl/checkers/hfs_core_checker.sv \
	rtl/checkers/hfs_path_checker.sv \
	rtl/checkers/hfs_bank_checker.sv \
	$(MODEL_DPI_PKG) \
	dv/tb/core/tb_core.sv
core_CSRCS := $(MODEL_DPI_SRCS)
core_DEPS  := $(MODEL_HDRS) dv/tb/core/tb_core.vlt
core_FLAGS := $(MODEL_VFLAGS) dv/tb/core/tb_core.vlt

# Path unit against its own reference of the selection
core_path_TOP   := tb_path_unit
core_path_SRCS  := \
	rtl/hfs_pkg.sv \
	rtl/hfs_polar_tables_pkg.sv \
	rtl/hfs_cfg_if.sv \
	rtl/hfs_outcome_if.sv \
	rtl/hfs_decide_if.sv \
	rtl/hfs_path_bits.sv \
	rtl/hfs_path_prune.sv \
	rtl/hfs_path_crc.sv \
	rtl/hfs_path_unit.sv \
	rtl/checkers/hfs_path_checker.sv \
	dv/tb/core/tb_path_unit.sv
core_path_DEPS  := dv/tb/core/tb_core.vlt
core_path_FLAGS := dv/tb/core/tb_core.vlt

# The same at L_MAX = 2, the smaller shipped build
core_path_l2_TOP   := tb_path_unit
core_path_l2_SRCS  := $(core_path_SRCS)
core_path_l2_DEPS  := $(core_path_DEPS)
core_path_l2_FLAGS := $(core_path_FLAGS) -GL_MAX=2

# Tests as <bench>/<test>.<seed>
CORE_TESTS := \
	core_path/random.1 \
	core_path/random.2 \
	core_path_l2/random.1 \
	core/sweep.1 \
	core/random.1 \
	core/random.2 \
	core/bound.1 \
	core/holdoff.1
