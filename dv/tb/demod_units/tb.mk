# ----------------------------------------------------------------------------
# tb.mk : demodulator unit benches and their test runs
# ----------------------------------------------------------------------------
# Included by the top Makefile after the demodulator model's makefile. The
# units' own submodules and memory wrappers are found by name under rtl/, so
# any demodulator source is a dependency of both benches.

DEMOD_UNIT_IFS := \
	rtl/hfs_demod_pkg.sv \
	rtl/hfs_demod_cfg_if.sv \
	rtl/hfs_demod_load_if.sv \
	rtl/hfs_demod_cmd_if.sv \
	rtl/hfs_demod_pilot_if.sv \
	rtl/hfs_demod_dmrs_if.sv \
	rtl/hfs_demod_ring_if.sv \
	rtl/hfs_demod_store_if.sv \
	rtl/hfs_demod_chan_if.sv \
	rtl/hfs_demod_resid_if.sv

DEMOD_UNIT_DEPS   = $(DEMOD_MODEL_HDRS) dv/tb/demod_units/tb_demod_units.vlt \
	$(wildcard rtl/hfs_demod_*.sv) rtl/hfs_flop_array.sv rtl/hfs_rf_1r1w_128x64.sv \
	rtl/hfs_ram_1p_128x64.sv
DEMOD_UNIT_FLAGS  = --timescale 1ns/1ps $(DEMOD_MODEL_VFLAGS) -y rtl -y dv/models \
	dv/tb/demod_units/tb_demod_units.vlt

# Estimator, combiner and noise unit, with the bench as intake, DMRS
# generator, ring, store and registers
demod_backend_TOP   := tb_demod_backend
demod_backend_SRCS   = \
	$(DEMOD_UNIT_IFS) \
	rtl/hfs_demod_estimator.sv \
	rtl/hfs_demod_combiner.sv \
	rtl/hfs_demod_noise.sv \
	rtl/checkers/demod/hfs_demod_estimator_checker.sv \
	rtl/checkers/demod/hfs_demod_combiner_checker.sv \
	rtl/checkers/demod/hfs_demod_noise_checker.sv \
	$(DEMOD_MODEL_DPI_PKG) \
	dv/tb/demod_units/hfs_demod_unit_tb_pkg.sv \
	dv/tb/demod_units/tb_demod_backend.sv
demod_backend_CSRCS  = $(DEMOD_MODEL_SRCS)
demod_backend_DEPS   = $(DEMOD_UNIT_DEPS)
demod_backend_FLAGS  = $(DEMOD_UNIT_FLAGS)

# Emitter, with the bench as command queue and data store
demod_emitter_TOP   := tb_demod_emitter
demod_emitter_SRCS   = \
	$(DEMOD_UNIT_IFS) \
	rtl/hfs_demod_emitter.sv \
	rtl/checkers/demod/hfs_demod_emitter_checker.sv \
	$(DEMOD_MODEL_DPI_PKG) \
	dv/tb/demod_units/hfs_demod_unit_tb_pkg.sv \
	dv/tb/demod_units/tb_demod_emitter.sv
demod_emitter_CSRCS  = $(DEMOD_MODEL_SRCS)
demod_emitter_DEPS   = $(DEMOD_UNIT_DEPS)
demod_emitter_FLAGS  = $(DEMOD_UNIT_FLAGS)

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each run is <bench>/<test>.<seed>. The back end's timing test and the
# emitter's print their cycle figures as "figure <name> <value> limit <limit>".

DEMOD_UNIT_TESTS := \
	demod_backend/random.1 \
	demod_backend/random.2 \
	demod_backend/random.3 \
	demod_backend/corners.1 \
	demod_backend/cancel.1 \
	demod_backend/cancel.2 \
	demod_backend/reset.1 \
	demod_backend/timing.1 \
	demod_emitter/random.1 \
	demod_emitter/random.2 \
	demod_emitter/random.3 \
	demod_emitter/sizes.1 \
	demod_emitter/shift.1 \
	demod_emitter/stress.1 \
	demod_emitter/stress.2 \
	demod_emitter/abort.1 \
	demod_emitter/reset.1 \
	demod_emitter/timing.1
