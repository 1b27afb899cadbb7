-f rtl/rhm.f
+incdir+dv/top
dv/model/rhm_model.c
dv/top/rhm_model_dpi.sv
dv/top/rhm_tb_pkg.sv
dv/top/rhm_tb_regs_pkg.sv
dv/top/rhm_tb_apb.sv
dv/top/rhm_tb_host.sv
dv/top/rhm_tb_reqsb.sv
dv/top/rhm_tb_sched.sv
dv/top/rhm_tb_meta.sv
dv/top/rhm_tb_device.sv
dv/top/rhm_tb_cover.sv
dv/top/rhm_tb_fault.sv
dv/top/rhm_tb_bind_quar.sv
dv/top/rhm_tb.sv
dv/formal/rhm_tracker_sva.sv
dv/formal/rhm_mitq_sva.sv
dv/top/rhm_tb_bind.sv
