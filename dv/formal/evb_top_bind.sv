// Bind the block-level checks

bind evb_top evb_top_check #(
`ifdef EVB_TOP_PART
    .Part(`EVB_TOP_PART),
`else
    .Part(0),
`endif
`ifdef EVB_TOP_ENV
    .Env(`EVB_TOP_ENV)
`else
    .Env(0)
`endif
) u_top_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .port_rst_ni      (rst_ni),
    .cfg_i            (cfg),
    .run_start_i      (run_start),
    .frag_tvalid_i    (frag_tvalid_i),
    .frag_tready_o    (frag_tready_o),
    .frag_tlast_i     (frag_tlast_i),
    .frag_tdata_i     (frag_tdata_i),
    .trig_tvalid_i    (trig_tvalid_i),
    .trig_tready_o    (trig_tready_o),
    .trig_tdata_i     (trig_tdata_i),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .hdr_valid_i      (hdr_grant_valid),
    .hdr_ready_i      (table_hdr_ready),
    .hdr_event_id_i   (hdr[hdr_grant_index].event_id),
    .trig_pop_valid_i (trig_valid),
    .trig_pop_ready_i (trig_ready),
    .trig_pop_i       (trig_data),
    .alloc_take_i     (alloc_take),
    .alloc_row_i      (alloc_row),
    .free_valid_i     (free_valid),
    .free_i           (free),
    .free_cells_i     (free_cells),
    .allocated_cells_i(allocated_cells),
    .pending_cells_i  (u_cell_alloc.pending_total_q),
    .leak_i           (leak),
    .leak_check_i     (leak_check),
    .alloc_idle_i     (alloc_idle),
    .cell_valid_i     (cell_valid),
    .open_valid_i     (open_valid),
    .open_i           (open),
    .close_valid_i    (close_valid),
    .close_i          (close),
    .complete_i       (complete),
    .commit_valid_i   (commit_valid),
    .commit_i         (commit),
    .closed_valid_i   (closed_valid),
    .closed_i         (closed),
    .err_valid_i      (err_valid),
    .err_i            (err),
    .event_valid_i    (event_valid),
    .event_i          (event_rec),
    .event_ready_i    (event_ready),
    .desc_rd_valid_i  (desc_rd_valid),
    .desc_rd_port_i   (desc_rd_port),
    .desc_rd_handle_i (desc_rd_handle),
    .desc_rd_ready_i  (desc_rd_ready),
    .done_valid_i     (done_valid),
    .done_i           (done),
    .egress_idle_i    (egress_idle),
    .evt_tvalid_o     (evt_tvalid_o),
    .evt_tready_i     (evt_tready_i)
);
