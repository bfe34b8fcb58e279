# ----------------------------------------------------------------------------
# model.mk : reference model build and checks
# ----------------------------------------------------------------------------
# Included by the top Makefile, which sets BUILD. A Verilator bench that calls
# the model adds $(MODEL_DPI_PKG) to its sources, $(MODEL_DPI_SRCS) to its C
# sources, $(MODEL_HDRS) to its dependencies and $(MODEL_VFLAGS) to its flags.

BUILD          ?= build
PYTHON         ?= python3

MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_TABLES   := $(MODEL_BUILD)/hfs_tables.h
MODEL_SRCS     := $(MODEL_DIR)/hfs_code.c $(MODEL_DIR)/hfs_decode.c $(MODEL_DIR)/hfs_job.c
MODEL_DPI_SRCS := $(MODEL_SRCS) $(MODEL_DIR)/hfs_model_dpi.c
MODEL_DPI_PKG  := $(MODEL_DIR)/hfs_model_dpi_pkg.sv
MODEL_HDRS     := $(MODEL_DIR)/hfs_model.h $(MODEL_TABLES)
MODEL_CLI      := $(MODEL_BUILD)/hfs_model_cli
MODEL_UNIT     := $(MODEL_BUILD)/hfs_model_check
MODEL_LIB      := $(MODEL_BUILD)/libhfs_model.so

MODEL_CFLAGS   := -std=c99 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR) -I$(MODEL_BUILD)
MODEL_VFLAGS   := -CFLAGS -I$(abspath $(MODEL_DIR)) -CFLAGS -I$(abspath $(MODEL_BUILD))

# ----------------------------------------------------------------------------
# Tables from py3gpp
# ----------------------------------------------------------------------------

$(MODEL_TABLES): $(MODEL_DIR)/gen_tables.py
	@mkdir -p $(@D)
	$(PYTHON) $< $@

# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------

$(MODEL_CLI): $(MODEL_SRCS) $(MODEL_DIR)/hfs_model_cli.c $(MODEL_HDRS)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/hfs_model_cli.c -lm

$(MODEL_UNIT): $(MODEL_SRCS) $(MODEL_DIR)/hfs_model_check.c $(MODEL_HDRS)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/hfs_model_check.c -lm

# The DPI wrappers as a shared library, so the checks can call them directly
$(MODEL_LIB): $(MODEL_DPI_SRCS) $(MODEL_HDRS)
	$(CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_DPI_SRCS) -lm

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

.PHONY: model-check
model-check: $(MODEL_CLI) $(MODEL_UNIT) $(MODEL_LIB)
	$(PYTHON) $(MODEL_DIR)/check_model.py --cli $(MODEL_CLI) --unit $(MODEL_UNIT) \
	  --lib $(MODEL_LIB) --work $(MODEL_BUILD)/check
