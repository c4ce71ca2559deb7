// Bind the header ID window checks

bind evb_id_window evb_id_window_check u_id_window_check (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .clear_i                (clear_i),
    .data_mode_i            (data_mode_i),
    .window_i               (window_i),
    .class_ports_i          (class_ports_i),
    .fetch_id_i             (fetch_id_i),
    .compare_id_i           (compare_id_i),
    .compare_port_i         (compare_port_i),
    .compare_cls_i          (compare_cls_i),
    .header_valid_i         (header_valid_i),
    .header_i               (header_i),
    .header_expected_i      (header_expected_i),
    .header_hit_i           (header_hit_i),
    .accept_moves_i         (accept_moves_i),
    .accept_processed_i     (accept_processed_i),
    .newest_i               (newest_i),
    .agree_wait_o           (agree_wait_o),
    .out_of_window_o        (out_of_window_o),
    .header_moves_o         (header_moves_o),
    .candidate_q            (candidate_q),
    .confirm                (confirm),
    .newest_from_header_q   (newest_from_header_q),
    .candidate_from_header_q(candidate_from_header_q)
);
