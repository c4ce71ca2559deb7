+incdir+dv/tb
-f rtl/evb_sim.f
dv/model/evb_model.c
dv/model/evb_model_regs.c
dv/model/evb_model_output.c
dv/model/evb_model_finish.c
dv/model/evb_model_order.c
dv/model/evb_model_dpi.c
dv/tb/evb_tb_pkg.sv
dv/tb/tb_evb_top.sv
dv/tb/tb_evb_ram_fault.sv
dv/tb/tb_evb_cover.sv
-f dv/formal/top_checks.f
