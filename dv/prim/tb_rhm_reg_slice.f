+incdir+rtl/include
rtl/prim/rhm_reg_slice.sv
dv/prim/tb_rhm_reg_slice.sv
