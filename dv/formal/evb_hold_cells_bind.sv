// Bind the held cell checks of the block

bind evb_top evb_hold_cells_check u_hold_cells_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .rd_valid_i    (rd_valid),
    .rd_i          (rd),
    .rd_ready_i    (rd_ready),
    .free_valid_i  (free_valid),
    .free_i        (free),
    .leak_i        (leak),
    .credit_valid_i(credit_valid),
    .credit_i      (credit),
    .mon_charged_i (mon_charged),
    .spy_charged_i (spy_charged),
    .leaked_i      (u_admit.leaked)
);
