// Bind the monitor choice and queue checks

bind evb_sched_monitor evb_sched_monitor_check u_sched_monitor_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .closed_valid_i    (closed_valid_i),
    .closed_i          (closed_i),
    .arrive_cls_i      (arrive_cls_i),
    .chosen_o          (chosen_o),
    .mon_room_i        (mon_room_i),
    .mon_charge_valid_o(mon_charge_valid_o),
    .mon_charge_cells_o(mon_charge_cells_o),
    .copy_valid_o      (copy_valid_o),
    .copy_handle_o     (copy_handle_o),
    .copy_cls_o        (copy_cls_o),
    .head_valid_o      (head_valid_o),
    .head_handle_o     (head_handle_o),
    .pop_i             (pop_i)
);
