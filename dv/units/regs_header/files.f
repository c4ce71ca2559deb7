-f rtl/evb_sim.f
dv/model/evb_model.c
dv/model/evb_model_regs.c
dv/model/evb_model_output.c
dv/model/evb_model_finish.c
dv/model/evb_model_order.c
dv/units/regs_header/regs_header.c
dv/units/regs_header/tb_evb_regs_header.sv
