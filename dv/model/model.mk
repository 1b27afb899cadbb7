# Reference model unit test without a simulator: make -f dv/model/model.mk model-test
MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic

.PHONY: model-test model-dpi-check

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/rhm_model.c $(MODEL_DIR)/rhm_model.h $(MODEL_DIR)/test/test_model.c
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -DRHM_MODEL_TEST_MAIN -o $@ $(MODEL_DIR)/rhm_model.c $(MODEL_DIR)/test/test_model.c

model-test: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

# The check file fails to compile if the simulator's DPI prototypes and rhm_model.h disagree
model-dpi-check:
	mkdir -p $(MODEL_BUILD)/dpi
	verilator --cc --dpi-hdr-only -Wno-fatal --Mdir $(MODEL_BUILD)/dpi \
	  --top-module rhm_model_tb dv/top/rhm_model_dpi.sv $(MODEL_DIR)/test/rhm_model_tb.sv
	printf '#include "Vrhm_model_tb__Dpi.h"\n#include "rhm_model.h"\n' > $(MODEL_BUILD)/dpi/check.cpp
	$(CXX) -fsyntax-only -I$(MODEL_BUILD)/dpi -I$(MODEL_DIR) \
	  -I$$(verilator --getenv VERILATOR_ROOT)/include -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  $(MODEL_BUILD)/dpi/check.cpp
