+incdir+dv/formal
dv/formal/evb_top_check.sv
dv/formal/evb_top_bind.sv
