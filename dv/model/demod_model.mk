# ----------------------------------------------------------------------------
# demod_model.mk : demodulator reference model build and checks
# ----------------------------------------------------------------------------
# Included by the top Makefile, which sets BUILD. A Verilator bench that calls
# the model adds $(DEMOD_MODEL_DPI_PKG) to its sources, $(DEMOD_MODEL_SRCS) to
# its C sources, $(DEMOD_MODEL_HDRS) to its dependencies and
# $(DEMOD_MODEL_VFLAGS) to its flags.

BUILD               ?= build
PYTHON              ?= python3

DEMOD_MODEL_DIR     := dv/model
DEMOD_MODEL_BUILD   := $(BUILD)/demod_model
DEMOD_MODEL_CORE    := $(DEMOD_MODEL_DIR)/hfs_demod_model.c \
                       $(DEMOD_MODEL_DIR)/hfs_demod_image.c \
                       $(DEMOD_MODEL_DIR)/hfs_demod_stimulus.c
DEMOD_MODEL_SRCS    := $(DEMOD_MODEL_CORE) $(DEMOD_MODEL_DIR)/hfs_demod_dpi.c
DEMOD_MODEL_DPI_PKG := $(DEMOD_MODEL_DIR)/hfs_demod_dpi_pkg.sv
DEMOD_MODEL_HDRS    := $(DEMOD_MODEL_DIR)/hfs_demod_model.h
DEMOD_MODEL_CLI     := $(DEMOD_MODEL_BUILD)/hfs_demod_cli
DEMOD_MODEL_LIB     := $(DEMOD_MODEL_BUILD)/libhfs_demod.so

DEMOD_MODEL_CFLAGS  := -std=c99 -O2 -Wall -Wextra -Werror -I$(DEMOD_MODEL_DIR)
DEMOD_MODEL_VFLAGS  := -CFLAGS -I$(abspath $(DEMOD_MODEL_DIR))

DEMOD_SCRIPT_TESTS  := demod-model

# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------

$(DEMOD_MODEL_CLI): $(DEMOD_MODEL_CORE) $(DEMOD_MODEL_DIR)/hfs_demod_cli.c $(DEMOD_MODEL_HDRS)
	@mkdir -p $(@D)
	$(CC) $(DEMOD_MODEL_CFLAGS) -o $@ $(DEMOD_MODEL_CORE) $(DEMOD_MODEL_DIR)/hfs_demod_cli.c -lm

# The DPI wrappers as a shared library, so the checks can call them directly
$(DEMOD_MODEL_LIB): $(DEMOD_MODEL_SRCS) $(DEMOD_MODEL_HDRS)
	@mkdir -p $(@D)
	$(CC) $(DEMOD_MODEL_CFLAGS) -fPIC -shared -o $@ $(DEMOD_MODEL_SRCS) -lm

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

.PHONY: demod-model-check script/demod-model
demod-model-check: $(DEMOD_MODEL_CLI) $(DEMOD_MODEL_LIB)
	$(PYTHON) $(DEMOD_MODEL_DIR)/check_demod_model.py --cli $(DEMOD_MODEL_CLI) \
	  --lib $(DEMOD_MODEL_LIB)

script/demod-model: demod-model-check
