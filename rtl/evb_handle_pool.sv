// Handle free list and release

`include "evb_assert.svh"

module evb_handle_pool
  import evb_pkg::*;
  import evb_table_pkg::*;
  import evb_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free list head for the ID lane
    input  logic                           pop_i,
    input  class_t                         pop_cls_i,
    output logic                           head_valid_o,
    output handle_t                        head_o,
    output handle_count_t                  free_count_o,
    output logic          [NumClasses-1:0] class_used_o,

    // Handle state
    input class_t     [NumHandles-1:0] cls_i,
    input port_mask_t [NumHandles-1:0] seen_i,
    input port_mask_t [NumHandles-1:0] done_i,
    input logic       [NumHandles-1:0] in_use_i,
    input logic       [NumHandles-1:0] settled_i,
    input logic       [NumHandles-1:0] covered_i,

    // Discard decision of a close
    input logic    [NumCommitSlots-1:0] discard_valid_i,
    input handle_t [NumCommitSlots-1:0] discard_handle_i,

    // Scheduler and walker
    input  logic      sched_release_valid_i,
    input  handle_t   sched_release_handle_i,
    output logic      walk_valid_o,
    output walk_job_t walk_o,
    input  logic      walk_ready_i,
    input  logic      walk_done_valid_i,
    input  handle_t   walk_done_handle_i,

    // Descriptors closed and not yet written
    input desc_pending_t [NumPorts-1:0] desc_pending_i,

    // Release of a handle
    output logic    release_valid_o,
    output handle_t release_handle_o
);

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchW = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam handle_count_t AllHandles = handle_count_t'(NumHandles);
  localparam int unsigned GroupSize = NumHandles < 32 ? NumHandles : 32;
  localparam int unsigned NumGroups = NumHandles / GroupSize;
  localparam int unsigned GroupIndexW = $clog2(GroupSize);
  localparam int unsigned GroupSelectW = NumGroups > 1 ? $clog2(NumGroups) : 1;

  typedef logic [GroupSize-1:0] group_bits_t;
  typedef logic [GroupIndexW-1:0] group_index_t;
  typedef logic [GroupSelectW-1:0] group_select_t;

  typedef enum logic [1:0] {
    WalkNone   = 2'd0,
    WalkIssued = 2'd1,
    WalkDone   = 2'd2
  } walk_state_e;

  // Free list
  handle_count_t next_new_d;
  handle_count_t next_new_q;
  handle_t write_pointer_q;
  handle_t read_pointer_q;
  handle_count_t stored_d;
  handle_count_t stored_q;
  logic [RamReadLatency-1:0] read_pipe_q;
  logic read_issue;
  logic lazy_push;
  handle_t ram_rdata;
  handle_t [PrefetchDepth-1:0] prefetch_q;
  logic [PrefetchW-1:0] prefetch_head_q;
  logic [PrefetchW-1:0] prefetch_tail_q;
  logic [PrefetchCountW-1:0] prefetch_count_d;
  logic [PrefetchCountW-1:0] prefetch_count_q;
  logic [PrefetchCountW-1:0] inflight;
  logic [PrefetchCountW-1:0] after_pop;
  logic prefetch_push;
  logic release_direct;
  handle_t prefetch_data;

  // Lifetime
  handle_count_t [NumClasses-1:0] class_use_q;
  logic [NumHandles-1:0] sched_released_q;
  logic [NumHandles-1:0] discard_q;
  walk_state_e [NumHandles-1:0] walk_state_q;
  logic [NumHandles-1:0] ready_q;
  logic [NumHandles-1:0] needs_walk_q;
  logic [NumHandles-1:0] walk_pick_hit;
  logic [NumHandles-1:0] release_hit;
  group_bits_t [NumGroups-1:0] walk_candidate;
  group_bits_t [NumGroups-1:0] release_candidate;

  // Two-level pick
  logic [NumGroups-1:0] walk_group_any_q;
  logic [NumGroups-1:0] release_group_any_q;
  logic [NumGroups-1:0] release_group_any_d;
  logic [NumGroups-1:0] release_group_many;
  handle_t release_pointer_q;
  group_select_t pointer_group;
  group_index_t pointer_index;
  group_bits_t pointer_above;
  logic pointer_above_any;
  logic [NumGroups-1:0] from_pointer_mask;
  logic [NumGroups-1:0] after_pointer_mask;
  logic [GroupSelectW:0] search_at_pointer;
  logic [GroupSelectW:0] search_after_pointer;
  logic [GroupIndexW:0] pointer_lowest;
  logic [NumGroups-1:0][GroupIndexW:0] group_lowest;
  logic release_group_found;
  group_select_t release_group;
  logic walk_found;
  handle_t walk_found_handle;
  logic release_found;
  handle_t release_found_handle;
  logic walk_pick_valid_q;
  handle_t walk_pick_q;
  logic walk_pick_load;
  logic walk_advance;
  logic release_valid_q;
  handle_t release_handle_q;
  logic walk_valid_q;
  walk_job_t walk_q;
  logic release_pending;

  function automatic logic [GroupIndexW:0] lowest_in_group(group_bits_t bits);
    logic [GroupIndexW:0] result;
    result = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (bits[i]) begin
        result = {1'b1, group_index_t'(i)};
      end
    end
    return result;
  endfunction

  function automatic logic [GroupSelectW:0] lowest_group(logic [NumGroups-1:0] groups);
    logic [GroupSelectW:0] result;
    result = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (groups[g]) begin
        result = {1'b1, group_select_t'(g)};
      end
    end
    return result;
  endfunction

  function automatic handle_t group_handle(group_select_t group, group_index_t index);
    return handle_t'({group, index});
  endfunction

  function automatic logic at_least_two(group_bits_t bits);
    logic any;
    logic two;
    any = 1'b0;
    two = 1'b0;
    for (int i = 0; i < GroupSize; i++) begin
      two = two | (any & bits[i]);
      any = any | bits[i];
    end
    return two;
  endfunction

  // First flagged group among those the mask marks, else the first flagged group at all
  function automatic logic [GroupSelectW:0] first_group_from(logic [NumGroups-1:0] groups,
                                                             logic [NumGroups-1:0] from_mask);
    logic [NumGroups-1:0] ahead;
    ahead = groups & from_mask;
    return (ahead != '0) ? lowest_group(ahead) : lowest_group(groups);
  endfunction

  // Hand out never-used handles first, then recycled ones
  assign inflight = PrefetchCountW'(read_pipe_q[0]) + PrefetchCountW'(read_pipe_q[1]);
  assign after_pop = prefetch_count_q - PrefetchCountW'(pop_i);
  assign lazy_push = (next_new_q != AllHandles) &&
      (after_pop + inflight < PrefetchCountW'(PrefetchDepth));
  assign read_issue = !lazy_push && (stored_q != '0) &&
      (after_pop + inflight < PrefetchCountW'(PrefetchDepth));

  // Put a release straight into the prefetch when the list behind it is empty
  assign release_direct = release_valid_o && !lazy_push && (stored_q == '0) &&
      (inflight == '0) && (after_pop < PrefetchCountW'(PrefetchDepth));
  assign prefetch_push = lazy_push || read_pipe_q[RamReadLatency-1] || release_direct;
  assign prefetch_data = lazy_push ? handle_t'(next_new_q) :
      release_direct ? release_handle_o : ram_rdata;
  assign next_new_d = next_new_q + handle_count_t'(lazy_push);
  assign stored_d = stored_q + handle_count_t'(release_valid_o && !release_direct)
      - handle_count_t'(read_issue);
  assign prefetch_count_d = after_pop + PrefetchCountW'(prefetch_push);

  evb_ram_1r1w #(
      .Depth(NumHandles),
      .Width(HandleW)
  ) u_free_list (
      .clk_i  (clk_i),
      .we_i   (release_valid_o && !release_direct),
      .waddr_i(write_pointer_q),
      .wdata_i(release_handle_o),
      .re_i   (read_issue),
      .raddr_i(read_pointer_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_new_q <= '0;
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
      read_pipe_q <= '0;
      prefetch_head_q <= '0;
      prefetch_tail_q <= '0;
      prefetch_count_q <= '0;
    end else begin
      next_new_q <= next_new_d;
      stored_q <= stored_d;
      read_pipe_q <= {read_pipe_q[RamReadLatency-2:0], read_issue};
      prefetch_count_q <= prefetch_count_d;
      if (release_valid_o && !release_direct) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (pop_i) begin
        prefetch_head_q <= prefetch_head_q + 1'b1;
      end
      if (prefetch_push) begin
        prefetch_tail_q <= prefetch_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_push) begin
      prefetch_q[prefetch_tail_q] <= prefetch_data;
    end
  end

  assign head_valid_o = prefetch_count_q != '0;
  assign head_o = prefetch_q[prefetch_head_q];
  assign free_count_o = (AllHandles - next_new_q) + stored_q + handle_count_t'(inflight) +
      handle_count_t'(prefetch_count_q);

  // Count the handles in use per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_use_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        class_use_q[c] <= class_use_q[c]
            + handle_count_t'(pop_i && pop_cls_i == class_t'(c))
            - handle_count_t'(release_valid_o && cls_i[release_handle_o] == class_t'(c));
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : gen_class_used
    assign class_used_o[c] = class_use_q[c] != '0;
  end

  // Register the release conditions of every handle
  // A handle stays ready from the cycle it first qualifies until its release, because
  // its seen and done flags no longer change once every accepted port has closed. The
  // release in flight is masked here, since its state clears only in the next cycle.
  for (genvar h = 0; h < NumHandles; h++) begin : gen_ready
    assign walk_pick_hit[h] = walk_pick_valid_q && walk_pick_q == handle_t'(h);
    assign release_hit[h]   = release_valid_q && release_handle_q == handle_t'(h);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[h] <= 1'b0;
        needs_walk_q[h] <= 1'b0;
      end else begin
        ready_q[h] <= in_use_i[h] && settled_i[h] && sched_released_q[h] && covered_i[h] &&
            !release_hit[h];
        needs_walk_q[h] <= discard_q[h] ? (done_i[h] != '0) : (seen_i[h] != '0);
      end
    end
  end

  // Mark walk and release candidates, leaving out the picks in flight
  for (genvar g = 0; g < NumGroups; g++) begin : gen_candidate
    for (genvar i = 0; i < GroupSize; i++) begin : gen_bit
      localparam int unsigned H = g * GroupSize + i;
      assign walk_candidate[g][i] = ready_q[H] && needs_walk_q[H] &&
          walk_state_q[H] == WalkNone && !walk_pick_hit[H];
      assign release_candidate[g][i] = ready_q[H] && !release_hit[H] &&
          ((walk_state_q[H] == WalkNone && !needs_walk_q[H]) || walk_state_q[H] == WalkDone);
    end
  end

  // Pick the lowest walk candidate of the first flagged group
  // The group flags are a cycle old, so a group emptied by the last pick gives no pick
  // for one cycle. The choice inside the group uses the live candidates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_group_any_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        walk_group_any_q[g] <= walk_candidate[g] != '0;
      end
    end
  end

  always_comb begin
    logic [GroupSelectW:0] group_pick;
    logic [ GroupIndexW:0] index_pick;

    group_pick = lowest_group(walk_group_any_q);
    index_pick = lowest_in_group(walk_candidate[group_pick[GroupSelectW-1:0]]);
    walk_found = group_pick[GroupSelectW] && index_pick[GroupIndexW];
    walk_found_handle = group_handle(group_pick[GroupSelectW-1:0], index_pick[GroupIndexW-1:0]);
  end

  // Pick releases in rotating order after the last one
  // A waiting handle is passed over at most once, which bounds its wait by the handle
  // count. The pointer group is searched first only if it holds a candidate above the
  // pointer, and otherwise last, from its lowest candidate.
  if (NumGroups > 1) begin : gen_pointer_group
    assign pointer_group = group_select_t'(release_pointer_q >> GroupIndexW);
  end else begin : gen_one_group
    assign pointer_group = '0;
  end
  assign pointer_index = group_index_t'(release_pointer_q);
  assign pointer_above = release_candidate[pointer_group] &
      ((~group_bits_t'(0) << pointer_index) << 1);
  assign pointer_above_any = pointer_above != '0;

  // Search the group flags from the pointer group and from the group after it, and find the
  // lowest candidate of every group beside them. The searches read registers alone, so the
  // live candidates reach the pick through the last selects only.
  assign from_pointer_mask = {NumGroups{1'b1}} << pointer_group;
  assign after_pointer_mask = from_pointer_mask << 1;
  assign search_at_pointer = first_group_from(release_group_any_q, from_pointer_mask);
  assign search_after_pointer = first_group_from(release_group_any_q, after_pointer_mask);
  assign pointer_lowest = lowest_in_group(pointer_above);

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group_lowest
    assign group_lowest[g] = lowest_in_group(release_candidate[g]);
  end

  always_comb begin
    logic [GroupSelectW:0] group_pick;
    logic [ GroupIndexW:0] index_at_pointer;
    logic [ GroupIndexW:0] index_after_pointer;
    logic [ GroupIndexW:0] index_pick;
    logic                  from_pointer;

    index_at_pointer = group_lowest[search_at_pointer[GroupSelectW-1:0]];
    if (pointer_above_any && search_at_pointer[GroupSelectW-1:0] == pointer_group) begin
      index_at_pointer = pointer_lowest;
    end
    index_after_pointer = group_lowest[search_after_pointer[GroupSelectW-1:0]];
    from_pointer = pointer_above_any || NumGroups == 1;
    group_pick = from_pointer ? search_at_pointer : search_after_pointer;
    index_pick = from_pointer ? index_at_pointer : index_after_pointer;
    release_group_found = group_pick[GroupSelectW];
    release_group = group_pick[GroupSelectW-1:0];
    release_found = release_group_found && index_pick[GroupIndexW];
    release_found_handle = group_handle(release_group, index_pick[GroupIndexW-1:0]);
  end

  // Flag the groups that still hold a candidate after this cycle's pick
  // Leaving the pick out keeps the flags exact, so a release leaves in every cycle in
  // which a candidate has waited for one cycle.
  for (genvar g = 0; g < NumGroups; g++) begin : gen_release_group
    assign release_group_many[g] = at_least_two(release_candidate[g]);
    assign release_group_any_d[g] = release_group_many[g] ||
        (release_candidate[g] != '0 && !(release_group_found && release_group == group_select_t'(g)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_group_any_q <= '0;
      release_pointer_q <= '1;
    end else begin
      release_group_any_q <= release_group_any_d;
      if (release_found) begin
        release_pointer_q <= release_found_handle;
      end
    end
  end

  // Register the picks
  assign walk_advance   = walk_pick_valid_q && (!walk_valid_q || walk_ready_i);
  assign walk_pick_load = walk_found && (!walk_pick_valid_q || walk_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pick_valid_q <= 1'b0;
      walk_pick_q <= '0;
      release_valid_q <= 1'b0;
      release_handle_q <= '0;
    end else begin
      if (walk_pick_load) begin
        walk_pick_valid_q <= 1'b1;
        walk_pick_q <= walk_found_handle;
      end else if (walk_advance) begin
        walk_pick_valid_q <= 1'b0;
      end
      release_valid_q  <= release_found;
      release_handle_q <= release_found_handle;
    end
  end

  // Hold back a release while a port has still to write a descriptor of the handle. The picked
  // handle is masked for a cycle as if released and then qualifies again.
  always_comb begin
    release_pending = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if ((desc_pending_i[p].back_valid && desc_pending_i[p].back_handle == release_handle_q) ||
          (desc_pending_i[p].front_valid && desc_pending_i[p].front_handle == release_handle_q)) begin
        release_pending = 1'b1;
      end
    end
  end

  assign release_valid_o  = release_valid_q && !release_pending;
  assign release_handle_o = release_handle_q;

  // Per-handle release conditions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_released_q <= '0;
      discard_q <= '0;
      walk_state_q <= {NumHandles{WalkNone}};
    end else begin
      if (sched_release_valid_i) begin
        sched_released_q[sched_release_handle_i] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
        if (discard_valid_i[slot]) begin
          discard_q[discard_handle_i[slot]] <= 1'b1;
        end
      end
      if (walk_advance) begin
        walk_state_q[walk_pick_q] <= WalkIssued;
      end
      if (walk_done_valid_i) begin
        walk_state_q[walk_done_handle_i] <= WalkDone;
      end
      if (release_valid_o) begin
        sched_released_q[release_handle_o] <= 1'b0;
        discard_q[release_handle_o] <= 1'b0;
        walk_state_q[release_handle_o] <= WalkNone;
      end
    end
  end

  // Walk job register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_q <= '0;
    end else if (walk_advance) begin
      walk_valid_q <= 1'b1;
      walk_q <= '{
          handle: walk_pick_q,
          ports: discard_q[walk_pick_q] ? done_i[walk_pick_q] : seen_i[walk_pick_q],
          cls: cls_i[walk_pick_q],
          held: 1'b0
      };
    end else if (walk_ready_i) begin
      walk_valid_q <= 1'b0;
    end
  end

  assign walk_valid_o = walk_valid_q;
  assign walk_o = walk_q;

  // Free list and lifetime checks
  `EVB_ASSERT(PopHasHead, pop_i |-> head_valid_o)
  `EVB_ASSERT(FreeCountBound, free_count_o <= AllHandles)
  `EVB_ASSERT(StoredBound, stored_q <= AllHandles)
  `EVB_ASSERT(WalkHeld, walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o))
  `EVB_ASSERT(WalkNotEmpty, walk_valid_o |-> walk_o.ports != '0)
  `EVB_ASSERT(
      SchedReleaseClosed,
      sched_release_valid_i |-> in_use_i[sched_release_handle_i] && !sched_released_q[sched_release_handle_i])
  `EVB_ASSERT(WalkDoneIssued, walk_done_valid_i |-> walk_state_q[walk_done_handle_i] == WalkIssued)
  `EVB_ASSERT(ReleaseNotFree, release_valid_o |-> in_use_i[release_handle_o])

  // The registered conditions must never release or walk a handle early
  `EVB_ASSERT(
      ReleaseReady,
      release_valid_o |-> settled_i[release_handle_o] && sched_released_q[release_handle_o] && covered_i[release_handle_o] && (walk_state_q[release_handle_o] == WalkDone || (walk_state_q[release_handle_o] == WalkNone && (discard_q[release_handle_o] ? done_i[release_handle_o] == '0 : seen_i[release_handle_o] == '0))))
  `EVB_ASSERT(
      WalkPickReady,
      walk_pick_valid_q |-> in_use_i[walk_pick_q] && settled_i[walk_pick_q] && sched_released_q[walk_pick_q] && covered_i[walk_pick_q] && walk_state_q[walk_pick_q] == WalkNone)
  `EVB_ASSERT(ReleaseFlagExact, |release_group_any_q |-> release_found)
  for (genvar p = 0; p < NumPorts; p++) begin : gen_pending_checks
    `EVB_ASSERT(NoReleaseWithPendingDesc,
                release_valid_o |->
                    !(desc_pending_i[p].back_valid &&
                      desc_pending_i[p].back_handle == release_handle_o) &&
                    !(desc_pending_i[p].front_valid &&
                      desc_pending_i[p].front_handle == release_handle_o))
  end
  `EVB_COVER(ReleaseWaitsForDesc, release_valid_q && release_pending)
  `EVB_ASSERT(ReleaseNotWalked,
              release_valid_o && walk_pick_valid_q |-> release_handle_o != walk_pick_q)

endmodule
