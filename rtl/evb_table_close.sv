// Event table close of committed handles

`include "evb_assert.svh"

module evb_table_close
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The unit reads only a few fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event facts written at open
    input logic        info_write_valid_i,
    input handle_t     info_write_handle_i,
    input event_info_t info_write_i,

    // Commits from the close commit
    input logic    [NumCommitSlots-1:0] commit_valid_i,
    input commit_t [NumCommitSlots-1:0] commit_i,

    // Settle step on the handle state
    output logic          [NumCommitSlots-1:0] settle_valid_o,
    output handle_t       [NumCommitSlots-1:0] settle_handle_o,
    input  port_mask_t    [NumCommitSlots-1:0] settle_seen_i,
    input  port_mask_t    [NumCommitSlots-1:0] settle_done_i,
    input  class_t        [NumCommitSlots-1:0] settle_cls_i,
    input  event_status_t [NumCommitSlots-1:0] settle_status_i,
    input  logic          [NumCommitSlots-1:0] settle_all_done_i,
    output logic          [NumCommitSlots-1:0] discard_valid_o,

    // Results of the close
    output logic        [NumCommitSlots-1:0] closed_valid_o,
    output close_rec_t  [NumCommitSlots-1:0] closed_o,
    output logic        [NumCommitSlots-1:0] unseen_return_valid_o,
    output class_t      [NumCommitSlots-1:0] unseen_return_cls_o,
    output cell_count_t [NumCommitSlots-1:0] unseen_return_cells_o,
    output logic        [NumCommitSlots-1:0] retire_valid_o,
    output retire_t     [NumCommitSlots-1:0] retire_o,
    output logic        [NumCommitSlots-1:0] watermark_valid_o,
    output class_t      [NumCommitSlots-1:0] watermark_cls_o,
    output event_id_t   [NumCommitSlots-1:0] watermark_id_o,
    output logic        [NumCommitSlots-1:0] err_valid_o,
    output error_rec_t  [NumCommitSlots-1:0] err_o,
    output logic        [NumCommitSlots-1:0] timed_out_o,
    output class_t      [NumCommitSlots-1:0] timed_out_cls_o
);

  typedef struct packed {
    logic    valid;
    handle_t handle;
    logic    timed_out;
  } settle_stage_t;

  typedef struct packed {
    logic                  valid;
    close_rec_t            rec;
    class_t                cls;
    logic [PortCountW-1:0] unseen_count;
  } result_stage_t;

  typedef struct packed {
    logic        valid;
    class_t      cls;
    cell_count_t cells;
  } share_stage_t;

  settle_stage_t [NumCommitSlots-1:0] settle_q;
  result_stage_t [NumCommitSlots-1:0] result_d;
  result_stage_t [NumCommitSlots-1:0] result_q;
  share_stage_t  [NumCommitSlots-1:0] share_q;
  event_info_t   [NumCommitSlots-1:0] info;

  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_slot
    // One copy of the event facts per commit slot
    evb_ram_1r1w #(
        .Depth(NumHandles),
        .Width(EventInfoW)
    ) u_info (
        .clk_i  (clk_i),
        .we_i   (info_write_valid_i),
        .waddr_i(info_write_handle_i),
        .wdata_i(info_write_i),
        .re_i   (commit_valid_i[slot]),
        .raddr_i(commit_i[slot].handle),
        .rdata_o(info[slot])
    );

    // Take the received mask the cycle after the commit
    always_comb begin
      class_t                      cls;
      port_mask_t                  expected;
      port_mask_t                  unseen;
      logic                        timed_out;
      logic                        discard;
      logic       [PortCountW-1:0] unseen_count;
      cls = settle_cls_i[slot];
      expected = cfg_i.cls[cls].expected_enabled;
      unseen = expected & ~settle_seen_i[slot];

      // Turn an expiry into a completion when the last expected port closed in
      // the commit cycle, because a timed-out event must miss a port. The
      // handle state compares the done flags, so only one bit is read here.
      timed_out = settle_q[slot].timed_out && !settle_all_done_i[slot];
      discard = timed_out && !cfg_i.cls[cls].forward_partial;
      unseen_count = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        unseen_count = unseen_count + PortCountW'(unseen[p]);
      end
      result_d[slot].valid = settle_q[slot].valid;
      result_d[slot].cls = cls;
      result_d[slot].unseen_count = unseen_count;
      result_d[slot].rec = '{
          handle: settle_q[slot].handle,
          reason: timed_out ? CloseTimedOut : CloseCompleted,
          discard: discard,
          received: settle_done_i[slot],
          expected: expected,
          status: '{
              partial: timed_out,
              truncated: settle_status_i[slot].truncated,
              bcid_mismatch: settle_status_i[slot].bcid_mismatch,
              fragment_error: settle_status_i[slot].fragment_error,
              data_error: 1'b0
          }
      };
    end

    assign settle_valid_o[slot]  = settle_q[slot].valid;
    assign settle_handle_o[slot] = settle_q[slot].handle;
    assign discard_valid_o[slot] = settle_q[slot].valid && result_d[slot].rec.discard;

    // Size the share return a cycle after the close, since the returned
    // cells are only counted and nothing waits on them
    cell_count_t share_cells;

    assign share_cells = cell_count_t'(result_q[slot].unseen_count *
                                       cfg_i.cls[result_q[slot].cls].frag_max_cells);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_q[slot] <= '0;
        result_q[slot] <= '0;
        share_q[slot]  <= '0;
      end else begin
        settle_q[slot] <= '{
            valid: commit_valid_i[slot],
            handle: commit_i[slot].handle,
            timed_out: commit_i[slot].timed_out
        };
        result_q[slot] <= result_d[slot];
        share_q[slot].valid <= result_q[slot].valid && (result_q[slot].unseen_count != '0);
        share_q[slot].cls <= result_q[slot].cls;
        share_q[slot].cells <= share_cells;
      end
    end

    // Close record, share return, retire and watermark
    assign closed_valid_o[slot] = result_q[slot].valid;
    assign closed_o[slot] = result_q[slot].rec;
    assign unseen_return_valid_o[slot] = share_q[slot].valid && (share_q[slot].cells != '0);
    assign unseen_return_cls_o[slot] = share_q[slot].cls;
    assign unseen_return_cells_o[slot] = share_q[slot].cells;
    assign retire_valid_o[slot] = result_q[slot].valid;
    assign retire_o[slot] = '{
            location: info[slot].location,
            reason: result_q[slot].rec.reason,
            quarter: id_quarter(info[slot].event_id)
        };
    assign watermark_valid_o[slot] = result_q[slot].valid;
    assign watermark_cls_o[slot] = result_q[slot].cls;
    assign watermark_id_o[slot] = info[slot].event_id;
    assign timed_out_o[slot] = result_q[slot].valid && result_q[slot].rec.reason == CloseTimedOut;
    assign timed_out_cls_o[slot] = result_q[slot].cls;

    // One error record per event, timeout first
    always_comb begin
      err_valid_o[slot] = result_q[slot].valid &&
          (result_q[slot].rec.reason == CloseTimedOut || result_q[slot].rec.status.truncated);
      err_o[slot] = '{
          kind: ErrTruncated,
          cls: result_q[slot].cls,
          port: '0,
          missing: '0,
          received: result_q[slot].rec.received,
          event_id: info[slot].event_id,
          bcid: info[slot].bcid
      };
      if (result_q[slot].rec.reason == CloseTimedOut) begin
        err_o[slot].kind = result_q[slot].rec.discard ? ErrTimeoutDiscarded : ErrTimeoutForwarded;
        err_o[slot].missing = result_q[slot].rec.expected & ~result_q[slot].rec.received;
      end
    end
  end

  // The settle compare agrees with the received mask
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_settle_checks
    `EVB_ASSERT(AllDoneMatchesMask,
                settle_valid_o[slot]
                |-> settle_all_done_i[slot] ==
                    ((settle_done_i[slot] & cfg_i.cls[settle_cls_i[slot]].expected_enabled) ==
                     cfg_i.cls[settle_cls_i[slot]].expected_enabled))
  end

  // The received mask never holds a port outside the expected ones
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_checks
    `EVB_ASSERT(ReceivedExpected,
                closed_valid_o[slot] |-> (closed_o[slot].received & ~closed_o[slot].expected) == '0)
    `EVB_ASSERT(FragmentErrorReceived,
                closed_valid_o[slot] && closed_o[slot].status.fragment_error
                |-> closed_o[slot].received != '0)
    `EVB_ASSERT(TimeoutMissesPort,
                closed_valid_o[slot] && closed_o[slot].reason == CloseTimedOut
                |-> (closed_o[slot].received & closed_o[slot].expected) != closed_o[slot].expected)
  end

endmodule
