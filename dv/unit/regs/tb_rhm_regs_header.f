+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
dv/unit/regs/tb_rhm_regs_header.sv
