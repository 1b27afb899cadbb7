# Reference model unit test: make -f dv/model/model.mk model-test
MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic

.PHONY: model-test

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/rhm_model.c $(MODEL_DIR)/rhm_model.h $(MODEL_DIR)/test/test_model.c
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/rhm_model.c $(MODEL_DIR)/test/test_model.c

model-test: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

# Model through its DPI-C imports in the simulator; the check file fails to compile
# if the generated prototypes and rhm_model.h disagree
.PHONY: model-dpi-test

$(MODEL_BUILD)/dpi/Vrhm_model_dpi_tb: $(MODEL_DIR)/rhm_model.c $(MODEL_DIR)/rhm_model.h dv/top/rhm_model_dpi.sv $(MODEL_DIR)/test/rhm_model_dpi_tb.sv
	mkdir -p $(MODEL_BUILD)/dpi
	verilator --binary --timing --assert -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM --Mdir $(MODEL_BUILD)/dpi \
	  --top-module rhm_model_dpi_tb -CFLAGS "-O2 -I$(CURDIR)/$(MODEL_DIR)" \
	  dv/top/rhm_model_dpi.sv $(MODEL_DIR)/test/rhm_model_dpi_tb.sv $(CURDIR)/$(MODEL_DIR)/rhm_model.c
	printf '#include "Vrhm_model_dpi_tb__Dpi.h"\n#include "rhm_model.h"\n' > $(MODEL_BUILD)/dpi/check.cpp
	$(CXX) -fsyntax-only -I$(MODEL_BUILD)/dpi -I$(MODEL_DIR) \
	  -I$$(verilator --getenv VERILATOR_ROOT)/include -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  $(MODEL_BUILD)/dpi/check.cpp

model-dpi-test: $(MODEL_BUILD)/dpi/Vrhm_model_dpi_tb
	$(MODEL_BUILD)/dpi/Vrhm_model_dpi_tb
