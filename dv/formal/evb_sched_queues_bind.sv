// Bind the scheduler queue order checks

bind evb_sched_queues evb_sched_queues_check #(
    .NumAppends(NumAppends)
) u_queues_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .append_valid_i (append_valid_i),
    .append_queue_i (append_queue_i),
    .append_handle_i(append_handle_i),
    .append_closed_i(append_closed_i),
    .append_id_i    (append_id_i),
    .fill_valid_i   (fill_valid_i),
    .fill_queue_i   (fill_queue_i),
    .fill_handle_i  (fill_handle_i),
    .fill_id_i      (fill_id_i),
    .close_valid_i  (close_valid_i),
    .close_handle_i (close_handle_i),
    .close_discard_i(close_discard_i),
    .pop_valid_i    (pop_valid_i),
    .pop_select_i   (pop_select_i),
    .pop_queue_i    (pop_queue_i),
    .head_o         (head_o),
    .ready_o        (ready_o),
    .skip_o         (skip_o),
    .freed_valid_o  (freed_valid_o),
    .freed_cls_o    (freed_cls_o)
);
