# ----------------------------------------------------------------------------
# tb.mk : chain testbench sources and test runs
# ----------------------------------------------------------------------------

CHAIN_DECODER_LIST  ?= rtl/hfs_top.f
CHAIN_DEMOD_LIST    ?= rtl/hfs_demod_top.f
CHAIN_CHECKER_LIST  ?= rtl/hfs_demod_checkers.f

# Sources of a file list, without comments and options. A missing list gives
# no sources, so only this bench fails to build.
chain_list = $(if $(wildcard $(1)),$(shell grep -v -e '^ *//' -e '^ *$$' -e '^ *[-+]' $(1)))

# Both blocks use the flop array wrapper, which is compiled once.
CHAIN_DECODER_SRCS := $(call chain_list,$(CHAIN_DECODER_LIST))
CHAIN_DEMOD_SRCS   := $(filter-out $(CHAIN_DECODER_SRCS),$(call chain_list,$(CHAIN_DEMOD_LIST)))

chain_TOP   := tb_chain
chain_SRCS  := \
	dv/models/fakeregfile_32x46.sv \
	dv/models/fakeregfile_128x64.sv \
	dv/models/fakeram7_128x64.sv \
	$(CHAIN_DECODER_SRCS) \
	$(sort $(wildcard rtl/checkers/*.sv)) \
	$(CHAIN_DEMOD_SRCS) \
	$(call chain_list,$(CHAIN_CHECKER_LIST)) \
	dv/tb/chain/hfs_chain_tb_pkg.sv \
	dv/tb/chain/tb_chain.sv
chain_FLAGS := --timescale 1ns/1ps

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------
# chain/<case>.<seed> runs dv/tests/cases/demod_<case>.load through both
# blocks, one test for every case file. reset_mid_image resets both blocks in
# the packet of a random image of full_d1 and then runs the case again from
# the start.

CHAIN_CASES := $(patsubst dv/tests/cases/demod_%.load,%,$(sort $(wildcard dv/tests/cases/demod_*.load)))

CHAIN_TESTS := \
	$(addprefix chain/,$(addsuffix .1,$(CHAIN_CASES))) \
	chain/reset_mid_image.1 \
	chain/reset_mid_image.2
