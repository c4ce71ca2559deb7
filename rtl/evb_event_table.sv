// Event table

`include "evb_assert.svh"

module evb_event_table
  import evb_pkg::*;
  import evb_table_pkg::*;
  import evb_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic run_start_i,

    // Header slot
    input  logic     hdr_valid_i,
    input  hdr_req_t hdr_i,
    output logic     hdr_ready_o,
    output logic     rsp_valid_o,
    output hdr_rsp_t rsp_o,

    // Accept slot
    input  logic        trig_valid_i,
    input  trig_word_t  trig_i,
    output logic        trig_ready_o,
    output wake_count_t accept_count_o,
    output logic        accepts_idle_o,

    // Admission
    input  logic        [    NumClasses-1:0] admit_ok_i,
    input  logic        [    NumClasses-1:0] admit_wait_i,
    output logic                             hold_valid_o,
    output class_t                           hold_cls_o,
    output logic                             share_return_valid_o,
    output class_t                           share_return_cls_o,
    output frag_cells_t                      share_return_cells_o,
    output logic        [NumCommitSlots-1:0] unseen_return_valid_o,
    output class_t      [NumCommitSlots-1:0] unseen_return_cls_o,
    output cell_count_t [NumCommitSlots-1:0] unseen_return_cells_o,
    output logic                             release_o,
    input  wake_count_t                      release_count_i,

    // Out-of-order places freed by the scheduler
    input side_count_t [NumClasses-1:0] out_of_order_freed_i,

    // Fragment closes
    input port_mask_t                   close_valid_i,
    input frag_close_t   [NumPorts-1:0] close_i,
    input desc_pending_t [NumPorts-1:0] desc_pending_i,

    // Close commit
    output logic                            open_valid_o,
    output open_rec_t                       open_o,
    output logic       [    NumHandles-1:0] complete_o,
    input  logic       [NumCommitSlots-1:0] commit_valid_i,
    input  commit_t    [NumCommitSlots-1:0] commit_i,
    output logic       [NumCommitSlots-1:0] closed_valid_o,
    output close_rec_t [NumCommitSlots-1:0] closed_o,

    // Handle release
    input  logic      sched_release_valid_i,
    input  handle_t   sched_release_handle_i,
    output logic      walk_valid_o,
    output walk_job_t walk_o,
    input  logic      walk_ready_i,
    input  logic      walk_done_valid_i,
    input  handle_t   walk_done_handle_i,

    // Error records and status
    output logic          [NumErrorSlots-1:0] err_valid_o,
    output error_rec_t    [NumErrorSlots-1:0] err_o,
    output handle_count_t                     free_handles_o,
    output cam_count_t                        cam_used_o,
    output table_stat_t                       stat_o
);

  localparam int unsigned NumErrorSources = NumCommitSlots + 2;
  localparam int unsigned PendingW = 16;

  typedef logic [PendingW-1:0] pending_t;

  // Way state and CAM
  way_row_status_t [NumSets-1:0] way_status;
  cam_entry_t [NumCamEntries-1:0] cam;
  logic [NumClasses-1:0] cam_class_used;
  tag_write_t table_write;
  way_write_t way_write;
  logic [NumCommitSlots-1:0] retire_valid;
  retire_t [NumCommitSlots-1:0] retire;

  // Handle state
  logic handle_open_valid;
  handle_open_t handle_open;
  logic handle_join_valid;
  handle_join_t handle_join;
  handle_t query_handle;
  logic query_closed;
  port_mask_t query_seen;
  port_mask_t close_late;
  logic [NumCommitSlots-1:0] settle_valid;
  handle_t [NumCommitSlots-1:0] settle_handle;
  port_mask_t [NumCommitSlots-1:0] settle_seen;
  port_mask_t [NumCommitSlots-1:0] settle_done;
  class_t [NumCommitSlots-1:0] settle_cls;
  event_status_t [NumCommitSlots-1:0] settle_status;
  logic [NumCommitSlots-1:0] settle_all_done;
  logic [NumCommitSlots-1:0] discard_valid;
  class_t [NumHandles-1:0] handle_cls;
  port_mask_t [NumHandles-1:0] handle_seen;
  port_mask_t [NumHandles-1:0] handle_done;
  logic [NumHandles-1:0] in_use;
  logic [NumHandles-1:0] settled;
  logic [NumHandles-1:0] covered;

  // Handle pool
  logic pool_pop;
  class_t pool_pop_cls;
  logic pool_head_valid;
  handle_t pool_head;
  handle_count_t free_handles;
  logic [NumClasses-1:0] class_used;
  logic handle_release_valid;
  handle_t handle_release;

  // Watermarks
  logic seen_valid;
  event_id_t seen_id;
  logic processed_valid;
  event_id_t processed_id;
  logic accepted_valid;
  class_t accepted_cls;
  event_id_t accepted_id;
  logic opened_valid;
  class_t opened_cls;
  event_id_t opened_id;
  logic dropped_valid;
  class_t dropped_cls;
  event_id_t dropped_id;
  logic [NumCommitSlots-1:0] closed_watermark_valid;
  class_t [NumCommitSlots-1:0] closed_watermark_cls;
  event_id_t [NumCommitSlots-1:0] closed_watermark_id;
  id_reg_t [NumClasses-1:0] watermark;
  quarter_mask_t expire_quarters;
  id_reg_t [NumClasses-1:0] newest_open;
  id_reg_t [NumClasses-1:0] newest_accepted;
  id_reg_t newest_processed;
  id_reg_t newest;

  // Close
  logic info_write_valid;
  handle_t info_write_handle;
  event_info_t info_write;
  logic [NumCommitSlots-1:0] close_err_valid;
  error_rec_t [NumCommitSlots-1:0] close_err;
  logic [NumCommitSlots-1:0] timed_out;
  class_t [NumCommitSlots-1:0] timed_out_cls;

  // Errors and statistics
  logic orphan_err_valid;
  error_rec_t orphan_err;
  logic reject_err_valid;
  error_rec_t reject_err;
  logic [NumErrorSources-1:0] err_source_valid;
  error_rec_t [NumErrorSources-1:0] err_source;
  logic err_overflow;
  table_stat_t lane_stat;
  logic accept_refused;
  class_t accept_refused_cls;
  pending_t [NumClasses-1:0] pending_late_q;
  pending_t [NumClasses-1:0] pending_refused_q;
  logic stat_slot_free;
  logic emit_late;
  logic emit_refused;
  class_t emit_cls;
  logic release_q;

  evb_id_lane u_lane (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (run_start_i),
      .cfg_i               (cfg_i),
      .hdr_valid_i         (hdr_valid_i),
      .hdr_i               (hdr_i),
      .hdr_ready_o         (hdr_ready_o),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (rsp_o),
      .trig_valid_i        (trig_valid_i),
      .trig_i              (trig_i),
      .trig_ready_o        (trig_ready_o),
      .accept_count_o      (accept_count_o),
      .accepts_idle_o      (accepts_idle_o),
      .admit_ok_i          (admit_ok_i),
      .admit_wait_i        (admit_wait_i),
      .release_count_i     (release_count_i),
      .out_of_order_freed_i(out_of_order_freed_i),
      .way_status_i        (way_status),
      .cam_i               (cam),
      .cam_used_i          (cam_used_o),
      .cam_class_used_i    (cam_class_used),
      .table_write_o       (table_write),
      .way_write_o         (way_write),
      .handle_open_valid_o (handle_open_valid),
      .handle_open_o       (handle_open),
      .handle_join_valid_o (handle_join_valid),
      .handle_join_o       (handle_join),
      .query_handle_o      (query_handle),
      .query_closed_i      (query_closed),
      .query_seen_i        (query_seen),
      .pool_pop_o          (pool_pop),
      .pool_pop_cls_o      (pool_pop_cls),
      .pool_head_valid_i   (pool_head_valid),
      .pool_head_i         (pool_head),
      .free_handles_i      (free_handles),
      .class_used_i        (class_used),
      .seen_valid_o        (seen_valid),
      .seen_id_o           (seen_id),
      .processed_valid_o   (processed_valid),
      .processed_id_o      (processed_id),
      .accepted_valid_o    (accepted_valid),
      .accepted_cls_o      (accepted_cls),
      .accepted_id_o       (accepted_id),
      .opened_valid_o      (opened_valid),
      .opened_cls_o        (opened_cls),
      .opened_id_o         (opened_id),
      .dropped_valid_o     (dropped_valid),
      .dropped_cls_o       (dropped_cls),
      .dropped_id_o        (dropped_id),
      .watermark_i         (watermark),
      .newest_open_i       (newest_open),
      .newest_accepted_i   (newest_accepted),
      .newest_processed_i  (newest_processed),
      .newest_i            (newest),
      .info_write_valid_o  (info_write_valid),
      .info_write_handle_o (info_write_handle),
      .info_write_o        (info_write),
      .hold_valid_o        (hold_valid_o),
      .hold_cls_o          (hold_cls_o),
      .share_return_valid_o(share_return_valid_o),
      .share_return_cls_o  (share_return_cls_o),
      .share_return_cells_o(share_return_cells_o),
      .open_valid_o        (open_valid_o),
      .open_o              (open_o),
      .orphan_err_valid_o  (orphan_err_valid),
      .orphan_err_o        (orphan_err),
      .reject_err_valid_o  (reject_err_valid),
      .reject_err_o        (reject_err),
      .stat_o              (lane_stat),
      .accept_refused_o    (accept_refused),
      .accept_refused_cls_o(accept_refused_cls)
  );

  evb_way_state u_ways (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_tombs_i    (run_start_i),
      .expire_quarters_i(expire_quarters),
      .write_i          (table_write),
      .way_write_i      (way_write),
      .retire_valid_i   (retire_valid),
      .retire_i         (retire),
      .way_status_o     (way_status),
      .cam_o            (cam),
      .cam_used_o       (cam_used_o),
      .cam_class_used_o (cam_class_used)
  );

  evb_handle_state u_handles (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .open_valid_i     (handle_open_valid),
      .open_i           (handle_open),
      .join_valid_i     (handle_join_valid),
      .join_i           (handle_join),
      .query_handle_i   (query_handle),
      .query_closed_o   (query_closed),
      .query_seen_o     (query_seen),
      .close_valid_i    (close_valid_i),
      .close_i          (close_i),
      .close_late_o     (close_late),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .settle_valid_i   (settle_valid),
      .settle_handle_i  (settle_handle),
      .settle_seen_o    (settle_seen),
      .settle_done_o    (settle_done),
      .settle_cls_o     (settle_cls),
      .settle_status_o  (settle_status),
      .settle_all_done_o(settle_all_done),
      .release_valid_i  (handle_release_valid),
      .release_handle_i (handle_release),
      .cls_o            (handle_cls),
      .seen_o           (handle_seen),
      .done_o           (handle_done),
      .in_use_o         (in_use),
      .settled_o        (settled),
      .covered_o        (covered),
      .complete_o       (complete_o)
  );

  evb_handle_pool u_pool (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pop_i                 (pool_pop),
      .pop_cls_i             (pool_pop_cls),
      .head_valid_o          (pool_head_valid),
      .head_o                (pool_head),
      .free_count_o          (free_handles),
      .class_used_o          (class_used),
      .cls_i                 (handle_cls),
      .seen_i                (handle_seen),
      .done_i                (handle_done),
      .in_use_i              (in_use),
      .settled_i             (settled),
      .covered_i             (covered),
      .discard_valid_i       (discard_valid),
      .discard_handle_i      (settle_handle),
      .sched_release_valid_i (sched_release_valid_i),
      .sched_release_handle_i(sched_release_handle_i),
      .walk_valid_o          (walk_valid_o),
      .walk_o                (walk_o),
      .walk_ready_i          (walk_ready_i),
      .walk_done_valid_i     (walk_done_valid_i),
      .walk_done_handle_i    (walk_done_handle_i),
      .desc_pending_i        (desc_pending_i),
      .release_valid_o       (handle_release_valid),
      .release_handle_o      (handle_release)
  );

  evb_watermarks #(
      .NumSeen(1),
      .NumWatermarkSources(NumCommitSlots + 1)
  ) u_watermarks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (run_start_i),
      .seen_valid_i      (seen_valid),
      .seen_id_i         (seen_id),
      .processed_valid_i (processed_valid),
      .processed_id_i    (processed_id),
      .accepted_valid_i  (accepted_valid),
      .accepted_cls_i    (accepted_cls),
      .accepted_id_i     (accepted_id),
      .opened_valid_i    (opened_valid),
      .opened_cls_i      (opened_cls),
      .opened_id_i       (opened_id),
      .closed_valid_i    ({dropped_valid, closed_watermark_valid}),
      .closed_cls_i      ({dropped_cls, closed_watermark_cls}),
      .closed_id_i       ({dropped_id, closed_watermark_id}),
      .watermark_o       (watermark),
      .newest_open_o     (newest_open),
      .newest_accepted_o (newest_accepted),
      .newest_processed_o(newest_processed),
      .newest_o          (newest),
      .expire_quarters_o (expire_quarters)
  );

  evb_table_close u_close (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .info_write_valid_i   (info_write_valid),
      .info_write_handle_i  (info_write_handle),
      .info_write_i         (info_write),
      .commit_valid_i       (commit_valid_i),
      .commit_i             (commit_i),
      .settle_valid_o       (settle_valid),
      .settle_handle_o      (settle_handle),
      .settle_seen_i        (settle_seen),
      .settle_done_i        (settle_done),
      .settle_cls_i         (settle_cls),
      .settle_status_i      (settle_status),
      .settle_all_done_i    (settle_all_done),
      .discard_valid_o      (discard_valid),
      .closed_valid_o       (closed_valid_o),
      .closed_o             (closed_o),
      .unseen_return_valid_o(unseen_return_valid_o),
      .unseen_return_cls_o  (unseen_return_cls_o),
      .unseen_return_cells_o(unseen_return_cells_o),
      .retire_valid_o       (retire_valid),
      .retire_o             (retire),
      .watermark_valid_o    (closed_watermark_valid),
      .watermark_cls_o      (closed_watermark_cls),
      .watermark_id_o       (closed_watermark_id),
      .err_valid_o          (close_err_valid),
      .err_o                (close_err),
      .timed_out_o          (timed_out),
      .timed_out_cls_o      (timed_out_cls)
  );

  // Merge the error records
  assign err_source_valid = {reject_err_valid, orphan_err_valid, close_err_valid};
  assign err_source = {reject_err, orphan_err, close_err};

  evb_table_errors #(
      .NumSources(NumErrorSources),
      .Depth(16)
  ) u_errors (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (err_source_valid),
      .rec_i     (err_source),
      .valid_o   (err_valid_o),
      .rec_o     (err_o),
      .overflow_o(err_overflow)
  );

  // Late closes and refused accepts wait for a cycle without a header statistic
  assign stat_slot_free = !(lane_stat.late || lane_stat.orphan || lane_stat.duplicate ||
                            lane_stat.refused || lane_stat.out_of_order_open ||
                            lane_stat.out_of_order_full || lane_stat.out_of_window);

  always_comb begin
    emit_late = 1'b0;
    emit_refused = 1'b0;
    emit_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (pending_refused_q[c] != '0) begin
        emit_refused = 1'b1;
        emit_cls = class_t'(c);
      end
    end
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (pending_late_q[c] != '0) begin
        emit_late = 1'b1;
        emit_refused = 1'b0;
        emit_cls = class_t'(c);
      end
    end
    if (!stat_slot_free) begin
      emit_late = 1'b0;
      emit_refused = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_late_q <= '0;
      pending_refused_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        logic [PortCountW-1:0] late_count;
        late_count = '0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          late_count = late_count + PortCountW'(close_late[p] && close_i[p].cls == class_t'(c));
        end
        pending_late_q[c] <= pending_late_q[c] + pending_t'(late_count)
            - pending_t'(emit_late && emit_cls == class_t'(c));
        pending_refused_q[c] <= pending_refused_q[c]
            + pending_t'(accept_refused && accept_refused_cls == class_t'(c))
            - pending_t'(emit_refused && emit_cls == class_t'(c));
      end
    end
  end

  always_comb begin
    stat_o = lane_stat;
    if (emit_late || emit_refused) begin
      stat_o.late = emit_late;
      stat_o.refused = emit_refused;
      stat_o.header_cls = emit_cls;
    end
    stat_o.timed_out = timed_out;
    stat_o.timed_out_cls = timed_out_cls;
  end

  // Release of a handle, a table way or an out-of-order place
  // An open counts as a release too. A header refused while the admission flag
  // was down can belong to the event that the next header opens, and its port
  // must send it again to join that event before it times out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= handle_release_valid || (retire_valid != '0) || (out_of_order_freed_i != '0) ||
          open_valid_o;
    end
  end

  assign release_o = release_q;
  assign free_handles_o = free_handles;

  // Interface checks
  `EVB_ASSERT(NoErrorOverflow, !err_overflow)
  `EVB_ASSERT(OpenedHandleCounted, $past(pool_pop) |-> free_handles != handle_count_t'(NumHandles))
  `EVB_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `EVB_ASSERT_KNOWN(ClosedValidKnown, closed_valid_o)
  `EVB_ASSERT_KNOWN(CompleteKnown, complete_o)
  for (genvar c = 0; c < NumClasses; c++) begin : gen_pending_checks
    `EVB_ASSERT(PendingLateBound, pending_late_q[c] != '1)
    `EVB_ASSERT(PendingRefusedBound, pending_refused_q[c] != '1)
  end

endmodule
