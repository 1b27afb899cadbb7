+incdir+rtl/include
rtl/prim/rhm_ram_1p.sv
dv/prim/tb_rhm_ram_1p.sv
