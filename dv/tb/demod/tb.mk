# ----------------------------------------------------------------------------
# tb.mk : demodulator testbench sources and test runs
# ----------------------------------------------------------------------------
# Included by the top Makefile after the demodulator model's makefile, whose
# variables name the DPI package and C sources.

DEMOD_FILELIST := rtl/hfs_demod_top.f
DEMOD_CHECKERS := rtl/hfs_demod_checkers.f

demod_files = $(shell grep -v -e '^ *//' -e '^ *$$' -e '^ *[-+]' $(1) 2>/dev/null)

demod_TOP   := tb_demod
demod_SRCS  := \
	dv/models/fakeregfile_128x64.sv \
	dv/models/fakeram7_128x64.sv \
	$(call demod_files,$(DEMOD_FILELIST)) \
	$(call demod_files,$(DEMOD_CHECKERS)) \
	$(DEMOD_MODEL_DPI_PKG) \
	dv/tb/demod/tb_demod_if.sv \
	dv/tb/demod/hfs_demod_tb_pkg.sv \
	dv/tb/demod/hfs_demod_tb_outcome_pkg.sv \
	dv/tb/demod/hfs_demod_tb_corner_pkg.sv \
	dv/tb/demod/tb_demod.sv
demod_CSRCS := $(DEMOD_MODEL_SRCS)
demod_DEPS  := $(DEMOD_MODEL_HDRS)
demod_FLAGS := --timescale 1ns/1ps $(DEMOD_MODEL_VFLAGS) dv/tb/demod/tb_demod.vlt

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each run is demod/<test>.<seed>, started with +test=<test> +seed=<seed>.
# single is one random load and one image. timing prints each measured cycle
# target as a line "figure <name> <value> limit <limit>".

DEMOD_TESTS := \
	demod/single.1 \
	demod/regs.1 \
	demod/random.1 \
	demod/random.2 \
	demod/config_error.1 \
	demod/start_refused.1 \
	demod/config_writes.1 \
	demod/image_drop.1 \
	demod/image_refused.1 \
	demod/length_error.1 \
	demod/length_error.2 \
	demod/abort_load.1 \
	demod/abort_load.2 \
	demod/abort_image.1 \
	demod/noise_flags.1 \
	demod/reset_load.1 \
	demod/reset_load.2 \
	demod/reset_image.1 \
	demod/races.1 \
	demod/races.2 \
	demod/handler.1 \
	demod/shift.1 \
	demod/timing.1 \
	demod/corner_maps.1 \
	demod/corner_regions.1 \
	demod/corner_mappings.1 \
	demod/corner_mappings.2 \
	demod/corner_sizes.1 \
	demod/corner_scale.1 \
	demod/soak.1 \
	demod/soak.2
