// Event table ID lane

`include "evb_assert.svh"

// Stage map. The tag RAM answers two cycles after its read, so the lookup
// spans these cycles, counted from the transfer of a header (cycle 0) or the
// issue of an accept:
//
//   header  accept  step
//   1       0       hash to the set and read the tag row (header copy or
//                   accept copy)
//   2       1       wait for the RAM
//   3       2       patch the row with the last three row writes, compare the
//                   four ways and the CAM
//   4       3       decide against the handle state, registers, way state and
//                   the row write of the cycle before, then update the flops
//   5       4       write the tag row, respond
//
// The header lane runs one cycle behind the accept lane, so an accept and a
// header of one ID that arrive together are decided accept first. Way state,
// CAM, watermarks and out-of-order places change at the end of the decide
// cycle, so the next decide sees them without a bypass. The handle state takes
// an open or join one cycle later and bypasses it into the next decide. Only
// the opening lane of the mode writes rows.

module evb_id_lane
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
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

    // Admission inputs
    input logic        [NumClasses-1:0] admit_ok_i,
    input wake_count_t                  release_count_i,

    // Out-of-order places freed by the scheduler, per class
    input side_count_t [NumClasses-1:0] out_of_order_freed_i,

    // Way state and CAM
    input  way_row_status_t [      NumSets-1:0] way_status_i,
    input  cam_entry_t      [NumCamEntries-1:0] cam_i,
    input  cam_count_t                          cam_used_i,
    input  logic            [   NumClasses-1:0] cam_class_used_i,
    output tag_write_t                          table_write_o,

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
    output logic      [           1:0] seen_valid_o,
    output event_id_t [           1:0] seen_id_o,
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

  typedef struct packed {
    logic     valid;
    hdr_req_t hdr;
  } hdr_stage_t;

  typedef struct packed {
    logic       valid;
    trig_word_t trig;
  } trig_stage_t;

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
  lookup_t header_lookup_q;
  tag_row_t header_row_q;
  tag_row_t header_row_raw;
  tag_row_t header_row_patched;

  // Accept lane
  trig_word_t [AcceptSlots-1:0] accept_buffer_q;
  logic [AcceptSlotW-1:0] accept_head_q;
  logic [AcceptSlotW-1:0] accept_tail_q;
  logic [AcceptCountW-1:0] accept_count_q;
  logic [AcceptCountW-1:0] accept_issued_q;
  logic [AcceptCountW-1:0] accept_issued;
  logic [AcceptCountW-1:0] accept_unissued;
  logic accept_squash_q;
  logic accept_push;
  logic accept_issue;
  trig_word_t accept_issue_word;
  trig_stage_t accept_2_q;
  trig_stage_t accept_3_q;
  trig_stage_t accept_4_q;
  lookup_t accept_lookup_q;
  tag_row_t accept_row_q;
  tag_row_t accept_row_raw;
  tag_row_t accept_row_patched;

  // Row writes
  tag_write_t write_q;
  row_write_t row_write_q;
  row_write_t row_history_1_q;
  row_write_t row_history_2_q;

  // Decide stage
  // The accept uses only the hit bits and the header not the tomb location
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_t header_found;
  lookup_t accept_found;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_row_t header_row;
  tag_row_t accept_row;
  logic accept_valid;
  logic header_valid;
  wake_count_t [WakeDelay-1:0] release_count_q;
  wake_count_t accepted_total_q;

  // Opening lane
  logic trigger_mode;
  class_t open_cls;
  set_t open_set;
  tag_row_t open_row;
  way_row_status_t open_status;
  logic way_free_found;
  logic way_tomb_found;
  way_t way_free;
  way_t way_tomb;
  logic way_available;
  way_t way_chosen;
  logic cam_free_found;
  cam_index_t cam_free;
  logic [ClassW:0] handle_reserve;
  logic [ClassW:0] cam_reserve;
  logic admissible;

  // Out-of-order places
  side_count_t places_free_q;
  side_count_t [NumClasses-1:0] places_held_q;
  logic [ClassW:0] place_reserve;
  logic place_available;
  logic header_out_of_order;
  logic out_of_order_open;
  logic out_of_order_full;
  logic places_conserved;

  // Decisions
  logic header_open;
  logic header_join;
  logic header_drop_event;
  logic header_orphan;
  logic accept_open;
  logic accept_drop_event;
  logic accept_wait;
  logic accept_reject;
  logic accept_processed;
  hdr_rsp_t response;
  class_t header_cls;
  frag_cells_t [NumClasses-1:0] class_grant;
  frag_cells_t [NumClasses-1:0] class_return;
  logic [NumClasses-1:0] class_truncated;
  logic [NumClasses-1:0] class_port_enabled;
  frag_cells_t grant;
  logic grant_truncated;
  tag_entry_t open_entry;
  logic event_open;
  logic event_drop;
  tag_write_t table_write;
  tag_row_t write_row;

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

  // Apply a row write to a row of the same set
  function automatic tag_row_t patch(tag_row_t row, set_t set, row_write_t write);
    if (write.valid && write.set == set) begin
      return write.row;
    end
    return row;
  endfunction

  // Compare the four ways and the CAM by event ID alone
  function automatic lookup_t lookup(event_id_t id, set_t set, tag_row_t row,
                                     way_row_status_t status, cam_entry_t [NumCamEntries-1:0] cam);
    lookup_t result;
    result = '0;
    result.location.set = set;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (row[w].event_id == id) begin
        if (status[w].state == WayOpen) begin
          result.hit_open = 1'b1;
          result.hit_tomb = 1'b0;
          result.location.way = way_t'(w);
          result.entry = row[w];
        end else if (status[w].state == WayTomb && !result.hit_open) begin
          result.hit_tomb = 1'b1;
          result.tomb_reason = status[w].reason;
          result.location.way = way_t'(w);
          result.entry = row[w];
        end
      end
    end
    for (int unsigned e = 0; e < NumCamEntries; e++) begin
      if (cam[e].valid && cam[e].entry.event_id == id) begin
        result.hit_open = 1'b1;
        result.hit_tomb = 1'b0;
        result.location.in_cam = 1'b1;
        result.location.cam = cam_index_t'(e);
        result.entry = cam[e].entry;
      end
    end
    return result;
  endfunction

  // Correct a lookup with the table write of the cycle before
  function automatic lookup_t refresh(lookup_t found, event_id_t id, tag_write_t write);
    lookup_t result;
    result = found;
    if (write.valid && write.entry.event_id == id) begin
      result.hit_open = !write.tomb;
      result.hit_tomb = write.tomb;
      result.tomb_reason = CloseDropped;
      result.location = write.location;
      result.entry = write.entry;
    end else if (write.valid && !write.location.in_cam && !found.location.in_cam &&
                 (found.hit_open || found.hit_tomb) && write.location.set == found.location.set &&
                 write.location.way == found.location.way) begin
      result.hit_open = 1'b0;
      result.hit_tomb = 1'b0;
    end
    return result;
  endfunction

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

  // Tag RAM, one read copy per slot, both written together
  evb_ram_1r1w #(
      .Depth(TagRowDepth),
      .Width(TagRowW)
  ) u_tags_header (
      .clk_i  (clk_i),
      .we_i   (row_write_q.valid),
      .waddr_i(row_write_q.set),
      .wdata_i(row_write_q.row),
      .re_i   (header_1_q.valid),
      .raddr_i(id_set(header_1_q.hdr.event_id)),
      .rdata_o(header_row_raw)
  );

  evb_ram_1r1w #(
      .Depth(TagRowDepth),
      .Width(TagRowW)
  ) u_tags_accept (
      .clk_i  (clk_i),
      .we_i   (row_write_q.valid),
      .waddr_i(row_write_q.set),
      .wdata_i(row_write_q.row),
      .re_i   (accept_issue),
      .raddr_i(id_set(accept_issue_word.event_id)),
      .rdata_o(accept_row_raw)
  );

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

  // Patch and compare the header row
  always_comb begin
    set_t set;
    set = id_set(header_3_q.hdr.event_id);
    header_row_patched = patch(header_row_raw, set, row_history_2_q);
    header_row_patched = patch(header_row_patched, set, row_history_1_q);
    header_row_patched = patch(header_row_patched, set, row_write_q);
  end

  always_ff @(posedge clk_i) begin
    header_row_q <= header_row_patched;
    header_lookup_q <= lookup(
        header_3_q.hdr.event_id,
        id_set(
            header_3_q.hdr.event_id
        ),
        header_row_patched,
        way_status_i[id_set(
            header_3_q.hdr.event_id
        )],
        cam_i
    );
  end

  // Accept buffer; entries leave when decided, and a waiting one is re-issued
  assign trig_ready_o = active_q && (accept_count_q < AcceptCountW'(AcceptSlots));
  assign accept_push = trig_valid_i && trig_ready_o;
  assign accept_issued = accept_squash_q ? '0 : accept_issued_q;
  assign accept_unissued = accept_count_q - accept_issued;
  assign accept_issue = (accept_unissued != '0) || accept_push;
  assign accept_issue_word = (accept_unissued != '0) ?
      accept_buffer_q[accept_head_q+AcceptSlotW'(accept_issued)] : trig_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_head_q <= '0;
      accept_tail_q <= '0;
      accept_count_q <= '0;
      accept_issued_q <= '0;
      accept_squash_q <= 1'b0;
      accept_2_q <= '0;
      accept_3_q <= '0;
      accept_4_q <= '0;
    end else begin
      if (accept_push) begin
        accept_tail_q <= accept_tail_q + 1'b1;
      end
      if (accept_processed) begin
        accept_head_q <= accept_head_q + 1'b1;
      end
      accept_count_q <= accept_count_q + AcceptCountW'(accept_push)
          - AcceptCountW'(accept_processed);
      accept_issued_q <= accept_issued + AcceptCountW'(accept_issue)
          - AcceptCountW'(accept_processed);
      accept_squash_q <= accept_wait;
      accept_2_q <= '{valid: accept_issue, trig: accept_issue_word};
      accept_3_q <= '{valid: accept_2_q.valid && !accept_squash_q, trig: accept_2_q.trig};
      accept_4_q <= '{valid: accept_3_q.valid && !accept_squash_q, trig: accept_3_q.trig};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_push) begin
      accept_buffer_q[accept_tail_q] <= trig_i;
    end
  end

  // Patch and compare the accept row
  always_comb begin
    set_t set;
    set = id_set(accept_3_q.trig.event_id);
    accept_row_patched = patch(accept_row_raw, set, row_history_2_q);
    accept_row_patched = patch(accept_row_patched, set, row_history_1_q);
    accept_row_patched = patch(accept_row_patched, set, row_write_q);
  end

  always_ff @(posedge clk_i) begin
    accept_row_q <= accept_row_patched;
    accept_lookup_q <= lookup(
        accept_3_q.trig.event_id,
        id_set(
            accept_3_q.trig.event_id
        ),
        accept_row_patched,
        way_status_i[id_set(
            accept_3_q.trig.event_id
        )],
        cam_i
    );
  end

  // Bring both lookups up to date with the write of the cycle before
  assign header_valid = header_4_q.valid;
  assign accept_valid = accept_4_q.valid && !accept_squash_q;
  assign header_found = refresh(header_lookup_q, header_4_q.hdr.event_id, write_q);
  assign accept_found = refresh(accept_lookup_q, accept_4_q.trig.event_id, write_q);
  assign header_row = patch(header_row_q, id_set(header_4_q.hdr.event_id), row_write_q);
  assign accept_row = patch(accept_row_q, id_set(accept_4_q.trig.event_id), row_write_q);

  // Pick a way or CAM entry for the opening lane
  assign open_cls = trigger_mode ? accept_4_q.trig.cls : header_4_q.hdr.cls;
  assign open_set = trigger_mode ? id_set(
      accept_4_q.trig.event_id
  ) : id_set(
      header_4_q.hdr.event_id
  );
  assign open_row = trigger_mode ? accept_row : header_row;
  assign open_status = way_status_i[open_set];

  always_comb begin
    way_free_found = 1'b0;
    way_tomb_found = 1'b0;
    way_free = '0;
    way_tomb = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (open_status[w].state == WayFree) begin
        way_free_found = 1'b1;
        way_free = way_t'(w);
      end
      if (open_status[w].state == WayTomb) begin
        way_tomb_found = 1'b1;
        way_tomb = way_t'(w);
      end
    end
    cam_free_found = 1'b0;
    cam_free = '0;
    for (int e = NumCamEntries - 1; e >= 0; e--) begin
      if (!cam_i[e].valid) begin
        cam_free_found = 1'b1;
        cam_free = cam_index_t'(e);
      end
    end
  end

  assign way_available = way_free_found || way_tomb_found;
  assign way_chosen = way_free_found ? way_free : way_tomb;

  // Keep one handle and one CAM entry for each enabled lossless class
  always_comb begin
    handle_reserve = '0;
    cam_reserve = '0;
    place_reserve = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (class_t'(c) != open_cls && cfg_i.cls[c].lossless &&
          cfg_i.cls[c].expected_enabled != '0) begin
        if (!class_used_i[c]) begin
          handle_reserve = handle_reserve + 1'b1;
        end
        if (!cam_class_used_i[c]) begin
          cam_reserve = cam_reserve + 1'b1;
        end
        if (places_held_q[c] == '0) begin
          place_reserve = place_reserve + 1'b1;
        end
      end
    end
  end

  // Keep one out-of-order place for each enabled lossless class
  assign place_available = places_free_q > side_count_t'(place_reserve);

  assign admissible = admit_ok_i[open_cls] && !cfg_i.invalid && pool_head_valid_i &&
      (free_handles_i > handle_count_t'(handle_reserve)) &&
      (way_available ||
       (cam_free_found &&
        (cam_count_t'(NumCamEntries) - cam_used_i > cam_count_t'(cam_reserve))));

  // Take the class of the event on a hit, open or tombstone, else the class field
  assign header_cls = (header_found.hit_open || header_found.hit_tomb) ?
      header_found.entry.cls : header_4_q.hdr.cls;

  // Work out the grant and the port check for every class
  always_comb begin
    logic [LenW-1:0] cells_needed;
    cells_needed = (header_4_q.hdr.length + LenW'(CellWords - 1)) >> $clog2(CellWords);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_truncated[c] = cells_needed > LenW'(cfg_i.cls[c].frag_max_cells);
      class_grant[c] = class_truncated[c] ? cfg_i.cls[c].frag_max_cells :
          frag_cells_t'(cells_needed);
      class_return[c] = cfg_i.cls[c].frag_max_cells - class_grant[c];
      class_port_enabled[c] = cfg_i.cls[c].expected_enabled[header_4_q.hdr.port];
    end
  end

  // Select the grant late, because the class of a hit comes through the refresh
  assign grant = class_grant[header_cls];
  assign grant_truncated = class_truncated[header_cls];

  // Decide the header
  assign query_handle_o = header_found.entry.handle;

  always_comb begin
    class_t    cls;
    event_id_t id;
    event_id_t ahead;
    event_id_t behind;
    logic      late_by_watermark;
    logic      late_by_span;
    logic      accept_pending;
    cls = header_4_q.hdr.cls;
    id = header_4_q.hdr.event_id;

    // Take an ID exactly half the range ahead of the watermark as newer
    ahead = id - watermark_i[cls].id;
    late_by_watermark = watermark_i[cls].valid &&
        ((ahead == '0) || (ahead[EventIdW-1] && (ahead[EventIdW-2:0] != '0)));

    // Older than the newest opened ID: late beyond a quarter of the range, else
    // out of order for an ID-ordered class
    behind = newest_open_i[cls].id - id;
    late_by_span = newest_open_i[cls].valid && !behind[EventIdW-1] && behind[EventIdW-2] &&
        (behind[EventIdW-3:0] != '0);
    header_out_of_order = cfg_i.cls[cls].id_ordered && newest_open_i[cls].valid &&
        id_newer(newest_open_i[cls].id, id);
    accept_pending = (!newest_processed_i.valid || id_newer(id, newest_processed_i.id)) &&
        !header_4_q.hdr.wait_expired;

    header_open = 1'b0;
    header_join = 1'b0;
    header_drop_event = 1'b0;
    header_orphan = 1'b0;
    out_of_order_open = 1'b0;
    out_of_order_full = 1'b0;
    response = '{
        port: header_4_q.hdr.port,
        disp: DispDrop,
        reason: DropNone,
        handle: header_found.entry.handle,
        cls: header_cls,
        grant: '0,
        truncated: 1'b0,
        bcid_mismatch: 1'b0,
        wake_on_accept: 1'b0,
        wake_count: '0
    };

    if (!class_port_enabled[header_cls]) begin
      response.reason = DropDisabled;
    end else if (header_found.hit_open) begin
      if (query_closed_i) begin
        response.reason = DropLate;
      end else if (query_seen_i[header_4_q.hdr.port]) begin
        response.reason = DropDuplicate;
      end else begin
        header_join = 1'b1;
        response.disp = DispAccept;
        response.grant = grant;
        response.truncated = grant_truncated;
        response.bcid_mismatch = header_4_q.hdr.bcid != header_found.entry.bcid;
      end
    end else if (header_found.hit_tomb) begin
      response.reason = (header_found.tomb_reason == CloseDropped) ? DropRefused : DropLate;
    end else if (late_by_watermark) begin
      response.reason = DropLate;
    end else if (trigger_mode) begin
      if (accept_pending) begin
        response.disp = DispRetry;
        response.wake_on_accept = 1'b1;
        response.wake_count = accepted_total_q;
      end else begin
        header_orphan   = 1'b1;
        response.reason = DropOrphan;
      end
    end else if (late_by_span) begin
      response.reason = DropLate;
    end else if (admissible && (!header_out_of_order || place_available)) begin
      header_open = 1'b1;
      out_of_order_open = header_out_of_order;
      response.disp = DispAccept;
      response.handle = pool_head_i;
      response.grant = grant;
      response.truncated = grant_truncated;
    end else begin
      out_of_order_full = header_out_of_order && !place_available;
      if (cfg_i.cls[cls].lossless) begin
        response.disp = DispRetry;
        response.wake_count = release_count_q[WakeDelay-1];
      end else begin
        header_drop_event = 1'b1;
        response.reason   = DropRefused;
      end
    end

    if (!header_valid) begin
      header_open = 1'b0;
      header_join = 1'b0;
      header_drop_event = 1'b0;
      header_orphan = 1'b0;
      out_of_order_open = 1'b0;
      out_of_order_full = 1'b0;
    end
  end

  // Decide the accept
  always_comb begin
    class_t    cls;
    event_id_t id;
    cls = accept_4_q.trig.cls;
    id = accept_4_q.trig.event_id;
    accept_open = 1'b0;
    accept_drop_event = 1'b0;
    accept_wait = 1'b0;
    accept_reject = 1'b0;
    if (accept_valid && trigger_mode) begin
      if (accept_found.hit_open || accept_found.hit_tomb ||
          (newest_accepted_i[cls].valid && !id_newer(
              id, newest_accepted_i[cls].id
          ))) begin
        accept_reject = 1'b1;
      end else if (admissible) begin
        accept_open = 1'b1;
      end else if (!cfg_i.cls[cls].lossless) begin
        accept_drop_event = 1'b1;
      end else begin
        accept_wait = 1'b1;
      end
    end
  end

  assign accept_processed = accept_valid && !accept_wait;

  // Table write of the opening lane
  assign event_open = trigger_mode ? accept_open : header_open;
  assign event_drop = trigger_mode ? accept_drop_event : header_drop_event;
  assign open_entry = trigger_mode ?
      '{
          event_id: accept_4_q.trig.event_id,
          cls: accept_4_q.trig.cls,
          handle: pool_head_i,
          bcid: accept_4_q.trig.bcid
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
  assign seen_valid_o = {accept_valid, header_valid};
  assign seen_id_o = {accept_4_q.trig.event_id, header_4_q.hdr.event_id};
  assign processed_valid_o = accept_processed && trigger_mode;
  assign processed_id_o = accept_4_q.trig.event_id;
  assign accepted_valid_o = accept_open;
  assign accepted_cls_o = accept_4_q.trig.cls;
  assign accepted_id_o = accept_4_q.trig.event_id;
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
      row_history_1_q <= '0;
      row_history_2_q <= '0;
    end else begin
      write_q <= table_write;
      row_write_q <= '{
          valid: table_write.valid && !table_write.location.in_cam,
          row: write_row,
          set: open_set
      };
      row_history_1_q <= row_write_q;
      row_history_2_q <= row_history_1_q;
    end
  end

  // Take a place at each out-of-order open and get it back when the scheduler frees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      places_free_q <= side_count_t'(NumSideEntries);
      places_held_q <= '0;
    end else begin
      logic [SideCountW+ClassW-1:0] freed_total;
      freed_total = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        freed_total = freed_total + (SideCountW + ClassW)'(out_of_order_freed_i[c]);
        places_held_q[c] <= places_held_q[c] - out_of_order_freed_i[c] +
            side_count_t'(out_of_order_open && open_cls == class_t'(c));
      end
      places_free_q <= places_free_q + side_count_t'(freed_total) -
          side_count_t'(out_of_order_open);
    end
  end

  // Counters for retry wake-ups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_total_q <= '0;
      release_count_q  <= '0;
    end else begin
      accepted_total_q <= accepted_total_q + wake_count_t'(accept_processed);
      release_count_q  <= {release_count_q[WakeDelay-2:0], release_count_i};
    end
  end

  assign accept_count_o = accepted_total_q;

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

      share_return_valid_q <= (header_open || header_join) && (class_return[header_cls] != '0);
      share_return_cls_q <= header_cls;
      share_return_cells_q <= class_return[header_cls];

      open_valid_q <= event_open;
      open_q <= '{
          handle: pool_head_i,
          event_id: open_entry.event_id,
          cls: open_cls,
          bcid: open_entry.bcid,
          hint: trigger_mode ? accept_4_q.trig.hint : '0,
          hint_valid: trigger_mode && accept_4_q.trig.hint_valid,
          out_of_order: out_of_order_open
      };

      info_write_valid_q <= event_open;
      info_write_handle_q <= pool_head_i;
      info_write_q <= '{
          event_id: open_entry.event_id,
          bcid: open_entry.bcid,
          location: table_write.location
      };

      orphan_err_valid_q <= header_orphan;
      orphan_err_q <= '{
          kind: ErrOrphan,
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
          cls: accept_4_q.trig.cls,
          port: '0,
          missing: '0,
          received: '0,
          event_id: accept_4_q.trig.event_id,
          bcid: accept_4_q.trig.bcid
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
      stat_q.header_cls <= header_cls;
      stat_q.accept_received <= accept_processed;
      stat_q.accept_rejected <= accept_reject;
      stat_q.accept_cls <= accept_4_q.trig.cls;
      accept_refused_q <= accept_drop_event;
      accept_refused_cls_q <= accept_4_q.trig.cls;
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
  `EVB_ASSERT(AcceptBufferBound, accept_count_q <= AcceptCountW'(AcceptSlots))
  `EVB_ASSERT(AcceptIssuedBound, accept_issued_q <= accept_count_q)
  `EVB_ASSERT(TrigHeld, trig_valid_i && !trig_ready_o |=> trig_valid_i && $stable(trig_i))
  `EVB_ASSERT(OpenHasHandle, event_open |-> pool_head_valid_i)
  `EVB_ASSERT(OneOpeningLane, !(header_open && accept_open))
  `EVB_ASSERT(DataModeAcceptsNeverWait, !trigger_mode |-> !accept_wait)
  `EVB_ASSERT(JoinHitsOpen, header_join |-> header_found.hit_open)
  `EVB_ASSERT(JoinTakesEventClass, header_join |-> header_cls == header_found.entry.cls)
  `EVB_ASSERT(OutOfOrderInDataMode, out_of_order_open |-> !trigger_mode && header_open)
  `EVB_ASSERT(PlacesBound, places_free_q <= side_count_t'(NumSideEntries))
  for (genvar c = 0; c < NumClasses; c++) begin : gen_place_checks
    `EVB_ASSERT(FreedHeld, out_of_order_freed_i[c] <= places_held_q[c])
  end
  always_comb begin
    logic [SideCountW+ClassW-1:0] places_total;
    places_total = (SideCountW + ClassW)'(places_free_q);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      places_total = places_total + (SideCountW + ClassW)'(places_held_q[c]);
    end
    places_conserved = places_total == (SideCountW + ClassW)'(NumSideEntries);
  end
  `EVB_ASSERT(PlacesConserved, places_conserved)
  `EVB_COVER(OutOfOrderOpen, out_of_order_open)
  `EVB_COVER(OutOfOrderFull, out_of_order_full)
  `EVB_COVER(AcceptWaits, accept_wait)
  `EVB_COVER(JoinWithOtherClassField, header_join && header_4_q.hdr.cls != header_found.entry.cls)
  `EVB_COVER(HeaderSeesWrite,
             header_valid && write_q.valid && write_q.entry.event_id == header_4_q.hdr.event_id)

endmodule
