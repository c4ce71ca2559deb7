// Event table ID lane

`include "evb_assert.svh"

module evb_id_lane
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // The unit reads only a few fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Admission inputs
    input logic        [NumClasses-1:0] admit_ok_i,
    input logic        [NumClasses-1:0] admit_wait_i,
    input wake_count_t                  release_count_i,

    // Out-of-order places freed by the scheduler, per class
    input side_count_t [NumClasses-1:0] out_of_order_freed_i,

    // Way state and CAM
    input  way_row_status_t [      NumSets-1:0] way_status_i,
    input  cam_entry_t      [NumCamEntries-1:0] cam_i,
    input  cam_count_t                          cam_used_i,
    input  logic            [   NumClasses-1:0] cam_class_used_i,
    output tag_write_t                          table_write_o,
    output way_write_t                          way_write_o,

    // Handle state
    output logic         handle_open_valid_o,
    output handle_open_t handle_open_o,
    output logic         handle_join_valid_o,
    output handle_join_t handle_join_o,
    output handle_t      query_handle_o,
    input  logic         query_closed_i,
    input  port_mask_t   query_seen_i,

    // Handle pool
    output logic                           pool_pop_o,
    output class_t                         pool_pop_cls_o,
    input  logic                           pool_head_valid_i,
    input  handle_t                        pool_head_i,
    input  handle_count_t                  free_handles_i,
    input  logic          [NumClasses-1:0] class_used_i,

    // Watermarks
    output logic                       seen_valid_o,
    output event_id_t                  seen_id_o,
    output logic                       processed_valid_o,
    output event_id_t                  processed_id_o,
    output logic                       accepted_valid_o,
    output class_t                     accepted_cls_o,
    output event_id_t                  accepted_id_o,
    output logic                       opened_valid_o,
    output class_t                     opened_cls_o,
    output event_id_t                  opened_id_o,
    output logic                       dropped_valid_o,
    output class_t                     dropped_cls_o,
    output event_id_t                  dropped_id_o,
    input  id_reg_t   [NumClasses-1:0] watermark_i,
    input  id_reg_t   [NumClasses-1:0] newest_open_i,
    input  id_reg_t   [NumClasses-1:0] newest_accepted_i,
    input  id_reg_t                    newest_processed_i,
    input  id_reg_t                    newest_i,

    // Event facts for the close
    output logic        info_write_valid_o,
    output handle_t     info_write_handle_o,
    output event_info_t info_write_o,

    // Admission and open results
    output logic        hold_valid_o,
    output class_t      hold_cls_o,
    output logic        share_return_valid_o,
    output class_t      share_return_cls_o,
    output frag_cells_t share_return_cells_o,
    output logic        open_valid_o,
    output open_rec_t   open_o,

    // Error records and statistics
    output logic        orphan_err_valid_o,
    output error_rec_t  orphan_err_o,
    output logic        reject_err_valid_o,
    output error_rec_t  reject_err_o,
    output table_stat_t stat_o,
    output logic        accept_refused_o,
    output class_t      accept_refused_cls_o
);

  localparam int unsigned NumRowWrites = 3;

  typedef struct packed {
    logic     valid;
    hdr_req_t hdr;
  } hdr_stage_t;

  typedef struct packed {
    logic     valid;
    tag_row_t row;
    set_t     set;
  } row_write_t;

  // Header lane
  logic active_q;
  hdr_stage_t header_1_q;
  hdr_stage_t header_2_q;
  hdr_stage_t header_3_q;
  hdr_stage_t header_4_q;
  logic header_valid;
  lookup_t header_found;
  tag_row_t header_row;
  logic header_hit;
  port_mask_t [NumClasses-1:0] class_ports;

  // Accept lane
  logic accept_issue;
  event_id_t accept_issue_id;
  event_id_t accept_fetch_id;
  event_id_t accept_compare_id;
  logic accept_valid;
  // The reserved bits of the accept word are not read
  /* verilator lint_off UNUSEDSIGNAL */
  trig_word_t accept_decide;
  /* verilator lint_on UNUSEDSIGNAL */
  lookup_t accept_found;
  tag_row_t accept_row;
  logic accept_processed;

  // Row writes, newest first
  tag_write_t write_q;
  row_write_t [NumRowWrites-1:0] row_write_q;
  logic [NumRowWrites-1:0] row_write_valid;
  set_t [NumRowWrites-1:0] row_write_set;
  tag_row_t [NumRowWrites-1:0] row_write_row;

  // Opening lane
  logic trigger_mode;
  class_t open_cls;
  set_t open_set;
  logic [NumSets-1:0] header_set_select_q;
  logic [NumSets-1:0] accept_set_select_q;
  logic [NumSets-1:0] open_set_select;
  way_row_status_t open_status;
  tag_row_t open_row;
  logic way_available;
  way_t way_chosen;
  cam_index_t cam_free;
  logic admissible;
  logic place_available;
  tag_entry_t open_entry;
  logic event_open;
  logic event_drop;
  tag_write_t table_write;
  tag_row_t write_row;
  way_write_t way_write;

  // Decisions
  hdr_rsp_t response;
  class_t header_cls;
  logic grant_truncated;
  frag_cells_t share_return_cells;
  logic header_open;
  logic header_join;
  logic header_drop_event;
  logic header_orphan;
  logic header_out_of_window;
  logic header_expected;
  logic header_moves;
  logic agree_wait;
  logic out_of_window;
  logic out_of_order_open;
  logic out_of_order_full;
  logic accept_open;
  logic accept_drop_event;
  logic accept_wait;
  logic accept_reject;
  logic header_at_admission;
  logic header_granted;
  logic accept_at_admission;
  wake_count_t [WakeDelay-1:0] release_count_q;
  wake_count_t wake_count;
  wake_count_t wait_wake_count;

  // Registered results
  logic rsp_valid_q;
  hdr_rsp_t rsp_q;
  logic hold_valid_q;
  class_t hold_cls_q;
  logic share_return_valid_q;
  class_t share_return_cls_q;
  frag_cells_t share_return_cells_q;
  logic open_valid_q;
  open_rec_t open_q;
  logic orphan_err_valid_q;
  error_rec_t orphan_err_q;
  logic reject_err_valid_q;
  error_rec_t reject_err_q;
  table_stat_t stat_q;
  logic accept_refused_q;
  class_t accept_refused_cls_q;
  logic info_write_valid_q;
  handle_t info_write_handle_q;
  event_info_t info_write_q;

  // Ready after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign hdr_ready_o  = active_q;
  assign trigger_mode = cfg_i.mode == ModeTrigger;

  // Header lane stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_1_q <= '0;
      header_2_q <= '0;
      header_3_q <= '0;
      header_4_q <= '0;
    end else begin
      header_1_q <= '{valid: hdr_valid_i && hdr_ready_o, hdr: hdr_i};
      header_2_q <= header_1_q;
      header_3_q <= header_2_q;
      header_4_q <= header_3_q;
    end
  end

  assign header_valid = header_4_q.valid;

  // Spread the row writes over the lookup ports
  for (genvar i = 0; i < NumRowWrites; i++) begin : gen_row_writes
    assign row_write_valid[i] = row_write_q[i].valid;
    assign row_write_set[i]   = row_write_q[i].set;
    assign row_write_row[i]   = row_write_q[i].row;
  end

  // Header lookup, one tag RAM copy per lane
  evb_id_lookup #(
      .NumRowWrites(NumRowWrites)
  ) u_header_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_valid_i     (header_1_q.valid),
      .read_id_i        (header_1_q.hdr.event_id),
      .fetch_id_i       (header_2_q.hdr.event_id),
      .compare_id_i     (header_3_q.hdr.event_id),
      .decide_valid_i   (header_valid),
      .decide_id_i      (header_4_q.hdr.event_id),
      .row_write_valid_i(row_write_valid),
      .row_write_set_i  (row_write_set),
      .row_write_row_i  (row_write_row),
      .table_write_id_i (table_write.entry.event_id),
      .table_write_set_i(table_write.location.set),
      .table_write_i    (write_q),
      .way_status_i     (way_status_i),
      .cam_i            (cam_i),
      .row_o            (header_row),
      .found_o          (header_found)
  );

  // Accept queue and lookup
  evb_accept_queue u_accept_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_q),
      .trig_valid_i  (trig_valid_i),
      .trig_i        (trig_i),
      .trig_ready_o  (trig_ready_o),
      .issue_valid_o (accept_issue),
      .issue_id_o    (accept_issue_id),
      .fetch_id_o    (accept_fetch_id),
      .compare_id_o  (accept_compare_id),
      .decide_valid_o(accept_valid),
      .decide_o      (accept_decide),
      .wait_i        (accept_wait),
      .processed_i   (accept_processed),
      .idle_o        (accepts_idle_o)
  );

  evb_id_lookup #(
      .NumRowWrites(NumRowWrites)
  ) u_accept_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_valid_i     (accept_issue),
      .read_id_i        (accept_issue_id),
      .fetch_id_i       (accept_fetch_id),
      .compare_id_i     (accept_compare_id),
      .decide_valid_i   (accept_valid),
      .decide_id_i      (accept_decide.event_id),
      .row_write_valid_i(row_write_valid),
      .row_write_set_i  (row_write_set),
      .row_write_row_i  (row_write_row),
      .table_write_id_i (table_write.entry.event_id),
      .table_write_set_i(table_write.location.set),
      .table_write_i    (write_q),
      .way_status_i     (way_status_i),
      .cam_i            (cam_i),
      .row_o            (accept_row),
      .found_o          (accept_found)
  );

  // Select the opening lane of the mode
  assign open_cls = trigger_mode ? accept_decide.cls : header_4_q.hdr.cls;
  assign open_set = trigger_mode ? id_set(accept_decide.event_id) : id_set(header_4_q.hdr.event_id);
  assign open_row = trigger_mode ? accept_row : header_row;

  // Decode the set of both lanes in the compare stage
  // Both lanes shift every cycle, so the decode registered from the compare stage belongs to
  // the decided ID. The way status row is then picked straight from flops, and the decode of
  // the decided ID stays off the path through the way choice into the way state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_set_select_q <= NumSets'(1);
      accept_set_select_q <= NumSets'(1);
    end else begin
      header_set_select_q <= NumSets'(1) << id_set(header_3_q.hdr.event_id);
      accept_set_select_q <= NumSets'(1) << id_set(accept_compare_id);
    end
  end

  assign open_set_select = trigger_mode ? accept_set_select_q : header_set_select_q;

  // Pick the way status row of the open set
  always_comb begin
    open_status = '0;
    for (int unsigned s = 0; s < NumSets; s++) begin
      open_status = open_status |
          (way_status_i[s] & {$bits(way_row_status_t) {open_set_select[s]}});
    end
  end

  evb_open_space u_open_space (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .open_cls_i          (open_cls),
      .open_status_i       (open_status),
      .admit_ok_i          (admit_ok_i),
      .cam_i               (cam_i),
      .cam_used_i          (cam_used_i),
      .cam_class_used_i    (cam_class_used_i),
      .pool_head_valid_i   (pool_head_valid_i),
      .free_handles_i      (free_handles_i),
      .class_used_i        (class_used_i),
      .out_of_order_open_i (out_of_order_open),
      .out_of_order_freed_i(out_of_order_freed_i),
      .way_available_o     (way_available),
      .way_chosen_o        (way_chosen),
      .cam_free_o          (cam_free),
      .admissible_o        (admissible),
      .place_available_o   (place_available)
  );

  // Judge the header against the newest ID and the jump candidate
  assign header_hit = header_found.hit_open || header_found.hit_tomb;

  for (genvar c = 0; c < NumClasses; c++) begin : gen_class_ports
    assign class_ports[c] = cfg_i.cls[c].expected_enabled;
  end

  evb_id_window u_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .data_mode_i       (!trigger_mode),
      .window_i          (cfg_i.id_window),
      .class_ports_i     (class_ports),
      .fetch_id_i        (header_2_q.hdr.event_id),
      .compare_id_i      (header_3_q.hdr.event_id),
      .compare_port_i    (header_3_q.hdr.port),
      .compare_cls_i     (header_3_q.hdr.cls),
      .header_valid_i    (header_valid),
      .header_i          (header_4_q.hdr),
      .header_expected_i (header_expected),
      .header_hit_i      (header_hit),
      .accept_moves_i    (accept_valid && trigger_mode),
      .accept_processed_i(accept_processed),
      .newest_i          (newest_i),
      .agree_wait_o      (agree_wait),
      .out_of_window_o   (out_of_window),
      .header_moves_o    (header_moves),
      .wake_count_o      (wake_count),
      .wait_wake_count_o (wait_wake_count)
  );

  // Decide the header and the accept
  assign query_handle_o = header_found.entry.handle;

  evb_id_decide u_decide (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .header_valid_i        (header_valid),
      .header_i              (header_4_q.hdr),
      .header_found_i        (header_found),
      .accept_valid_i        (accept_valid),
      .accept_cls_i          (accept_decide.cls),
      .accept_id_i           (accept_decide.event_id),
      .accept_found_i        (accept_found),
      .watermark_i           (watermark_i),
      .newest_open_i         (newest_open_i),
      .newest_accepted_i     (newest_accepted_i),
      .newest_processed_i    (newest_processed_i),
      .query_closed_i        (query_closed_i),
      .query_seen_i          (query_seen_i),
      .admissible_i          (admissible),
      .admit_wait_i          (admit_wait_i),
      .place_available_i     (place_available),
      .pool_head_i           (pool_head_i),
      .agree_wait_i          (agree_wait),
      .out_of_window_i       (out_of_window),
      .wake_count_i          (wake_count),
      .wait_wake_count_i     (wait_wake_count),
      .release_count_i       (release_count_q[WakeDelay-1]),
      .response_o            (response),
      .header_cls_o          (header_cls),
      .grant_truncated_o     (grant_truncated),
      .share_return_cells_o  (share_return_cells),
      .header_open_o         (header_open),
      .header_join_o         (header_join),
      .header_drop_event_o   (header_drop_event),
      .header_orphan_o       (header_orphan),
      .header_out_of_window_o(header_out_of_window),
      .header_expected_o     (header_expected),
      .out_of_order_open_o   (out_of_order_open),
      .out_of_order_full_o   (out_of_order_full),
      .header_at_admission_o (header_at_admission),
      .header_granted_o      (header_granted),
      .accept_open_o         (accept_open),
      .accept_drop_event_o   (accept_drop_event),
      .accept_wait_o         (accept_wait),
      .accept_reject_o       (accept_reject),
      .accept_at_admission_o (accept_at_admission)
  );

  assign accept_processed = accept_valid && !accept_wait;

  // Table write of the opening lane
  assign event_open = trigger_mode ? accept_open : header_open;
  assign event_drop = trigger_mode ? accept_drop_event : header_drop_event;
  assign open_entry = trigger_mode ?
      '{
          event_id: accept_decide.event_id,
          cls: accept_decide.cls,
          handle: pool_head_i,
          bcid: accept_decide.bcid
      } :
      '{
          event_id: header_4_q.hdr.event_id,
          cls: header_4_q.hdr.cls,
          handle: pool_head_i,
          bcid: header_4_q.hdr.bcid
      };

  always_comb begin
    table_write = '0;
    table_write.entry = open_entry;
    table_write.tomb = event_drop;
    table_write.location.set = open_set;
    if (way_available) begin
      table_write.location.way = way_chosen;
    end else begin
      table_write.location.in_cam = 1'b1;
      table_write.location.cam = cam_free;
    end
    table_write.valid = event_open || (event_drop && way_available);
    write_row = open_row;
    write_row[way_chosen] = open_entry;
  end

  assign table_write_o = table_write;

  // Way write with the admission kept apart
  // The admission result is the last input of the decide. The way state applies it as the
  // final select between the open and the tombstone, so it does not pass through the write
  // enable of every way.
  assign way_write = '{
          valid: trigger_mode ? accept_at_admission : header_at_admission,
          set_select: open_set_select,
          admitted: trigger_mode ? admissible : header_granted,
          lossless: cfg_i.cls[open_cls].lossless || admit_wait_i[open_cls]
      };

  assign way_write_o = way_write;

  // Handle state and pool updates
  assign pool_pop_o = event_open;
  assign pool_pop_cls_o = open_cls;
  assign handle_open_valid_o = event_open;
  assign handle_open_o = '{
          handle: pool_head_i,
          cls: open_cls,
          first_seen: !trigger_mode,
          first_port: header_4_q.hdr.port,
          truncated: !trigger_mode && grant_truncated
      };
  assign handle_join_valid_o = header_join;
  assign handle_join_o = '{
          handle: header_found.entry.handle,
          port: header_4_q.hdr.port,
          truncated: grant_truncated,
          bcid_mismatch: response.bcid_mismatch
      };

  // Watermark requests
  // Only accepts move the newest ID in trigger-driven mode and only judged headers in
  // data-driven mode, so the lane gives the watermarks one ID per cycle.
  assign seen_valid_o = trigger_mode ? accept_valid : header_moves;
  assign seen_id_o = trigger_mode ? accept_decide.event_id : header_4_q.hdr.event_id;
  assign processed_valid_o = accept_processed && trigger_mode;
  assign processed_id_o = accept_decide.event_id;
  assign accepted_valid_o = accept_open || accept_drop_event;
  assign accepted_cls_o = accept_decide.cls;
  assign accepted_id_o = accept_decide.event_id;
  assign opened_valid_o = header_open;
  assign opened_cls_o = header_4_q.hdr.cls;
  assign opened_id_o = header_4_q.hdr.event_id;
  assign dropped_valid_o = event_drop;
  assign dropped_cls_o = open_cls;
  assign dropped_id_o = open_entry.event_id;

  // Row write and its history for the patches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      row_write_q <= '0;
    end else begin
      // Hold the fields of the last write until the next one. The open record
      // and the event facts carry the same values into RAM write ports, and
      // synthesis would merge an identical register with them.
      if (table_write.valid) begin
        write_q <= table_write;
      end else begin
        write_q.valid <= 1'b0;
      end
      row_write_q[0] <= '{
          valid: table_write.valid && !table_write.location.in_cam,
          row: write_row,
          set: open_set
      };
      for (int unsigned i = 1; i < NumRowWrites; i++) begin
        row_write_q[i] <= row_write_q[i-1];
      end
    end
  end

  // Delay the release count for retry wake-ups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count_q <= '0;
    end else begin
      release_count_q <= {release_count_q[WakeDelay-2:0], release_count_i};
    end
  end

  assign accept_count_o = wake_count;

  // Registered results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      hold_valid_q <= 1'b0;
      hold_cls_q <= '0;
      share_return_valid_q <= 1'b0;
      share_return_cls_q <= '0;
      share_return_cells_q <= '0;
      open_valid_q <= 1'b0;
      open_q <= '0;
      orphan_err_valid_q <= 1'b0;
      orphan_err_q <= '0;
      reject_err_valid_q <= 1'b0;
      reject_err_q <= '0;
      stat_q <= '0;
      accept_refused_q <= 1'b0;
      accept_refused_cls_q <= '0;
      info_write_valid_q <= 1'b0;
      info_write_handle_q <= '0;
      info_write_q <= '0;
    end else begin
      rsp_valid_q <= header_valid;
      rsp_q <= response;

      hold_valid_q <= event_open;
      hold_cls_q <= open_cls;

      share_return_valid_q <= (header_open || header_join) && (share_return_cells != '0);
      share_return_cls_q <= header_cls;
      share_return_cells_q <= share_return_cells;

      open_valid_q <= event_open;
      open_q <= '{
          handle: pool_head_i,
          event_id: open_entry.event_id,
          cls: open_cls,
          bcid: open_entry.bcid,
          hint: trigger_mode ? accept_decide.hint : '0,
          hint_valid: trigger_mode && accept_decide.hint_valid,
          out_of_order: out_of_order_open
      };

      info_write_valid_q <= event_open;
      info_write_handle_q <= pool_head_i;
      info_write_q <= '{
          event_id: open_entry.event_id,
          bcid: open_entry.bcid,
          location: table_write.location
      };

      orphan_err_valid_q <= header_orphan || header_out_of_window;
      orphan_err_q <= '{
          kind: header_orphan ? ErrOrphan : ErrOutOfWindow,
          cls: header_4_q.hdr.cls,
          port: header_4_q.hdr.port,
          missing: '0,
          received: '0,
          event_id: header_4_q.hdr.event_id,
          bcid: header_4_q.hdr.bcid
      };
      reject_err_valid_q <= accept_reject;
      reject_err_q <= '{
          kind: ErrAcceptRejected,
          cls: accept_decide.cls,
          port: '0,
          missing: '0,
          received: '0,
          event_id: accept_decide.event_id,
          bcid: accept_decide.bcid
      };

      stat_q <= '0;
      stat_q.opened <= event_open;
      stat_q.opened_cls <= open_cls;
      stat_q.late <= header_valid && response.reason == DropLate;
      stat_q.orphan <= header_orphan;
      stat_q.duplicate <= header_valid && response.reason == DropDuplicate;
      stat_q.refused <= header_drop_event;
      stat_q.out_of_order_open <= out_of_order_open;
      stat_q.out_of_order_full <= out_of_order_full;
      stat_q.out_of_window <= header_out_of_window;
      stat_q.header_cls <= header_cls;
      stat_q.accept_received <= accept_processed;
      stat_q.accept_rejected <= accept_reject;
      stat_q.accept_cls <= accept_decide.cls;
      accept_refused_q <= accept_drop_event;
      accept_refused_cls_q <= accept_decide.cls;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign hold_valid_o = hold_valid_q;
  assign hold_cls_o = hold_cls_q;
  assign share_return_valid_o = share_return_valid_q;
  assign share_return_cls_o = share_return_cls_q;
  assign share_return_cells_o = share_return_cells_q;
  assign open_valid_o = open_valid_q;
  assign open_o = open_q;
  assign orphan_err_valid_o = orphan_err_valid_q;
  assign orphan_err_o = orphan_err_q;
  assign reject_err_valid_o = reject_err_valid_q;
  assign reject_err_o = reject_err_q;
  assign stat_o = stat_q;
  assign accept_refused_o = accept_refused_q;
  assign accept_refused_cls_o = accept_refused_cls_q;
  assign info_write_valid_o = info_write_valid_q;
  assign info_write_handle_o = info_write_handle_q;
  assign info_write_o = info_write_q;

  // Handshakes and lane invariants
  `EVB_ASSERT(HeaderAnswered, hdr_valid_i && hdr_ready_o |-> ##5 rsp_valid_o)
  `EVB_ASSERT(OpenHasHandle, event_open |-> pool_head_valid_i)
  `EVB_ASSERT(DropWithoutOpen, !(event_open && event_drop))
  // Check the way write against the table write
  logic way_written;

  assign way_written = way_write.valid && !table_write.location.in_cam &&
      (way_write.admitted || !way_write.lossless);

  `EVB_ASSERT(WayWriteMatches, way_written == (table_write.valid && !table_write.location.in_cam))
  `EVB_ASSERT(
      CamWriteMatches,
      table_write.valid && table_write.location.in_cam |-> way_write.valid && way_write.admitted)
  `EVB_ASSERT(
      WayWriteTomb,
      table_write.valid && !table_write.location.in_cam |-> table_write.tomb == !way_write.admitted)
  `EVB_ASSERT(
      OpenSetInTime,
      (trigger_mode ? accept_valid : header_valid) |-> open_set_select == NumSets'(1) << open_set)
  `EVB_ASSERT(OneHeaderRecord, !(header_orphan && header_out_of_window))

  `EVB_ASSERT(
      WindowInRange,
      cfg_i.invalid || (cfg_i.id_window != '0 && cfg_i.id_window <= id_window_t'(IdWindowMax)))

`ifndef SYNTHESIS
  // Check the newest accepted ID after an open or a lossy refusal
  logic moved_q;
  class_t moved_cls_q;
  event_id_t moved_id_q;
  logic newest_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
      moved_cls_q <= '0;
      moved_id_q <= '0;
    end else begin
      moved_q <= (accept_open || accept_drop_event) && !clear_i;
      moved_cls_q <= accept_decide.cls;
      moved_id_q <= accept_decide.event_id;
    end
  end

  assign newest_moved = newest_accepted_i[moved_cls_q].valid && !id_newer(
      moved_id_q, newest_accepted_i[moved_cls_q].id
  );

  `EVB_ASSERT(AcceptMovesNewest, moved_q |-> newest_moved)
`endif

endmodule
