// Bind the charge account checks

bind evb_admit_room evb_admit_room_check #(
    .AcctW(AcctW)
) u_admit_room_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cap_i             (cap_i),
    .spy_cap_i         (spy_cap_i),
    .pool_free_i       (pool_free_i),
    .pending_holds_i   (pending_holds_i),
    .hold_cells_i      (hold_cells_i),
    .mon_charge_valid_i(mon_charge_valid_i),
    .mon_charge_cells_i(mon_charge_cells_i),
    .mon_return_valid_i(mon_return_valid_i),
    .mon_return_cells_i(mon_return_cells_i),
    .spy_charge_valid_i(spy_charge_valid_i),
    .spy_charge_cells_i(spy_charge_cells_i),
    .spy_return_valid_i(spy_return_valid_i),
    .spy_return_cells_i(spy_return_cells_i),
    .hold_leak_cells_i (hold_leak_cells_i),
    .charged_o         (charged_o),
    .leaked_o          (leaked_o),
    .mon_room_o        (mon_room_o),
    .spy_room_o        (spy_room_o),
    .charge_history_i  (charge_history_q),
    .pending_charge_i  (pending_charge_q),
    .step_cells_i      (step_cells_q),
    .recent_cells_i    (recent_cells_q),
    .mon_charged_i     (mon_charged_q),
    .spy_charged_i     (spy_charged_q),
    .cap_room_i        (cap_room_q),
    .spy_cap_room_i    (spy_cap_room_q),
    .pool_room_i       (pool_room_q),
    .room_base_i       (room_base_q),
    .spy_room_base_i   (spy_room_base_q),
    .room_i            (room_q),
    .spy_room_i        (spy_room_q)
);
