// Link write queue of one bank

`include "evb_assert.svh"

module evb_link_queue
  import evb_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned HighWater = 4,
    parameter int unsigned AgeLimit = 4,
    localparam int unsigned NumPushes = 2,
    localparam int unsigned PointerW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned AgeW = $clog2(AgeLimit + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pushes, the second only together with the first
    input  logic       [NumPushes-1:0] push_valid_i,
    input  row_t       [NumPushes-1:0] push_row_i,
    input  cell_addr_t [NumPushes-1:0] push_next_i,
    output logic                       space_one_o,
    output logic                       space_two_o,

    // Head and drain
    output logic       head_valid_o,
    output row_t       head_row_o,
    output cell_addr_t head_next_o,
    input  logic       pop_i,

    // Forwarding lookup
    input  row_t       lookup_row_i,
    output logic       lookup_hit_o,
    output cell_addr_t lookup_next_o,

    // Status
    output logic urgent_o,
    output logic empty_o
);

  typedef logic [PointerW-1:0] pointer_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [AgeW-1:0] age_t;

  localparam count_t FullCount = count_t'(Depth);
  localparam count_t HighWaterCount = count_t'(HighWater);
  localparam age_t MaxAge = age_t'(AgeLimit);

  row_t       [Depth-1:0] row_q;
  cell_addr_t [Depth-1:0] next_q;
  logic       [Depth-1:0] occupied_d;
  logic       [Depth-1:0] occupied_q;
  logic       [Depth-1:0] live_d;
  logic       [Depth-1:0] live_q;
  age_t       [Depth-1:0] age_d;
  age_t       [Depth-1:0] age_q;
  pointer_t               head_d;
  pointer_t               head_q;
  pointer_t               tail_d;
  pointer_t               tail_q;
  count_t                 count_d;
  count_t                 count_q;
  logic       [Depth-1:0] push_slot   [NumPushes];
  logic                   pop;
  logic       [Depth-1:0] match;
  cell_addr_t             lookup_next;
  logic       [Depth-1:0] aged;
  logic       [Depth-1:0] head_slot;
  count_t                 count_kept;
  logic                   urgent;

  assign pop = pop_i && occupied_q[head_q];

  // Decode the slots written this cycle
  always_comb begin
    for (int unsigned k = 0; k < NumPushes; k++) begin
      push_slot[k] = '0;
      if (push_valid_i[k]) begin
        push_slot[k][tail_q+pointer_t'(k)] = 1'b1;
      end
    end
  end

  // Update occupancy, newest-entry flags and ages
  always_comb begin
    occupied_d = occupied_q;
    live_d     = live_q;
    age_d      = age_q;

    for (int unsigned e = 0; e < Depth; e++) begin
      if (occupied_q[e] && age_q[e] != MaxAge) begin
        age_d[e] = age_q[e] + 1'b1;
      end
    end

    if (pop) begin
      occupied_d[head_q] = 1'b0;
      live_d[head_q]     = 1'b0;
    end

    // A newer write to the same row retires the older entry from lookups
    for (int unsigned k = 0; k < NumPushes; k++) begin
      if (push_valid_i[k]) begin
        for (int unsigned e = 0; e < Depth; e++) begin
          if (occupied_q[e] && row_q[e] == push_row_i[k]) begin
            live_d[e] = 1'b0;
          end
        end
      end
    end

    for (int unsigned k = 0; k < NumPushes; k++) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (push_slot[k][e]) begin
          occupied_d[e] = 1'b1;
          live_d[e]     = 1'b1;
          age_d[e]      = '0;
        end
      end
    end
  end

  // Move the pointers and the count
  always_comb begin
    head_d  = pop ? head_q + 1'b1 : head_q;
    tail_d  = tail_q + pointer_t'(push_valid_i[0]) + pointer_t'(push_valid_i[1]);
    count_d = count_q + count_t'(push_valid_i[0]) + count_t'(push_valid_i[1]) - count_t'(pop);
  end

  // Flag the bank for a drain once an entry is old or the queue is deep. The
  // pop arrives late, so both outcomes are formed and the pop selects.
  assign count_kept = count_q + count_t'(push_valid_i[0]) + count_t'(push_valid_i[1]);

  always_comb begin
    head_slot = '0;
    head_slot[head_q] = 1'b1;
    for (int unsigned e = 0; e < Depth; e++) begin
      aged[e] = occupied_q[e] && (age_q[e] >= MaxAge - 1'b1) && !push_slot[0][e] &&
          !push_slot[1][e];
    end
    if (pop) begin
      urgent = (count_kept > HighWaterCount + 1'b1) || ((aged & ~head_slot) != '0);
    end else begin
      urgent = (count_kept > HighWaterCount) || (aged != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      live_q     <= '0;
      age_q      <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
    end else begin
      occupied_q <= occupied_d;
      live_q     <= live_d;
      age_q      <= age_d;
      head_q     <= head_d;
      tail_q     <= tail_d;
      count_q    <= count_d;
    end
  end

  // Store the payload without reset, since only occupied entries are read
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumPushes; k++) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (push_slot[k][e]) begin
          row_q[e]  <= push_row_i[k];
          next_q[e] <= push_next_i[k];
        end
      end
    end
  end

  // Look up the newest entry of a row
  always_comb begin
    lookup_next = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      match[e] = occupied_q[e] && live_q[e] && row_q[e] == lookup_row_i;
      if (match[e]) begin
        lookup_next = lookup_next | next_q[e];
      end
    end
  end

  assign space_one_o   = count_q < FullCount;
  assign space_two_o   = count_q < FullCount - 1'b1;
  assign head_valid_o  = occupied_q[head_q];
  assign head_row_o    = row_q[head_q];
  assign head_next_o   = next_q[head_q];
  assign lookup_hit_o  = |match;
  assign lookup_next_o = lookup_next;
  assign urgent_o      = urgent;
  assign empty_o       = count_q == '0;

  // Check pushes against the space offered
  `EVB_ASSERT(SecondPushNeedsFirst, push_valid_i[1] |-> push_valid_i[0])
  `EVB_ASSERT(FirstPushWithinSpace, push_valid_i[0] |-> space_one_o)
  `EVB_ASSERT(SecondPushWithinSpace, push_valid_i[1] |-> space_two_o)
  `EVB_ASSERT(DistinctRowsPushed, push_valid_i[1] |-> push_row_i[0] != push_row_i[1])

  // Check the queue bookkeeping
  `EVB_ASSERT(CountInRange, count_q <= FullCount)
  `EVB_ASSERT(CountMatchesOccupancy, count_q == CountW'($countones(occupied_q)))
  `EVB_ASSERT(HeadOccupiedUnlessEmpty, (count_q != '0) == occupied_q[head_q])
  `EVB_ASSERT(LiveOnlyWhenOccupied, (live_q & ~occupied_q) == '0)
  `EVB_ASSERT(OneLiveEntryPerRow, $onehot0(match))
  `EVB_ASSERT(PopOnlyWhenOccupied, pop_i |-> head_valid_o)

`ifndef SYNTHESIS
  // Check the urgent flag against the next state it is formed ahead of
  logic urgent_next;

  always_comb begin
    urgent_next = count_d > HighWaterCount;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (occupied_d[e] && age_d[e] == MaxAge) begin
        urgent_next = 1'b1;
      end
    end
  end

  `EVB_ASSERT(UrgentMatchesNextState, urgent == urgent_next)
`endif
  `EVB_ASSERT_KNOWN(ControlKnown, {occupied_q, head_q, tail_q, count_q, urgent_o})
  `EVB_ASSERT_INIT(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `EVB_ASSERT_INIT(HighWaterBelowDepth, HighWater < Depth)

endmodule
