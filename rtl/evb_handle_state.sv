// Per-handle event state and done flags

`include "evb_assert.svh"

module evb_handle_state
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The unit reads only a few fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // ID lane
    input  logic         open_valid_i,
    input  handle_open_t open_i,
    input  logic         join_valid_i,
    input  handle_join_t join_i,
    input  handle_t      query_handle_i,
    output logic         query_closed_o,
    output port_mask_t   query_seen_o,

    // Fragment closes
    input  port_mask_t                 close_valid_i,
    input  frag_close_t [NumPorts-1:0] close_i,
    output port_mask_t                 close_late_o,

    // Close commit and its settle step one cycle later
    input  logic          [NumCommitSlots-1:0] commit_valid_i,
    input  commit_t       [NumCommitSlots-1:0] commit_i,
    input  logic          [NumCommitSlots-1:0] settle_valid_i,
    input  handle_t       [NumCommitSlots-1:0] settle_handle_i,
    output port_mask_t    [NumCommitSlots-1:0] settle_seen_o,
    output port_mask_t    [NumCommitSlots-1:0] settle_done_o,
    output class_t        [NumCommitSlots-1:0] settle_cls_o,
    output event_status_t [NumCommitSlots-1:0] settle_status_o,
    output logic          [NumCommitSlots-1:0] settle_all_done_o,

    // Handle lifetime
    input  logic                        release_valid_i,
    input  handle_t                     release_handle_i,
    output class_t     [NumHandles-1:0] cls_o,
    output port_mask_t [NumHandles-1:0] seen_o,
    output port_mask_t [NumHandles-1:0] done_o,
    output logic       [NumHandles-1:0] in_use_o,
    output logic       [NumHandles-1:0] settled_o,
    output logic       [NumHandles-1:0] covered_o,
    output logic       [NumHandles-1:0] complete_o
);

  logic open_valid_q;
  handle_open_t open_q;
  logic join_valid_q;
  handle_join_t join_q;
  logic [NumHandles-1:0] in_use_q;
  logic [NumHandles-1:0] closed_q;
  logic [NumHandles-1:0] settled_q;
  logic [NumHandles-1:0] truncated_q;
  logic [NumHandles-1:0] mismatch_q;
  logic [NumHandles-1:0] fragment_error_q;
  logic [NumHandles-1:0] covered_q;
  logic [NumHandles-1:0] complete_q;
  logic [NumHandles-1:0] commit_now;
  logic query_open_hit;
  logic query_join_hit;
  logic [NumHandles-1:0] all_done;
  class_t [NumHandles-1:0] cls_q;
  port_mask_t [NumHandles-1:0] seen_q;
  port_mask_t [NumHandles-1:0] done_q;

  // Register the updates of the decide stage
  // Applying them a cycle later keeps the decide off the per-handle flops. The next
  // decide and the settle read the pending update through the bypasses below.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_q <= '0;
      join_valid_q <= 1'b0;
      join_q <= '0;
    end else begin
      open_valid_q <= open_valid_i;
      open_q <= open_i;
      join_valid_q <= join_valid_i;
      join_q <= join_i;
    end
  end

  // Decode the commits of this cycle
  always_comb begin
    commit_now = '0;
    for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
      if (commit_valid_i[slot]) begin
        commit_now[commit_i[slot].handle] = 1'b1;
      end
    end
  end

  // Update every handle from the decoded requests
  for (genvar h = 0; h < NumHandles; h++) begin : gen_handle
    logic open_here;
    logic join_here;
    logic release_here;
    logic settle_here;
    port_mask_t done_set;
    logic error_close;
    port_mask_t settle_done;
    port_mask_t join_seen;

    assign open_here = open_valid_q && open_q.handle == handle_t'(h);
    assign join_here = join_valid_q && join_q.handle == handle_t'(h);
    assign release_here = release_valid_i && release_handle_i == handle_t'(h);

    // Collect the done flags and fragment errors written this cycle
    always_comb begin
      done_set = '0;
      error_close = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (close_valid_i[p] && close_i[p].handle == handle_t'(h)) begin
          done_set[p] = 1'b1;
          error_close = error_close || close_i[p].fragment_error;
        end
      end
    end

    // Settle to the ports still outstanding after the received mask is taken
    always_comb begin
      settle_here = 1'b0;
      for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
        if (settle_valid_i[slot] && settle_handle_i[slot] == handle_t'(h)) begin
          settle_here = 1'b1;
        end
      end
    end
    assign settle_done = done_q[h];
    assign join_seen = join_here ? port_mask_t'(1) << join_q.port : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_use_q[h] <= 1'b0;
        closed_q[h] <= 1'b0;
        settled_q[h] <= 1'b0;
        truncated_q[h] <= 1'b0;
        mismatch_q[h] <= 1'b0;
        fragment_error_q[h] <= 1'b0;
        cls_q[h] <= '0;
        seen_q[h] <= '0;
        done_q[h] <= '0;
      end else begin
        if (open_here) begin
          in_use_q[h] <= 1'b1;
          closed_q[h] <= 1'b0;
          settled_q[h] <= 1'b0;
          truncated_q[h] <= open_q.truncated;
          mismatch_q[h] <= 1'b0;
          fragment_error_q[h] <= 1'b0;
          cls_q[h] <= open_q.cls;
          seen_q[h] <= open_q.first_seen ? port_mask_t'(1) << open_q.first_port : '0;
          done_q[h] <= '0;
        end else begin
          if (release_here) begin
            in_use_q[h] <= 1'b0;
          end
          if (commit_now[h]) begin
            closed_q[h] <= 1'b1;
          end
          // A join decided in the cycle of the commit lands with the settle
          if (settle_here) begin
            settled_q[h] <= 1'b1;
            seen_q[h] <= (seen_q[h] | join_seen) & ~settle_done;
          end else if (join_here) begin
            seen_q[h] <= seen_q[h] | join_seen;
          end
          if (join_here) begin
            truncated_q[h] <= truncated_q[h] | join_q.truncated;
            mismatch_q[h]  <= mismatch_q[h] | join_q.bcid_mismatch;
          end
          // A close after the commit cycle is late and leaves the status alone
          if (error_close && !closed_q[h]) begin
            fragment_error_q[h] <= 1'b1;
          end
          done_q[h] <= done_q[h] | done_set;
        end
      end
    end

    // Compare the done flags with the class's expected ports
    assign all_done[h] = (done_q[h] & cfg_i.cls[cls_q[h]].expected_enabled) ==
        cfg_i.cls[cls_q[h]].expected_enabled;

    // Completion and coverage, registered
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        complete_q[h] <= 1'b0;
        covered_q[h]  <= 1'b0;
      end else begin
        complete_q[h] <= in_use_q[h] && !closed_q[h] && !commit_now[h] && !open_here && all_done[h];
        covered_q[h] <= !open_here && ((seen_q[h] & ~done_q[h]) == '0);
      end
    end
  end

  // Read the decide's handle with the pending open or join
  assign query_open_hit = open_valid_q && open_q.handle == query_handle_i;
  assign query_join_hit = join_valid_q && join_q.handle == query_handle_i;
  assign query_closed_o = query_open_hit ? 1'b0 : closed_q[query_handle_i];

  always_comb begin
    if (query_open_hit) begin
      query_seen_o = open_q.first_seen ? port_mask_t'(1) << open_q.first_port : '0;
    end else begin
      query_seen_o = seen_q[query_handle_i];
    end
    if (query_join_hit) begin
      query_seen_o[join_q.port] = 1'b1;
    end
  end

  // Read the settled handles with the pending join
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_settle_read
    logic settle_join_hit;

    assign settle_join_hit = join_valid_q && join_q.handle == settle_handle_i[slot];
    assign settle_seen_o[slot] = seen_q[settle_handle_i[slot]] |
        (settle_join_hit ? port_mask_t'(1) << join_q.port : '0);
    assign settle_done_o[slot] = done_q[settle_handle_i[slot]];
    assign settle_cls_o[slot] = cls_q[settle_handle_i[slot]];
    assign settle_all_done_o[slot] = all_done[settle_handle_i[slot]];
    assign settle_status_o[slot] = '{
            partial: 1'b0,
            truncated: truncated_q[settle_handle_i[slot]] || (settle_join_hit && join_q.truncated),
            bcid_mismatch:
                mismatch_q[settle_handle_i[slot]] || (settle_join_hit && join_q.bcid_mismatch),
            fragment_error: fragment_error_q[settle_handle_i[slot]],
            data_error: 1'b0
        };
  end

  // Closes that find their event closed are late
  for (genvar p = 0; p < NumPorts; p++) begin : gen_late
    assign close_late_o[p] = close_valid_i[p] && closed_q[close_i[p].handle];
  end

  assign cls_o = cls_q;
  assign seen_o = seen_q;
  assign done_o = done_q;
  assign in_use_o = in_use_q;
  assign settled_o = settled_q;
  assign covered_o = covered_q;
  assign complete_o = complete_q;

  // Lifetime checks, on the decide and on the update
  `EVB_ASSERT(OpenFreeHandle,
              open_valid_i |-> !in_use_q[open_i.handle] &&
                  !(open_valid_q && open_q.handle == open_i.handle))
  `EVB_ASSERT(JoinOpenHandle,
              join_valid_i |-> query_handle_i == join_i.handle && !query_closed_o &&
                  (in_use_q[join_i.handle] || query_open_hit))
  `EVB_ASSERT(JoinNewPort, join_valid_i |-> !query_seen_o[join_i.port])
  `EVB_ASSERT(OpenApplied, open_valid_q |-> !in_use_q[open_q.handle])
  `EVB_ASSERT(JoinApplied, join_valid_q |-> in_use_q[join_q.handle] && !seen_q[join_q.handle][join_q.port])
  `EVB_ASSERT(ReleaseClosedHandle,
              release_valid_i |-> in_use_q[release_handle_i] && settled_q[release_handle_i])
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_commit_checks
    `EVB_ASSERT(CommitOpenHandle,
                commit_valid_i[slot]
                |-> in_use_q[commit_i[slot].handle] && !closed_q[commit_i[slot].handle])
  end
  `EVB_ASSERT(CommitDistinct,
              &commit_valid_i |-> commit_i[0].handle != commit_i[NumCommitSlots-1].handle)
  for (genvar p = 0; p < NumPorts; p++) begin : gen_close_checks
    `EVB_ASSERT(CloseAccepted,
                close_valid_i[p]
                |-> in_use_q[close_i[p].handle] && seen_q[close_i[p].handle][p] &&
                    !done_q[close_i[p].handle][p])
  end

endmodule
