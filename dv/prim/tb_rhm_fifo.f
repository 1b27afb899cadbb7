+incdir+rtl/include
rtl/prim/rhm_fifo.sv
dv/prim/tb_rhm_fifo.sv
