+incdir+rtl/include
rtl/pkg/rhm_cfg_pkg.sv
rtl/pkg/rhm_pkg.sv
rtl/prim/rhm_ram_pkg.sv
rtl/prim/rhm_fifo.sv
rtl/rhm_quar_pkg.sv
dv/formal/rhm_fv_quar_ptr.sv
rtl/rhm_quar_halves.sv
rtl/rhm_quar_intake.sv
rtl/rhm_quar_drain.sv
rtl/rhm_quar_vref.sv
rtl/rhm_quar.sv
rtl/rhm_remap_park.sv
rtl/rhm_remap.sv
dv/formal/rhm_fv_ram_1r1w.sv
dv/formal/rhm_fv_quar_copy.sv
dv/formal/rhm_fv_quar_start.sv
dv/formal/rhm_fv_remap_filter.sv
dv/formal/rhm_fv_meta_client.sv
dv/formal/rhm_fv_migration.sv
