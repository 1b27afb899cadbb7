+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/prim/rhm_fifo.sv
rtl/rhm_regs_stat.sv
rtl/rhm_regs_cfg.sv
rtl/rhm_regs.sv
dv/unit/regs/tb_rhm_regs.sv
