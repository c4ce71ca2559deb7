+incdir+dv/formal
dv/formal/evb_top_check.sv
dv/formal/evb_top_bind.sv
dv/formal/evb_id_window_check.sv
dv/formal/evb_id_window_bind.sv
dv/formal/evb_admit_check.sv
dv/formal/evb_admit_bind.sv
dv/formal/evb_admit_room_check.sv
dv/formal/evb_admit_room_bind.sv
dv/formal/evb_buffer_check.sv
dv/formal/evb_buffer_bind.sv
dv/formal/evb_sched_hold_check.sv
dv/formal/evb_sched_hold_bind.sv
dv/formal/evb_sched_monitor_check.sv
dv/formal/evb_sched_monitor_bind.sv
dv/formal/evb_hold_cells_check.sv
dv/formal/evb_hold_cells_bind.sv
dv/formal/evb_read_arb_check.sv
dv/formal/evb_read_arb_bind.sv
dv/formal/evb_spy_check.sv
dv/formal/evb_spy_bind.sv
