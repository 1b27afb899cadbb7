+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/rhm_mitq_bank.sv
rtl/rhm_mitq.sv
dv/unit/mitq/tb_rhm_mitq.sv
