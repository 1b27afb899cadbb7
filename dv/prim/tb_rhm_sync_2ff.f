+incdir+rtl/include
rtl/prim/rhm_sync_2ff.sv
dv/prim/tb_rhm_sync_2ff.sv
