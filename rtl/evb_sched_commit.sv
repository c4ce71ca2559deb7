// Scheduler close path

`include "evb_assert.svh"

module evb_sched_commit
  import evb_pkg::*;
#(
    parameter int unsigned FlagDelay = 11,
    localparam int unsigned QueueW = $clog2(NumDests * NumClasses)
) (
    input logic clk_i,
    input logic rst_ni,

    // Output order of each class
    input logic [NumClasses-1:0] id_ordered_i,

    // Closes from the commit
    input logic       [NumCommitSlots-1:0] closed_valid_i,
    input close_rec_t [NumCommitSlots-1:0] closed_i,

    // Classes with a prescale, whose closes take the queued path
    input logic [NumClasses-1:0] monitored_i,

    // Class and destination of the arriving and the registered closes
    input class_t [NumCommitSlots-1:0] arrive_cls_i,
    input dest_t  [NumCommitSlots-1:0] arrive_dest_i,
    input class_t [NumCommitSlots-1:0] close_cls_i,
    input dest_t  [NumCommitSlots-1:0] close_dest_i,

    // Destination state for the bypass
    input logic [NumDests-1:0] dest_idle_i,
    input logic [NumDests-1:0] dest_backlog_i,

    // Registered closes, to the records
    output logic       [NumCommitSlots-1:0] close_valid_o,
    output close_rec_t [NumCommitSlots-1:0] close_o,

    // Close offered straight to an idle destination
    output logic          bypass_o,
    output handle_t       bypass_handle_o,
    output dest_t         bypass_dest_o,
    output class_t        bypass_cls_o,
    output port_mask_t    bypass_received_o,
    output port_mask_t    bypass_expected_o,
    output event_status_t bypass_status_o,

    // Completion-ordered closes joining their queues
    output logic    [NumCommitSlots-1:0]             append_valid_o,
    output logic    [NumCommitSlots-1:0][QueueW-1:0] append_queue_o,
    output handle_t [NumCommitSlots-1:0]             append_handle_o,

    // Completion-ordered discards to release
    output logic    [NumCommitSlots-1:0] discard_valid_o,
    output handle_t [NumCommitSlots-1:0] discard_handle_o,

    // ID-ordered closes after the delay
    output logic    [NumCommitSlots-1:0] flag_valid_o,
    output handle_t [NumCommitSlots-1:0] flag_handle_o,
    output logic    [NumCommitSlots-1:0] flag_discard_o,

    // Status
    output logic [NumCommitSlots-1:0] action_valid_o,
    output logic                      flags_pending_o
);

  typedef logic [QueueW-1:0] queue_t;

  typedef struct packed {
    logic [NumCommitSlots-1:0]    valid;
    handle_t [NumCommitSlots-1:0] handle;
    logic [NumCommitSlots-1:0]    discard;
  } flag_stage_t;

  typedef struct packed {
    logic    valid;
    handle_t handle;
    logic    discard;
    logic    bypass;
  } close_stage_t;

  typedef struct packed {
    logic    valid;
    handle_t handle;
    logic    discard;
    logic    bypass;
    logic    id_ordered;
    queue_t  target;
  } action_stage_t;

  close_stage_t [NumCommitSlots-1:0] close_q;
  close_rec_t [NumCommitSlots-1:0] close_rec_q;
  action_stage_t [NumCommitSlots-1:0] action_q;
  flag_stage_t [FlagDelay-1:0] flag_delay_q;
  flag_stage_t flag_out;
  logic [NumCommitSlots-1:0] flag_valid;
  handle_t [NumCommitSlots-1:0] flag_handle;
  logic [NumCommitSlots-1:0] flag_discard;
  logic [NumCommitSlots-1:0] bypass_fit;
  logic [NumCommitSlots-1:0] bypass_take;
  logic appends_pending;

  // Register the closes, then look up their class and destination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q     <= '0;
      close_rec_q <= '0;
      action_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        close_q[s].valid <= closed_valid_i[s];
        if (closed_valid_i[s]) begin
          close_q[s].handle  <= closed_i[s].handle;
          close_q[s].discard <= closed_i[s].discard;
          close_q[s].bypass  <= bypass_take[s];
          close_rec_q[s]     <= closed_i[s];
        end
        action_q[s].valid <= close_q[s].valid;
        if (close_q[s].valid) begin
          action_q[s].handle <= close_q[s].handle;
          action_q[s].discard <= close_q[s].discard;
          action_q[s].bypass <= close_q[s].bypass;
          action_q[s].id_ordered <= id_ordered_i[close_cls_i[s]];
          action_q[s].target <= {close_dest_i[s], close_cls_i[s]};
        end
      end
    end
  end

  // Link completion-ordered closes and pass on the ID-ordered ones
  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      append_valid_o[s] = action_q[s].valid && !action_q[s].id_ordered && !action_q[s].discard &&
          !action_q[s].bypass;
      append_queue_o[s] = action_q[s].target;
      append_handle_o[s] = action_q[s].handle;
      discard_valid_o[s] = action_q[s].valid && !action_q[s].id_ordered && action_q[s].discard;
      discard_handle_o[s] = action_q[s].handle;
      flag_valid[s] = action_q[s].valid && action_q[s].id_ordered;
      flag_handle[s] = action_q[s].handle;
      flag_discard[s] = action_q[s].discard;
    end
  end

  // Hold the ID-ordered closes back, so that an older event that opens out of order shortly after
  // a close still reaches the set before the closed event can be offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_delay_q <= '0;
    end else begin
      flag_delay_q[0] <= '{valid: flag_valid, handle: flag_handle, discard: flag_discard};
      for (int unsigned k = 1; k < FlagDelay; k++) begin
        flag_delay_q[k] <= flag_delay_q[k-1];
      end
    end
  end

  assign flag_out = flag_delay_q[FlagDelay-1];

  always_comb begin
    flags_pending_o = 1'b0;
    for (int unsigned k = 0; k < FlagDelay; k++) begin
      if (flag_delay_q[k].valid != '0) begin
        flags_pending_o = 1'b1;
      end
    end
  end

  // Offer a completion-ordered close straight to an idle destination. The destination must be
  // free with no class holding a ready head or a completion-ordered backlog, and no earlier close
  // may still be on its way to a queue, so the bypass never overtakes an event it would follow.
  always_comb begin
    appends_pending = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if ((close_q[s].valid && !close_q[s].bypass) || (action_q[s].valid && !action_q[s].bypass))
      begin
        appends_pending = 1'b1;
      end
    end
  end

  // Keep every close of a monitored class off the bypass, so that its choice is settled before its
  // primary can be dispatched. The class flag is read in place of the choice because it is known
  // a level earlier. Such a close goes to its queue, so no later slot of the cycle may pass it.
  always_comb begin
    logic earlier_monitored;
    earlier_monitored = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      bypass_fit[s] = closed_valid_i[s] && !closed_i[s].discard &&
          !monitored_i[arrive_cls_i[s]] && !earlier_monitored &&
          !id_ordered_i[arrive_cls_i[s]] && dest_idle_i[arrive_dest_i[s]] &&
          !dest_backlog_i[arrive_dest_i[s]] && !appends_pending;
      earlier_monitored = earlier_monitored ||
          (closed_valid_i[s] && !closed_i[s].discard && monitored_i[arrive_cls_i[s]]);
    end
  end

  // Take the first slot that fits, since the record read has one port
  always_comb begin
    bypass_take = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (bypass_fit[s] && (bypass_take == '0)) begin
        bypass_take[s] = 1'b1;
      end
    end
  end

  always_comb begin
    bypass_o          = 1'b0;
    bypass_handle_o   = '0;
    bypass_dest_o     = '0;
    bypass_cls_o      = '0;
    bypass_received_o = '0;
    bypass_expected_o = '0;
    bypass_status_o   = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (bypass_take[s]) begin
        bypass_o          = 1'b1;
        bypass_handle_o   = closed_i[s].handle;
        bypass_dest_o     = arrive_dest_i[s];
        bypass_cls_o      = arrive_cls_i[s];
        bypass_received_o = closed_i[s].received;
        bypass_expected_o = closed_i[s].expected;
        bypass_status_o   = closed_i[s].status;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      close_valid_o[s]  = close_q[s].valid;
      action_valid_o[s] = action_q[s].valid;
    end
  end

  assign close_o        = close_rec_q;
  assign flag_valid_o   = flag_out.valid;
  assign flag_handle_o  = flag_out.handle;
  assign flag_discard_o = flag_out.discard;

  // The reason of a close is for the error records only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{closed_i[0].reason, closed_i[NumCommitSlots-1].reason};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the bypass and the stages
  `EVB_ASSERT(OneBypassPerCycle, $onehot0(bypass_take))
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_bypass_checks
    `EVB_ASSERT(MonitoredNeverBypassed, bypass_take[s] |-> !monitored_i[arrive_cls_i[s]])
  end
  `EVB_ASSERT(BypassAloneInFlight, bypass_o |-> !appends_pending)
  `EVB_ASSERT(BypassToIdleDest,
              bypass_o |-> dest_idle_i[bypass_dest_o] && !dest_backlog_i[bypass_dest_o])
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_slot_checks
    `EVB_ASSERT(StageKeepsHandle, close_q[s].valid |-> close_q[s].handle == close_rec_q[s].handle)
    `EVB_ASSERT(
        BypassNeverQueued,
        action_q[s].valid && action_q[s].bypass |-> !action_q[s].discard && !action_q[s].id_ordered)
  end
  `EVB_ASSERT_INIT(FlagDelayPositive, FlagDelay >= 1)

endmodule
