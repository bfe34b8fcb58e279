# ----------------------------------------------------------------------------
# tb.mk : rate recovery testbench sources
# ----------------------------------------------------------------------------
# Included by the top Makefile together with dv/model/model.mk and ahead of
# its bench rules. The model variables are expanded late, so the order of the
# two includes does not matter.

rate_TOP   := tb_rate
rate_SRCS   = \
	rtl/hfs_pkg.sv \
	rtl/hfs_stream_if.sv \
	rtl/hfs_hyp_if.sv \
	rtl/hfs_cce_rd_if.sv \
	rtl/hfs_store_if.sv \
	rtl/hfs_bank_if.sv \
	rtl/hfs_chan_if.sv \
	$(MACRO_MODEL) \
	rtl/hfs_flop_array.sv \
	rtl/hfs_rf_1r1w.sv \
	rtl/hfs_flop_1w2r.sv \
	rtl/hfs_bank_array.sv \
	rtl/hfs_cce_buffer.sv \
	rtl/hfs_rate_recovery.sv \
	rtl/hfs_chan_buffer.sv \
	rtl/checkers/hfs_front_checker.sv \
	rtl/checkers/hfs_rate_checker.sv \
	rtl/checkers/hfs_bank_checker.sv \
	$(MODEL_DPI_PKG) \
	dv/tb/rate/tb_rate.sv
rate_CSRCS  = $(MODEL_DPI_SRCS)
rate_DEPS   = $(MODEL_HDRS)
rate_FLAGS  = $(MODEL_VFLAGS) dv/tb/rate/tb_rate.vlt

# Tests as <bench>/<test>.<seed>
RATE_TESTS := \
	rate/directed.1 \
	rate/random.1 \
	rate/random.2 \
	rate/random.3 \
	rate/random.1228 \
	rate/reset.1 \
	rate/small_codes.1 \
	rate/small_codes.2
