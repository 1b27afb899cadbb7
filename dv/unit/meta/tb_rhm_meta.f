+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/prim/rhm_reg_slice.sv
rtl/rhm_meta_pkg.sv
rtl/rhm_meta_region.sv
rtl/rhm_meta_tags.sv
rtl/rhm_meta.sv
dv/unit/meta/tb_rhm_meta.sv
