# ----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration of hfs_top on ASAP7
# ----------------------------------------------------------------------------

HFS_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HFS_FILELIST := $(HFS_ROOT)/rtl/hfs_top.f

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# HFS_PIECE selects the build. top is the whole block at L_MAX, for
# synthesis. Every other piece is one layout top with fixed parameters,
# because the whole block is past the 40,000 cells that the flow routes here.
# A piece whose unit has interface ports is laid out through its flat
# wrapper in syn/, named after the piece's top module.

export PLATFORM  = asap7
export HFS_PIECE ?= top
export L_MAX     ?= 8

# The decode core grows with the list size and is about 30,000 cells at
# L_MAX = 2, so its piece is laid out at that size. Its lanes are copies of
# one another, and the paths that cross lanes (path selection and the
# partial-sum network) are wider at L_MAX = 8 than in this piece.
#
# The front piece is laid out at L_MAX = 2 as well. Its bank ports carry the
# decode core's LLR rows, 384 bits a lane, and at L_MAX = 8 their 3,400 pins
# on the die edge overflowed global routing. The bank array keeps all 48
# macros at every L_MAX, so only the lane ports shrink.

# piece            top module            parameters
PIECE.top        = hfs_top               L_MAX $(L_MAX)
PIECE.control    = hfs_control_layout    L_MAX 8
PIECE.result     = hfs_result_layout     L_MAX 8
PIECE.front      = hfs_front_layout      L_MAX 2
PIECE.chan       = hfs_chan_layout
PIECE.core       = hfs_core_layout       L_MAX 2
PIECE.code       = hfs_code_layout
PIECE.demod      = hfs_demod_top

# The PDCCH demodulator is a block of its own with its own file list and
# macros. It is synthesized whole.
ifeq ($(HFS_PIECE),demod)
  HFS_FILELIST := $(HFS_ROOT)/rtl/hfs_demod_top.f
endif

ifeq ($(PIECE.$(HFS_PIECE)),)
  $(error unknown HFS_PIECE '$(HFS_PIECE)')
endif
export DESIGN_NAME        = $(firstword $(PIECE.$(HFS_PIECE)))
export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(PIECE.$(HFS_PIECE))),$(PIECE.$(HFS_PIECE)))

# Sources in file-list order. Comment and blank lines are dropped, and an
# option line stops the build, because it would be passed on as a file name.
HFS_SOURCES := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' $(HFS_FILELIST))
ifneq ($(filter -% +%,$(HFS_SOURCES)),)
  $(error $(HFS_FILELIST) holds options, which this flow does not pass on)
endif
ifeq ($(strip $(HFS_SOURCES)),)
  $(error $(HFS_FILELIST) lists no sources)
endif
HFS_WRAPPER := $(patsubst $(HFS_ROOT)/%,%,$(wildcard $(HFS_ROOT)/syn/$(DESIGN_NAME).sv))

export VERILOG_FILES      = $(addprefix $(HFS_ROOT)/,$(HFS_SOURCES) $(HFS_WRAPPER))
export SDC_FILE           = $(HFS_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The stock adder map is left empty, so Yosys keeps its own adder mapping.
#
# The memory limit is raised from 4,096 to 6,144 bits only for the two CRC
# row tables, which are 256 x 24 constant ROMs that map to gates.

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export ADDER_MAP_FILE        =
export SYNTH_MEMORY_MAX_BITS = 6144

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
# Each macro has one timing view, so the same library is read at both
# corners.

MACRO_NAMES               = fakeregfile_32x46
ifeq ($(HFS_PIECE),demod)
  MACRO_NAMES             = fakeregfile_128x64 fakeram7_128x64
endif
export ADDITIONAL_LEFS    = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS    = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY    = fake.*

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.55
export MACRO_PLACE_HALO   = 2 2

# The channel buffer is 4,096 flops and their row-read multiplexers, whose
# pins crowd M2, so its piece is spread out and its cells get a site of space
# on each side.
ifeq ($(HFS_PIECE),chan)
  export CORE_UTILIZATION                   = 30
  export PLACE_DENSITY                      = 0.40
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# The front piece is sized for its 48 macros rather than its cells. The
# macro placer packs them halo to halo, and with the common halo it left a
# channel of about 1 um that the power grid could not strap (PDN-0179). A
# wider halo keeps every channel open for the straps and for the bank wires
# that cross the macro rows, and the lower utilization makes room for it.
ifeq ($(HFS_PIECE),front)
  export CORE_UTILIZATION = 25
  export MACRO_PLACE_HALO = 4 4
endif
