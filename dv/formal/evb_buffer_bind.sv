// Bind the buffer keep read checks

bind evb_buffer evb_buffer_check u_buffer_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_valid_i    (rd_valid_i),
    .rd_i          (rd_i),
    .rd_ready_o    (rd_ready_o),
    .spy_rd_valid_i(spy_rd_valid_i),
    .spy_rd_i      (spy_rd_i),
    .spy_rd_ready_o(spy_rd_ready_o),
    .free_valid_o  (free_valid_o),
    .free_o        (free_o)
);
