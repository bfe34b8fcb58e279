# ----------------------------------------------------------------------------
# tb.mk : top-level testbench sources and test runs
# ----------------------------------------------------------------------------
# Included by the top Makefile ahead of its bench rules. The model's table
# header is generated into the bench's build folder.

BUILD          ?= build
TOP_MODEL_DIR  ?= $(BUILD)/top/model
TOP_FILELIST   ?= rtl/hfs_top.f
TOP_RTL_SRCS   := $(shell grep -v -e '^ *//' -e '^ *$$' -e '^ *[-+]' $(TOP_FILELIST))

top_TOP   := tb_top
top_SRCS  := \
	dv/models/fakeregfile_32x46.sv \
	$(TOP_RTL_SRCS) \
	$(sort $(wildcard rtl/checkers/*.sv)) \
	dv/model/hfs_model_dpi_pkg.sv \
	dv/tb/top/tb_top_if.sv \
	dv/tb/top/hfs_tb_pkg.sv \
	dv/tb/top/hfs_tb_directed_pkg.sv \
	dv/tb/top/hfs_tb_corner_pkg.sv \
	dv/tb/top/hfs_tb_control_pkg.sv \
	dv/tb/top/hfs_tb_edge_pkg.sv \
	dv/tb/top/hfs_tb_columns_pkg.sv \
	dv/tb/top/hfs_tb_soak_pkg.sv \
	dv/tb/top/tb_top.sv
top_CSRCS := \
	dv/model/hfs_model_dpi.c \
	dv/model/hfs_job.c \
	dv/model/hfs_code.c \
	dv/model/hfs_decode.c
top_DEPS  := dv/model/hfs_model.h $(TOP_MODEL_DIR)/hfs_tables.h
top_FLAGS := --timescale 1ns/1ps -CFLAGS -I$(abspath $(TOP_MODEL_DIR)) dv/tb/top/tb_top.vlt

# The same bench at the reduced build
top_l2_TOP   := $(top_TOP)
top_l2_SRCS  := $(top_SRCS)
top_l2_CSRCS := $(top_CSRCS)
top_l2_DEPS  := $(top_DEPS)
top_l2_FLAGS := $(top_FLAGS) -GL_MAX=2

$(TOP_MODEL_DIR)/hfs_tables.h: dv/model/gen_tables.py
	@mkdir -p $(@D)
	python3 dv/model/gen_tables.py $@

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# Each run is top/<test>.<seed>, started with +test=<test> +seed=<seed>.
# job_<case> runs dv/tests/cases/<case>.job (the same as +test=job_file
# +JOB=dv/tests/cases/<case>.job). random_job keeps L = 1 and random_list
# draws L from 1 to L_MAX. In the L_MAX = 2 build the START of blind_l4 is
# refused with CONFIG_ERR, as the model says.

TOP_TESTS := \
	top/job_blind_l2.1 \
	top/job_blind_l3.1 \
	top/job_corner_ties.1 \
	top/job_corner_crc_flag.1 \
	top/job_corner_full_scale.1 \
	top/job_corner_rep16.1 \
	top/job_corner_switch.1 \
	top/job_corner_rnti_twice.1 \
	top/job_corner_overlap.1 \
	top/job_corner_noise_l8.1 \
	top/job_timing_worst.1 \
	top_l2/job_blind_l2.1 \
	top/job_blind_l1.1 \
	top/job_pbch_l1.1 \
	top/job_blind_l4.1 \
	top/job_blind_lN.1 \
	top/job_pbch_l8.1 \
	top/regs.1 \
	top/empty_job.1 \
	top/start_order.1 \
	top/start_order.2 \
	top/start_order.1007 \
	top/reset_mid.1 \
	top/reset_mid.2 \
	top/backpressure.1 \
	top/random_job.1 \
	top/random_job.2 \
	top/random_job.3 \
	top/random_list.1 \
	top/random_list.2 \
	top/irq_race.1 \
	top/timing.1 \
	top/desc_rules.1 \
	top/pbch_rules.1 \
	top/stream_rules.1 \
	top/stream_rules.2 \
	top/access.1 \
	top/reset_decode.1 \
	top/reset_decode.2 \
	top/holdoff.1 \
	top/noise_l8.1 \
	top/noise_l8.2 \
	top/contention.1 \
	top/stream_edges.1 \
	top/stream_edges.1026 \
	top/reset_edges.1 \
	top/reset_edges.2 \
	top/clean_sizes.1 \
	top/clean_sizes.1243 \
	top/end_restart.1 \
	top/overflow_race.1 \
	top/tlast_start.1 \
	top/reset_end.1 \
	top/tied_paths.1 \
	top/cce_edges.1 \
	top/tail_members.1 \
	top_l2/regs.1 \
	top_l2/job_blind_l1.1 \
	top_l2/job_blind_l4.1 \
	top_l2/job_pbch_l1.1 \
	top_l2/random_list.1 \
	top_l2/reset_mid.1 \
	top_l2/desc_rules.1 \
	top_l2/pbch_rules.1 \
	top_l2/access.1 \
	top_l2/contention.1 \
	top_l2/clean_sizes.1 \
	top_l2/clean_sizes.1243 \
	top/irq_cross.1 \
	top/job_boundary.1 \
	top/shared_key.1 \
	top/stream_status.1 \
	top_l2/job_boundary.1 \
	top_l2/shared_key.1 \
	top_l2/tied_paths.1 \
	top_l2/cce_edges.1 \
	top/chan_columns.1 \
	top/chan_columns.2 \
	top/chan_columns.3 \
	top_l2/chan_columns.1 \
	top/soak.1 \
	top/soak.2 \
	top_l2/soak.1 \
	top_l2/soak.2
