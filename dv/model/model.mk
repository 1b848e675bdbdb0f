# Reference model, scenario generator and their checks

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror -Iinclude

# C files the top-level testbench adds to its Verilator build
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,esn_image.c esn_model.c esn_check.c esn_reads.c esn_scenario.c \
  esn_dpi.c)
MODEL_HDRS := $(MODEL_DIR)/esn_model.h

# The register table of include/esn_regs.h, linked into both top-level testbenches
HEADER_DPI_SRCS := $(MODEL_DIR)/esn_regs_dpi.c

.PHONY: model-check model-test model-crosscheck model-dpi model-regs-header

$(MODEL_BUILD)/esn_model: $(MODEL_DIR)/esn_model_main.c $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/esn_model_main.c $(filter-out %/esn_dpi.c,$(MODEL_SRCS))

$(MODEL_BUILD)/esn_model_test: $(MODEL_DIR)/esn_model_test.c $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/esn_model_test.c $(MODEL_SRCS)

model-test: $(MODEL_BUILD)/esn_model_test
	$(MODEL_BUILD)/esn_model_test

model-crosscheck: $(MODEL_BUILD)/esn_model
	$(PYTHON) $(MODEL_DIR)/crosscheck.py --model $(MODEL_BUILD)/esn_model --seed $(SEED)

# The testbench build compiles these sources as C++, so the link is checked the same way
model-dpi: $(MODEL_DIR)/esn_dpi_smoke.sv $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)/dpi
	$(VERILATOR) $(VFLAGS) -Mdir $(MODEL_BUILD)/dpi -o esn_dpi_smoke --top-module esn_dpi_smoke \
	  $(MODEL_DIR)/esn_dpi_smoke.sv $(MODEL_SRCS) > $(MODEL_BUILD)/dpi/build.log 2>&1 \
	  || { tail -30 $(MODEL_BUILD)/dpi/build.log; exit 1; }
	$(MODEL_BUILD)/dpi/esn_dpi_smoke

# The register header and the header test's table against the interface's register tables
model-regs-header:
	$(PYTHON) $(MODEL_DIR)/regs_header_check.py --header include/esn_regs.h --interface doc/interface.rst \
	  --table $(HEADER_DPI_SRCS)

model-check: model-test model-crosscheck model-dpi model-regs-header
