+incdir+dv/formal
dv/formal/evb_alloc_bank_contract.sv
dv/formal/evb_alloc_bank_check.sv
dv/formal/evb_cell_alloc_check.sv
dv/formal/evb_fifo_check.sv
dv/formal/evb_handle_pool_check.sv
dv/formal/evb_rr_arb_check.sv
dv/formal/evb_sched_check.sv
dv/formal/evb_timeout_check.sv
dv/formal/evb_drr_check.sv
dv/formal/evb_id_window_check.sv
dv/formal/evb_admit_check.sv
dv/formal/evb_admit_room_check.sv
dv/formal/evb_buffer_check.sv
dv/formal/evb_sched_hold_check.sv
dv/formal/evb_sched_monitor_check.sv
