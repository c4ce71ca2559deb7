// Bind the scheduler order and dispatch checks

bind evb_sched evb_sched_check #(
`ifdef EVB_SCHED_PART
    .Part(`EVB_SCHED_PART),
`else
    .Part(0),
`endif
`ifdef EVB_SCHED_READY
    .DestsTakeEvents(1'b1),
`else
    .DestsTakeEvents(1'b0),
`endif
`ifdef EVB_SCHED_ONE_QUEUE
    .OneQueue(1'b1),
`else
    .OneQueue(1'b0),
`endif
    .OpenWindow(FlagDelay)
) u_sched_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .open_valid_i    (open_valid_i),
    .open_i          (open_i),
    .closed_valid_i  (closed_valid_i),
    .closed_i        (closed_i),
    .event_valid_o   (event_valid_o),
    .event_o         (event_o),
    .event_ready_i   (event_ready_i),
    .done_valid_i    (done_valid_i),
    .done_i          (done_i),
    .release_valid_o (release_valid_o),
    .release_handle_o(release_handle_o),
    .out_of_order_freed_o(out_of_order_freed_o),
    .chosen_valid    (chosen_valid),
    .chosen_open     (chosen_open),
    .chosen_dest     (chosen_dest),
    .pick_valid      (pick_valid),
    .pick_cls        (pick_cls),
    .dest_free       (dest_free),
    .head_ready      (head_ready)
);
