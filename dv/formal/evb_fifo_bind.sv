// Bind the FIFO checks

bind evb_fifo evb_fifo_check #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_valid_i   (push_valid_i),
    .push_ready_o   (push_ready_o),
    .push_data_i    (push_data_i),
    .pop_valid_o    (pop_valid_o),
    .pop_ready_i    (pop_ready_i),
    .pop_data_o     (pop_data_o),
    .count_o        (count_o),
    .write_pointer_i(write_pointer_q),
    .read_pointer_i (read_pointer_q)
);
