+incdir+dv/formal
dv/formal/evb_top_check.sv
dv/formal/evb_top_bind.sv
dv/formal/evb_id_window_check.sv
dv/formal/evb_id_window_bind.sv
