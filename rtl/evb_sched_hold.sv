// Scheduler holds of copied and frozen events

`include "evb_assert.svh"

module evb_sched_hold
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The holds read the maximum event size of each class
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Copies made and chosen events sent to the monitoring destination itself
    input logic    [NumCommitSlots-1:0] copy_valid_i,
    input handle_t [NumCommitSlots-1:0] copy_handle_i,
    input class_t  [NumCommitSlots-1:0] copy_cls_i,
    input logic    [NumCommitSlots-1:0] monitored_valid_i,
    input handle_t [NumCommitSlots-1:0] monitored_handle_i,

    // Dispatch one cycle after the take, and the header bits of a primary
    input  logic    wait_valid_i,
    input  handle_t wait_handle_i,
    input  logic    wait_copy_i,
    output logic    keep_o,
    output logic    monitored_o,

    // Received mask of each primary, as its record is read
    input logic       record_valid_i,
    input handle_t    record_handle_i,
    input port_mask_t record_received_i,

    // Freeze of the spy, its release and the frozen flag
    input  logic    freeze_valid_i,
    input  handle_t freeze_handle_i,
    input  class_t  freeze_cls_i,
    input  logic    unfreeze_i,
    output logic    frozen_o,

    // Events the destinations are done with
    input  logic         [NumDests-1:0] done_valid_i,
    input  egress_done_t [NumDests-1:0] done_i,
    output logic         [NumDests-1:0] done_release_o,

    // Kept handles released after their release walk
    output logic    walk_release_valid_o,
    output handle_t walk_release_handle_o,

    // Release walks of kept events
    output logic       release_walk_valid_o,
    output walk_job_t  release_walk_o,
    input  logic       release_walk_ready_i,
    input  logic       walk_done_valid_i,
    input  walk_done_t walk_done_i,

    // Charges returned to admission, with the cells a walk could not reach
    output logic        mon_return_valid_o,
    output cell_count_t mon_return_cells_o,
    output logic        spy_return_valid_o,
    output cell_count_t spy_return_cells_o,
    output cell_count_t leak_cells_o,

    // Status
    output logic busy_o
);

  localparam int unsigned GroupSize = (NumHandles < 32) ? NumHandles : 32;
  localparam int unsigned NumGroups = NumHandles / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);

  typedef struct packed {
    logic    valid;
    handle_t handle;
    class_t  cls;
  } walk_stage_t;

  // Per-handle state. A kept primary holds the copy's charge, the spy's or both until its walk.
  logic [NumHandles-1:0] holder_q;
  logic [NumHandles-1:0] mon_kept_q;
  logic [NumHandles-1:0] spy_kept_q;
  logic [NumHandles-1:0] kept;
  logic [NumHandles-1:0] primary_done_q;
  logic [NumHandles-1:0] walk_owed_q;
  logic [NumHandles-1:0] walk_wait_q;
  logic [NumHandles-1:0] monitored_q;
  class_t [NumHandles-1:0] cls_q;

  // Copy dones, taken a cycle late to line up with the keep decision
  logic copy_done_valid;
  handle_t copy_done_handle;
  cell_count_t copy_done_cells;
  logic copy_done_valid_q;
  handle_t copy_done_handle_q;
  cell_count_t copy_done_cells_q;
  logic copy_kept;
  logic copy_primary_now;
  logic copy_primary_same;
  logic whole_return;
  cell_count_t whole_cells;

  // Frozen event
  logic frozen_q;
  handle_t frozen_handle_q;
  logic unfreeze;
  logic unfreeze_primary_now;
  logic unfreeze_copy_now;
  logic unfreeze_last;
  logic copy_frozen_after;

  // Primary dones
  logic [NumDests-1:0] primary_done;
  logic [NumDests-1:0] primary_kept;
  logic [NumDests-1:0] primary_last;

  // Release walks
  logic [NumGroups-1:0] group_request;
  logic [NumGroups-1:0] group_grant_unused;
  logic group_valid;
  logic [GroupW-1:0] group_index;
  logic [GroupSize-1:0] group_bits;
  logic [MemberW-1:0] member_index;
  handle_t walk_pick;
  logic walk_take;
  logic walk_pick_valid_q;
  handle_t walk_pick_q;
  logic walk_issue;
  logic walk_busy;
  walk_stage_t walk_stage1_q;
  walk_stage_t walk_stage2_q;
  port_mask_t walk_ports;
  logic walk_out_valid_q;
  walk_job_t walk_out_q;
  cell_count_t walk_cells;
  cell_count_t both_cells;

  // Walk dones of outstanding walks, and the charges each returns
  logic walk_done_valid;
  logic walk_mon;
  logic walk_spy;

  // Returns
  logic return_valid_q;
  cell_count_t return_cells_q;
  logic spy_return_valid_q;
  cell_count_t spy_return_cells_q;
  cell_count_t leak_cells_q;

  // Decide the keep bit and the monitored bit as the primary is dispatched. A copy done in the
  // same cycle as the take is still pending here, so it counts as finishing after it.
  assign keep_o      = wait_valid_i && !wait_copy_i && holder_q[wait_handle_i];
  assign monitored_o = wait_valid_i && !wait_copy_i && monitored_q[wait_handle_i];

  // Pick the copy done of the cycle, which only the monitoring destination sends. Its charge is
  // looked up from the class the done carries, which keeps the per-handle class read off the
  // return path.
  always_comb begin
    copy_done_valid  = 1'b0;
    copy_done_handle = '0;
    copy_done_cells  = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && done_i[d].copy) begin
        copy_done_valid  = 1'b1;
        copy_done_handle = done_i[d].handle;
        copy_done_cells  = cfg_i.cls[done_i[d].cls].max_event_cells;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_done_valid_q  <= 1'b0;
      copy_done_handle_q <= '0;
      copy_done_cells_q  <= '0;
    end else begin
      copy_done_valid_q <= copy_done_valid;
      if (copy_done_valid) begin
        copy_done_handle_q <= copy_done_handle;
        copy_done_cells_q  <= copy_done_cells;
      end
    end
  end

  // Judge the copy done against the primary's dispatch and done
  always_comb begin
    copy_primary_now = 1'b0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && !done_i[d].copy && (done_i[d].handle == copy_done_handle_q)) begin
        copy_primary_now = 1'b1;
      end
    end
  end

  // Note a copy and its primary finishing in one cycle, for coverage
  always_comb begin
    copy_primary_same = 1'b0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (copy_done_valid && primary_done[d] && (done_i[d].handle == copy_done_handle)) begin
        copy_primary_same = 1'b1;
      end
    end
  end

  assign copy_kept = mon_kept_q[copy_done_handle_q] ||
      (keep_o && (wait_handle_i == copy_done_handle_q));
  assign whole_return = copy_done_valid_q && !copy_kept;
  assign whole_cells = copy_done_cells_q;
  assign kept = mon_kept_q | spy_kept_q;

  // Release the frozen event. A release that meets a freeze finds nothing frozen and is ignored.
  assign unfreeze = unfreeze_i && frozen_q;

  always_comb begin
    unfreeze_primary_now = 1'b0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && !done_i[d].copy && (done_i[d].handle == frozen_handle_q)) begin
        unfreeze_primary_now = 1'b1;
      end
    end
  end

  assign unfreeze_copy_now = copy_done_valid_q && (copy_done_handle_q == frozen_handle_q);
  assign unfreeze_last = unfreeze &&
      (primary_done_q[frozen_handle_q] || unfreeze_primary_now) &&
      (!holder_q[frozen_handle_q] || unfreeze_copy_now);
  assign copy_frozen_after = frozen_q && !unfreeze_i && (frozen_handle_q == copy_done_handle_q);

  // Release a primary done without keep as before, and hold a kept one for its walk. The walk
  // is owed once the primary, a copy still pending at the take and the spy are all done with it.
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      primary_done[d] = done_valid_i[d] && !done_i[d].copy;
      primary_kept[d] = kept[done_i[d].handle];
      primary_last[d] = (!holder_q[done_i[d].handle] ||
          (copy_done_valid_q && (copy_done_handle_q == done_i[d].handle))) &&
          !(frozen_q && !unfreeze_i && (frozen_handle_q == done_i[d].handle));
      done_release_o[d] = primary_done[d] && !primary_kept[d];
    end
  end

  // Update the per-handle state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q        <= '0;
      mon_kept_q      <= '0;
      spy_kept_q      <= '0;
      primary_done_q  <= '0;
      walk_owed_q     <= '0;
      walk_wait_q     <= '0;
      monitored_q     <= '0;
      cls_q           <= '0;
      frozen_q        <= 1'b0;
      frozen_handle_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (copy_valid_i[s]) begin
          holder_q[copy_handle_i[s]] <= 1'b1;
          cls_q[copy_handle_i[s]]    <= copy_cls_i[s];
        end
        if (monitored_valid_i[s]) begin
          monitored_q[monitored_handle_i[s]] <= 1'b1;
        end
      end

      if (wait_valid_i && !wait_copy_i) begin
        monitored_q[wait_handle_i] <= 1'b0;
      end
      if (keep_o) begin
        mon_kept_q[wait_handle_i] <= 1'b1;
      end

      // Take the frozen handle and owe it the spy's charge
      if (unfreeze) begin
        frozen_q <= 1'b0;
      end
      if (freeze_valid_i) begin
        frozen_q                    <= 1'b1;
        frozen_handle_q             <= freeze_handle_i;
        spy_kept_q[freeze_handle_i] <= 1'b1;
        cls_q[freeze_handle_i]      <= freeze_cls_i;
      end

      if (copy_done_valid_q) begin
        holder_q[copy_done_handle_q] <= 1'b0;
        if (copy_kept && (primary_done_q[copy_done_handle_q] || copy_primary_now) &&
            !copy_frozen_after) begin
          primary_done_q[copy_done_handle_q] <= 1'b0;
          walk_owed_q[copy_done_handle_q]    <= 1'b1;
        end
      end

      if (unfreeze_last) begin
        primary_done_q[frozen_handle_q] <= 1'b0;
        walk_owed_q[frozen_handle_q]    <= 1'b1;
      end

      for (int unsigned d = 0; d < NumDests; d++) begin
        if (primary_done[d] && primary_kept[d]) begin
          if (primary_last[d]) begin
            walk_owed_q[done_i[d].handle] <= 1'b1;
          end else begin
            primary_done_q[done_i[d].handle] <= 1'b1;
          end
        end
      end

      if (walk_issue) begin
        walk_owed_q[walk_pick_q] <= 1'b0;
        walk_wait_q[walk_pick_q] <= 1'b1;
      end
      if (walk_done_valid) begin
        walk_wait_q[walk_done_i.handle] <= 1'b0;
        mon_kept_q[walk_done_i.handle]  <= 1'b0;
        spy_kept_q[walk_done_i.handle]  <= 1'b0;
      end
    end
  end

  // Keep the received mask of each primary for a walk
  evb_ram_1r1w #(
      .Depth(NumHandles),
      .Width(NumPorts)
  ) u_received_ram (
      .clk_i  (clk_i),
      .re_i   (walk_issue),
      .raddr_i(walk_pick_q),
      .rdata_o(walk_ports),
      .we_i   (record_valid_i),
      .waddr_i(record_handle_i),
      .wdata_i(record_received_i)
  );

  // Pick one owed walk at a time, a group at a time in turn
  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_request[g] = walk_owed_q[g*GroupSize+:GroupSize] != '0;
    end
  end

  evb_rr_arb #(
      .Num(NumGroups)
  ) u_walk_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_request),
      .advance_i  (walk_take),
      .gnt_o      (group_grant_unused),
      .gnt_valid_o(group_valid),
      .gnt_index_o(group_index)
  );

  assign group_bits = walk_owed_q[(NumGroups>1?int'(group_index) : 0)*GroupSize+:GroupSize];

  always_comb begin
    member_index = '0;
    for (int m = GroupSize - 1; m >= 0; m--) begin
      if (group_bits[m]) begin
        member_index = MemberW'(m);
      end
    end
  end

  assign walk_pick = (NumGroups > 1) ? handle_t'({group_index, member_index}) :
      handle_t'(member_index);

  // Register the pick and issue it in the next cycle, which keeps the search of the owed flags
  // apart from the class read. Walks are one per copy and far apart, so one job at a time from
  // the pick to the walker is enough.
  assign walk_busy = walk_pick_valid_q || walk_stage1_q.valid || walk_stage2_q.valid ||
      walk_out_valid_q;
  assign walk_take = group_valid && !walk_busy;
  assign walk_issue = walk_pick_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pick_valid_q <= 1'b0;
      walk_pick_q       <= '0;
    end else begin
      walk_pick_valid_q <= walk_take;
      if (walk_take) begin
        walk_pick_q <= walk_pick;
      end
    end
  end

  // Read the mask, then hold the job until the walker takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_stage1_q    <= '0;
      walk_stage2_q    <= '0;
      walk_out_valid_q <= 1'b0;
      walk_out_q       <= '0;
    end else begin
      walk_stage1_q.valid <= walk_issue;
      if (walk_issue) begin
        walk_stage1_q.handle <= walk_pick_q;
        walk_stage1_q.cls    <= cls_q[walk_pick_q];
      end
      walk_stage2_q <= walk_stage1_q;
      if (walk_out_valid_q && release_walk_ready_i) begin
        walk_out_valid_q <= 1'b0;
      end
      if (walk_stage2_q.valid) begin
        walk_out_valid_q <= 1'b1;
        walk_out_q <= '{
            handle: walk_stage2_q.handle,
            ports: walk_ports,
            cls: walk_stage2_q.cls,
            held: 1'b1
        };
      end
    end
  end

  assign release_walk_valid_o = walk_out_valid_q;
  assign release_walk_o = walk_out_q;

  // Release the handle and return the charges it holds whole, reporting the cells the walk could
  // not reach once. A walk done of a handle with no walk outstanding is dropped, so it can never
  // release a live handle.
  assign walk_cells = cfg_i.cls[cls_q[walk_done_i.handle]].max_event_cells;
  assign walk_done_valid = walk_done_valid_i && walk_wait_q[walk_done_i.handle];
  assign walk_mon = walk_done_valid && mon_kept_q[walk_done_i.handle];
  assign walk_spy = walk_done_valid && spy_kept_q[walk_done_i.handle];
  assign walk_release_valid_o = walk_done_valid;
  assign walk_release_handle_o = walk_done_i.handle;

  // Add up the monitor's returns that meet, so that the port carries one per cycle. The sum is
  // built ahead of the late keep decision, which only selects it.
  assign both_cells = whole_cells + walk_cells;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q     <= 1'b0;
      return_cells_q     <= '0;
      spy_return_valid_q <= 1'b0;
      spy_return_cells_q <= '0;
      leak_cells_q       <= '0;
    end else begin
      return_valid_q <= whole_return || walk_mon;
      if (whole_return && walk_mon) begin
        return_cells_q <= both_cells;
      end else if (whole_return) begin
        return_cells_q <= whole_cells;
      end else if (walk_mon) begin
        return_cells_q <= walk_cells;
      end else begin
        return_cells_q <= '0;
      end
      spy_return_valid_q <= walk_spy;
      spy_return_cells_q <= walk_spy ? walk_cells : '0;
      leak_cells_q <= walk_done_valid ? walk_done_i.unreached : '0;
    end
  end

  assign mon_return_valid_o = return_valid_q;
  assign mon_return_cells_o = return_cells_q;
  assign spy_return_valid_o = spy_return_valid_q;
  assign spy_return_cells_o = spy_return_cells_q;
  assign leak_cells_o = leak_cells_q;
  assign frozen_o = frozen_q;

  assign busy_o = (holder_q != '0) || (kept != '0) || (walk_owed_q != '0) ||
      (walk_wait_q != '0) || walk_busy || copy_done_valid_q || return_valid_q ||
      spy_return_valid_q || frozen_q;

  // The grant vector repeats the index, a done carries more than its handle and copy bit, and
  // only held walk dones arrive here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{group_grant_unused, done_i[0].bytes, done_i[NumDests-1].bytes, walk_done_i.held};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the holds, walks and returns
  `EVB_ASSERT(OneCopyDonePerCycle,
              $onehot0({done_valid_i[0] && done_i[0].copy, done_valid_i[1] && done_i[1].copy,
                        done_valid_i[2] && done_i[2].copy, done_valid_i[3] && done_i[3].copy}))
  `EVB_ASSERT(CopyDoneOfHolder, copy_done_valid_q |-> holder_q[copy_done_handle_q])
  `EVB_ASSERT(ReturnAfterDone, mon_return_valid_o |-> $past(whole_return || walk_mon))
  `EVB_ASSERT(SpyReturnAfterWalk, spy_return_valid_o |-> $past(walk_spy))
  `EVB_ASSERT(
      CopyDoneCellsOfClass,
      copy_done_valid_q |-> copy_done_cells_q == cfg_i.cls[cls_q[copy_done_handle_q]].max_event_cells)
  `EVB_ASSERT(KeepOnlyIfHolder, keep_o |-> holder_q[wait_handle_i])
  `EVB_ASSERT(KeepOnce, keep_o |-> !kept[wait_handle_i])
  `EVB_ASSERT(WalkOnlyForKept, walk_issue |-> kept[walk_pick_q] && !walk_wait_q[walk_pick_q])
  `EVB_ASSERT(WalkNotFrozen, walk_issue |-> !(frozen_q && (frozen_handle_q == walk_pick_q)))
  `EVB_ASSERT(FreezeOnlyUnfrozen, freeze_valid_i |-> !frozen_q)
  `EVB_ASSERT(OneSpyChargePerFreeze, freeze_valid_i |-> !spy_kept_q[freeze_handle_i])
  `EVB_ASSERT(FreezeNotWalking,
              freeze_valid_i |-> !walk_owed_q[freeze_handle_i] && !walk_wait_q[freeze_handle_i])
  `EVB_ASSERT(FrozenKeptForSpy, frozen_q |-> spy_kept_q[frozen_handle_q])
  `EVB_ASSERT(FrozenNotOwed,
              frozen_q |-> !walk_owed_q[frozen_handle_q] && !walk_wait_q[frozen_handle_q])
  `EVB_ASSERT(UnfreezeOfKept, unfreeze |-> kept[frozen_handle_q])
  `EVB_ASSERT(WalkDoneOfKept, walk_done_valid |-> kept[walk_done_i.handle])
  `EVB_ASSERT(LeakWithReturn, (leak_cells_o != '0) |-> mon_return_valid_o || spy_return_valid_o)
  `EVB_ASSERT(LeakWithinSpyReturn, spy_return_valid_o |-> leak_cells_o <= spy_return_cells_o)
  `EVB_ASSERT(WalkPickStillOwed, walk_issue |-> walk_owed_q[walk_pick_q])
  `EVB_ASSERT(WalkDoneOfIssued, walk_done_valid_i |-> walk_wait_q[walk_done_i.handle])
  `EVB_ASSERT(
      UnreachedWithinCharge,
      walk_done_valid_i |-> walk_done_i.unreached <= cfg_i.cls[cls_q[walk_done_i.handle]].max_event_cells)
  `EVB_ASSERT(
      ReturnsFit,
      ({1'b0, whole_return ? whole_cells : '0} + {1'b0, walk_done_valid ? walk_cells : '0}) <= (CellCountW + 1)'(NumCells))
  `EVB_ASSERT(WalkJobHeld,
              release_walk_valid_o && !release_walk_ready_i |=> release_walk_valid_o && $stable
              (release_walk_o))
  for (genvar d = 0; d < NumDests; d++) begin : gen_done_checks
    `EVB_ASSERT(PrimaryDoneNoHolderUnlessKept,
                primary_done[d] && !primary_kept[d] |-> !holder_q[done_i[d].handle])
    `EVB_ASSERT(
        PrimaryDoneNotWalking,
        primary_done[d] |-> !walk_wait_q[done_i[d].handle] && !walk_owed_q[done_i[d].handle])
  end
  `EVB_COVER(CopyDoneInDispatchCycle,
             copy_done_valid_q && keep_o && (wait_handle_i == copy_done_handle_q))
  `EVB_COVER(CopyAndPrimaryDoneTogether, copy_primary_same)
  `EVB_COVER(PrimaryDoneAsCopyJudged, copy_done_valid_q && copy_primary_now)
  `EVB_COVER(ReleaseWalkIssued, release_walk_valid_o && release_walk_ready_i)
  `EVB_COVER(ChargeReturnedWhole, whole_return)
  `EVB_COVER(ReturnsMeet, whole_return && walk_done_valid)
  `EVB_COVER(FrozenWithCopyPending, frozen_q && holder_q[frozen_handle_q])
  `EVB_COVER(UnfreezeBeforePrimaryDone,
             unfreeze && !primary_done_q[frozen_handle_q] && !unfreeze_primary_now)
  `EVB_COVER(UnfreezeAfterPrimaryDone, unfreeze && primary_done_q[frozen_handle_q])
  `EVB_COVER(UnfreezeWithPrimaryDone, unfreeze && unfreeze_primary_now)
  `EVB_COVER(UnfreezeWithCopyDone, unfreeze && unfreeze_copy_now)
  `EVB_COVER(UnfreezeMeetsFreeze, unfreeze_i && freeze_valid_i)
  `EVB_COVER(BothChargesOnWalk, walk_mon && walk_spy)
  `EVB_COVER(SpyAndMonReturnsMeet, walk_spy && whole_return)
`ifndef SYNTHESIS
  // Count the spy's charges not yet returned, one per freeze, to check that each returns once
  int spy_charges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_charges_q <= 0;
    end else begin
      spy_charges_q <= spy_charges_q + int'(freeze_valid_i) - int'(spy_return_valid_q);
    end
  end

  int spy_charges_held;

  assign spy_charges_held = $countones(spy_kept_q) + int'(spy_return_valid_q);

  `EVB_ASSERT(SpyChargeReturnedOnce, spy_charges_q == spy_charges_held)
`endif

  `EVB_ASSERT_INIT(GroupsCoverHandles, NumGroups * GroupSize == NumHandles)
  `EVB_ASSERT_INIT(FourDestinations, NumDests == 4)

endmodule
