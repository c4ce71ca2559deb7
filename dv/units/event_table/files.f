+incdir+dv/units/event_table
-f rtl/evb_sim.f
dv/units/event_table/tb_evb_event_table.sv
-f dv/formal/checks.f
dv/formal/evb_handle_pool_bind.sv
dv/formal/evb_id_window_bind.sv
