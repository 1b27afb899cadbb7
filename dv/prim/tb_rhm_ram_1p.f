+incdir+rtl/include
rtl/prim/rhm_ram_pkg.sv
rtl/prim/rhm_ram_ecc.sv
rtl/prim/rhm_ram_macro_read.sv
rtl/prim/rhm_ram_1p.sv
dv/prim/tb_rhm_ram_1p.sv
