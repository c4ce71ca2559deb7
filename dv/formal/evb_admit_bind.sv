// Bind the class ledger and cell total checks

bind evb_admit evb_admit_check #(
`ifdef EVB_ADMIT_PART
    .Part(`EVB_ADMIT_PART),
`else
    .Part(0),
`endif
    .AcctW(AcctW)
) u_admit_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (cfg_i),
    .reinit_i             (reinit_i),
    .hold_valid_i         (hold_valid_i),
    .hold_cls_i           (hold_cls_i),
    .share_return_valid_i (share_return_valid_i),
    .share_return_cls_i   (share_return_cls_i),
    .share_return_cells_i (share_return_cells_i),
    .unseen_return_valid_i(unseen_return_valid_i),
    .unseen_return_cls_i  (unseen_return_cls_i),
    .unseen_return_cells_i(unseen_return_cells_i),
    .close_valid_i        (close_valid_i),
    .close_i              (close_i),
    .free_valid_i         (free_valid_i),
    .free_i               (free_i),
    .credit_valid_i       (credit_valid_i),
    .credit_i             (credit_i),
    .used_i               (used_q),
    .reserve_left_i       (reserve_left3_q),
    .free_shared_i        (free_shared3_q),
    .pool_free_i          (pool_less4_q),
    .charged_i            (charged),
    .leaked_i             (leaked),
    .reserved_i           (reserved_q),
    .over_i               (over_q),
    .reserved_pair_i      ({reserved_pair_q[1], reserved_pair_q[0]}),
    .shared_pool_i        (shared_pool_q),
    .shared_pair_i        ({shared_pair2_q[1], shared_pair2_q[0]}),
    .two_events_i         (two_events_q),
    .group_sum_i          (group_sum_q),
    .share_i              (share_q),
    .unseen_i             (unseen_q),
    .free_count_i         (free_count_q),
    .credit_sum_i         (credit_q),
    .grant_total_i        (grant_total_q),
    .misc_total_i         (misc_total_q),
    .return_i             (return_q)
);
