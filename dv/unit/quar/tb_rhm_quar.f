+incdir+rtl/include
+incdir+dv/unit/quar
-y rtl
-y rtl/prim
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/prim/rhm_ram_pkg.sv
rtl/prim/rhm_ram_ecc.sv
rtl/prim/rhm_ram_macro_read.sv
rtl/prim/rhm_ram_1r1w.sv
rtl/prim/rhm_ram_1p.sv
rtl/prim/rhm_fifo.sv
rtl/prim/rhm_reg_slice.sv
rtl/rhm_meta_pkg.sv
rtl/rhm_meta.sv
rtl/rhm_quar_pkg.sv
rtl/rhm_remap.sv
rtl/rhm_quar.sv
dv/unit/quar/tb_rhm_quar.sv
