dv/top/rhm_model_dpi.sv
dv/model/test/rhm_model_tb.sv
dv/model/rhm_model.c
dv/model/test/test_model.c
