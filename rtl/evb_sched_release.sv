// Scheduler handle release

`include "evb_assert.svh"

module evb_sched_release
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Completion-ordered discards at commit
    input logic    [NumCommitSlots-1:0] discard_valid_i,
    input handle_t [NumCommitSlots-1:0] discard_handle_i,

    // Discarded head skipped by the select
    input logic    skip_valid_i,
    input handle_t skip_handle_i,

    // Events the destinations are done with, copies and kept primaries left out
    input logic         [NumDests-1:0] done_valid_i,
    input egress_done_t [NumDests-1:0] done_i,

    // Kept events whose release walk is done
    input logic    walk_valid_i,
    input handle_t walk_handle_i,

    // Handle to release this cycle
    output logic    pick_valid_o,
    output handle_t pick_handle_o,
    output logic    pending_o
);

  localparam int unsigned GroupSize = (NumHandles < 32) ? NumHandles : 32;
  localparam int unsigned NumGroups = NumHandles / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);

  logic [NumHandles-1:0] release_set;
  logic [NumHandles-1:0] release_pending_q;
  logic [NumGroups-1:0] group_request;
  logic [NumGroups-1:0] group_grant_unused;
  logic group_valid;
  logic [GroupW-1:0] group_index;
  logic [GroupSize-1:0] group_bits;
  logic [MemberW-1:0] member_index;
  handle_t release_pick;

  // Mark handles sent, skipped or discarded at commit for release
  always_comb begin
    release_set = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (discard_valid_i[s]) begin
        release_set[discard_handle_i[s]] = 1'b1;
      end
    end
    if (skip_valid_i) begin
      release_set[skip_handle_i] = 1'b1;
    end
    if (walk_valid_i) begin
      release_set[walk_handle_i] = 1'b1;
    end
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d]) begin
        release_set[done_i[d].handle] = 1'b1;
      end
    end
  end

  // Release one marked handle per cycle, a group at a time in turn
  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_request[g] = release_pending_q[g*GroupSize+:GroupSize] != '0;
    end
  end

  evb_rr_arb #(
      .Num(NumGroups)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_request),
      .advance_i  (1'b1),
      .gnt_o      (group_grant_unused),
      .gnt_valid_o(group_valid),
      .gnt_index_o(group_index)
  );

  assign group_bits = release_pending_q[(NumGroups>1?int'(group_index) : 0)*GroupSize+:GroupSize];

  always_comb begin
    member_index = '0;
    for (int m = GroupSize - 1; m >= 0; m--) begin
      if (group_bits[m]) begin
        member_index = MemberW'(m);
      end
    end
  end

  assign release_pick = (NumGroups > 1) ? handle_t'({group_index, member_index}) :
      handle_t'(member_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '0;
    end else begin
      release_pending_q <= release_pending_q | release_set;
      if (group_valid) begin
        release_pending_q[release_pick] <= 1'b0;
      end
    end
  end

  assign pick_valid_o  = group_valid;
  assign pick_handle_o = release_pick;
  assign pending_o     = release_pending_q != '0;

  // The grant vector repeats the index, and a done carries more than its handle
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{group_grant_unused, done_i[0].cls, done_i[0].bytes, done_i[0].copy,
                    done_i[NumDests-1].cls, done_i[NumDests-1].bytes, done_i[NumDests-1].copy};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the marks and the pick
  `EVB_ASSERT(ReleaseMarkedOnce, (release_set & release_pending_q) == '0)
  `EVB_ASSERT(PickOfPending, pick_valid_o |-> release_pending_q[pick_handle_o])
  `EVB_ASSERT(PickWhilePending, pick_valid_o == pending_o)
  `EVB_ASSERT_INIT(GroupsCoverHandles, NumGroups * GroupSize == NumHandles)

endmodule
