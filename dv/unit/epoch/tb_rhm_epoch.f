+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/rhm_epoch.sv
dv/unit/epoch/tb_rhm_epoch.sv
