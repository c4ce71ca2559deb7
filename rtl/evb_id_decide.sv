// Event table header and accept decisions

`include "evb_assert.svh"

module evb_id_decide
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The unit reads only a few fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Header in the decide stage
    input logic     header_valid_i,
    input hdr_req_t header_i,
    // The header uses the entry, the hit bits and the tomb reason, not the location
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t  header_found_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accept in the decide stage
    input logic      accept_valid_i,
    input class_t    accept_cls_i,
    input event_id_t accept_id_i,
    // The accept uses only the hit bits
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t   accept_found_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Watermarks
    input id_reg_t [NumClasses-1:0] watermark_i,
    input id_reg_t [NumClasses-1:0] newest_open_i,
    input id_reg_t [NumClasses-1:0] newest_accepted_i,
    input id_reg_t                  newest_processed_i,

    // Handle flags of a hit
    input logic       query_closed_i,
    input port_mask_t query_seen_i,

    // Space for an open
    input logic    admissible_i,
    input logic    [NumClasses-1:0] admit_wait_i,
    input logic    place_available_i,
    input handle_t pool_head_i,

    // Header ID window
    input logic agree_wait_i,
    input logic out_of_window_i,

    // Wake-up counts for a retry
    input wake_count_t wake_count_i,
    input wake_count_t wait_wake_count_i,
    input wake_count_t release_count_i,

    // Header result
    output hdr_rsp_t    response_o,
    output class_t      header_cls_o,
    output logic        grant_truncated_o,
    output frag_cells_t share_return_cells_o,
    output logic        header_open_o,
    output logic        header_join_o,
    output logic        header_drop_event_o,
    output logic        header_orphan_o,
    output logic        header_out_of_window_o,
    output logic        header_expected_o,
    output logic        out_of_order_open_o,
    output logic        out_of_order_full_o,
    output logic        header_at_admission_o,
    output logic        header_granted_o,

    // Accept result
    output logic accept_open_o,
    output logic accept_drop_event_o,
    output logic accept_wait_o,
    output logic accept_reject_o,
    output logic accept_at_admission_o
);

  logic trigger_mode;
  hdr_rsp_t response;
  class_t header_cls;
  logic grant_truncated;
  logic header_open;
  logic header_join;
  logic header_drop_event;
  logic header_orphan;
  logic header_out_of_window;
  logic out_of_order_open;
  logic out_of_order_full;
  logic accept_open;
  logic accept_drop_event;
  logic accept_wait;
  logic accept_reject;
  logic header_out_of_order;
  logic header_at_admission;
  logic admission_reached;
  logic header_granted;
  logic accept_at_admission;
  frag_cells_t [NumClasses-1:0] class_grant;
  frag_cells_t [NumClasses-1:0] class_return;
  logic [NumClasses-1:0] class_truncated;
  logic [NumClasses-1:0] class_port_enabled;
  frag_cells_t grant;

  assign trigger_mode = cfg_i.mode == ModeTrigger;

  // Take the class of the event on a hit, open or tombstone, else the class field
  assign header_cls = (header_found_i.hit_open || header_found_i.hit_tomb) ?
      header_found_i.entry.cls : header_i.cls;

  // Work out the grant and the port check for every class
  always_comb begin
    logic [LenW-1:0] cells_needed;
    cells_needed = (header_i.length + LenW'(CellWords - 1)) >> $clog2(CellWords);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_truncated[c] = cells_needed > LenW'(cfg_i.cls[c].frag_max_cells);
      class_grant[c] = class_truncated[c] ? cfg_i.cls[c].frag_max_cells :
          frag_cells_t'(cells_needed);
      class_return[c] = cfg_i.cls[c].frag_max_cells - class_grant[c];
      class_port_enabled[c] = cfg_i.cls[c].expected_enabled[header_i.port];
    end
  end

  // Select the grant late, because the class of a hit comes through the refresh
  assign grant = class_grant[header_cls];
  assign grant_truncated = class_truncated[header_cls];
  assign share_return_cells_o = class_return[header_cls];

  // Decide the header
  always_comb begin
    class_t    cls;
    event_id_t id;
    event_id_t ahead;
    event_id_t behind;
    logic      late_by_watermark;
    logic      late_by_span;
    logic      accept_pending;
    cls = header_i.cls;
    id = header_i.event_id;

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
        !header_i.wait_expired;
    header_granted = admissible_i && (!header_out_of_order || place_available_i);

    header_open = 1'b0;
    header_join = 1'b0;
    header_drop_event = 1'b0;
    header_orphan = 1'b0;
    header_out_of_window = 1'b0;
    admission_reached = 1'b0;
    out_of_order_open = 1'b0;
    out_of_order_full = 1'b0;
    response = '{
        port: header_i.port,
        disp: DispDrop,
        reason: DropNone,
        handle: header_found_i.entry.handle,
        cls: header_cls,
        grant: '0,
        truncated: 1'b0,
        bcid_mismatch: 1'b0,
        wake_on_accept: 1'b0,
        wake_count: '0
    };

    if (!class_port_enabled[header_cls]) begin
      response.reason = DropDisabled;
    end else if (header_found_i.hit_open) begin
      if (query_closed_i) begin
        response.reason = DropLate;
      end else if (query_seen_i[header_i.port]) begin
        response.reason = DropDuplicate;
      end else begin
        header_join = 1'b1;
        response.disp = DispAccept;
        response.grant = grant;
        response.truncated = grant_truncated;
        response.bcid_mismatch = header_i.bcid != header_found_i.entry.bcid;
      end
    end else if (header_found_i.hit_tomb) begin
      response.reason = (header_found_i.tomb_reason == CloseDropped) ? DropRefused : DropLate;
    end else if (!trigger_mode && agree_wait_i) begin
      response.disp = DispRetry;
      response.wake_on_accept = 1'b1;
      response.wake_count = wait_wake_count_i;
    end else if (!trigger_mode && out_of_window_i) begin
      header_out_of_window = 1'b1;
      response.reason = DropOutOfWindow;
    end else if (late_by_watermark) begin
      response.reason = DropLate;
    end else if (trigger_mode) begin
      if (accept_pending) begin
        response.disp = DispRetry;
        response.wake_on_accept = 1'b1;
        response.wake_count = wake_count_i;
      end else begin
        header_orphan   = 1'b1;
        response.reason = DropOrphan;
      end
    end else if (late_by_span) begin
      response.reason = DropLate;
    end else if (header_granted) begin
      admission_reached = 1'b1;
      header_open = 1'b1;
      out_of_order_open = header_out_of_order;
      response.disp = DispAccept;
      response.handle = pool_head_i;
      response.grant = grant;
      response.truncated = grant_truncated;
    end else begin
      admission_reached = 1'b1;
      out_of_order_full = header_out_of_order && !place_available_i;
      if (cfg_i.cls[cls].lossless || admit_wait_i[cls]) begin
        response.disp = DispRetry;
        response.wake_count = release_count_i;
      end else begin
        header_drop_event = 1'b1;
        response.reason   = DropRefused;
      end
    end

    if (!header_valid_i) begin
      header_open = 1'b0;
      header_join = 1'b0;
      header_drop_event = 1'b0;
      header_orphan = 1'b0;
      header_out_of_window = 1'b0;
      admission_reached = 1'b0;
      out_of_order_open = 1'b0;
      out_of_order_full = 1'b0;
    end

    // Reach the admission check, with the mode tested once
    // No header opens in trigger-driven mode, so the window verdicts need no mode term here and
    // the mode bit stays off the way write enable.
    header_at_admission = header_valid_i && class_port_enabled[header_cls] &&
        !header_found_i.hit_open && !header_found_i.hit_tomb && !agree_wait_i &&
        !out_of_window_i && !late_by_watermark && !trigger_mode && !late_by_span;
  end

  // Decide the accept
  always_comb begin
    class_t    cls;
    event_id_t id;
    cls = accept_cls_i;
    id = accept_id_i;
    accept_open = 1'b0;
    accept_drop_event = 1'b0;
    accept_wait = 1'b0;
    accept_reject = 1'b0;
    accept_at_admission = 1'b0;
    if (accept_valid_i && trigger_mode) begin
      if (accept_found_i.hit_open || accept_found_i.hit_tomb ||
          (newest_accepted_i[cls].valid && !id_newer(
              id, newest_accepted_i[cls].id
          ))) begin
        accept_reject = 1'b1;
      end else begin
        accept_at_admission = 1'b1;
        if (admissible_i) begin
          accept_open = 1'b1;
        end else if (!cfg_i.cls[cls].lossless && !admit_wait_i[cls]) begin
          accept_drop_event = 1'b1;
        end else begin
          accept_wait = 1'b1;
        end
      end
    end
  end

  // Results
  assign response_o = response;
  assign header_cls_o = header_cls;
  assign grant_truncated_o = grant_truncated;
  assign header_open_o = header_open;
  assign header_join_o = header_join;
  assign header_drop_event_o = header_drop_event;
  assign header_orphan_o = header_orphan;
  assign header_out_of_window_o = header_out_of_window;
  assign header_expected_o = class_port_enabled[header_cls];
  assign out_of_order_open_o = out_of_order_open;
  assign out_of_order_full_o = out_of_order_full;
  assign header_at_admission_o = header_at_admission;
  assign header_granted_o = header_granted;
  assign accept_open_o = accept_open;
  assign accept_drop_event_o = accept_drop_event;
  assign accept_wait_o = accept_wait;
  assign accept_reject_o = accept_reject;
  assign accept_at_admission_o = accept_at_admission;

  `EVB_ASSERT(OneOpeningLane, !(header_open && accept_open))
  `EVB_ASSERT(DataModeAcceptsNeverWait, !trigger_mode |-> !accept_wait)
  `EVB_ASSERT(JoinHitsOpen, header_join |-> header_found_i.hit_open)
  `EVB_ASSERT(JoinTakesEventClass, header_join |-> header_cls == header_found_i.entry.cls)
  `EVB_ASSERT(OutOfOrderInDataMode, out_of_order_open |-> !trigger_mode && header_open)
  `EVB_ASSERT(HeaderAdmissionFlat, header_at_admission == admission_reached)
  `EVB_ASSERT(HeaderOpensAtAdmission, header_open || header_drop_event |-> header_at_admission)
  `EVB_ASSERT(AcceptOpensAtAdmission, accept_open || accept_drop_event |-> accept_at_admission)
  `EVB_ASSERT(HeaderNotRefusedWhileWaiting, header_drop_event |-> !admit_wait_i[header_i.cls])
  `EVB_ASSERT(AcceptNotRefusedWhileWaiting, accept_drop_event |-> !admit_wait_i[accept_cls_i])
  `EVB_ASSERT(OutOfWindowInDataMode, header_out_of_window |-> !trigger_mode && !header_orphan)
  `EVB_COVER(OutOfOrderOpen, out_of_order_open)
  `EVB_COVER(OutOfOrderFull, out_of_order_full)
  `EVB_COVER(AcceptWaits, accept_wait)
  `EVB_COVER(LossyHeaderWaits,
             header_at_admission && response.disp == DispRetry && !cfg_i.cls[header_i.cls].lossless)
  `EVB_COVER(LossyAcceptWaits, accept_wait && !cfg_i.cls[accept_cls_i].lossless)
  `EVB_COVER(OutOfWindowDrop, header_out_of_window)
  `EVB_COVER(
      AgreementWait,
      header_valid_i && response.disp == DispRetry && response.wake_on_accept && !trigger_mode)
  `EVB_COVER(JoinWithOtherClassField, header_join && header_i.cls != header_found_i.entry.cls)

endmodule
