+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/rhm_vref.sv
dv/unit/vref/tb_rhm_vref.sv
