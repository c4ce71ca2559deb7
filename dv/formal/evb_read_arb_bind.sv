// Bind the cell read arbiter checks

bind evb_read_arb evb_read_arb_check u_read_arb_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_valid_i  (rd_valid_i),
    .rd_i        (rd_i),
    .rd_ready_o  (rd_ready_o),
    .spy_valid_i (spy_valid_i),
    .spy_read_i  (spy_read_i),
    .spy_ready_o (spy_ready_o),
    .blocked_i   (blocked_i),
    .slot_valid_o(slot_valid_o),
    .slot_spy_o  (slot_spy_o),
    .slot_dest_o (slot_dest_o),
    .slot_read_o (slot_read_o),
    .read_banks_o(read_banks_o)
);
