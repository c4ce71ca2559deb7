// Bind the cell write take checks

bind evb_write_steer evb_write_steer_check u_write_steer_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_avail_i(alloc_avail_i),
    .alloc_take_o (alloc_take_o)
);
