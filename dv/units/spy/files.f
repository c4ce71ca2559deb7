-f rtl/evb_sim.f
dv/units/common/tb_evb_clock_reset.sv
dv/units/spy/tb_evb_spy.sv
