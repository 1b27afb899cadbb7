+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/prim/rhm_ram_pkg.sv
rtl/prim/rhm_ram_ecc.sv
rtl/prim/rhm_ram_macro_read.sv
rtl/prim/rhm_ram_1r1w.sv
rtl/prim/rhm_fifo.sv
rtl/rhm_gct_rank.sv
rtl/rhm_gct.sv
dv/unit/gct/tb_rhm_gct.sv
