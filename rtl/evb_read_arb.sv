// Cell read arbiter

`include "evb_assert.svh"

module evb_read_arb
  import evb_pkg::*;
#(
    localparam int unsigned DestIndexW = $clog2(NumDests)
) (
    input logic clk_i,
    input logic rst_ni,

    // Egress requests, the head in lane 0 and the read behind it in lane 1
    input  logic       [NumDests-1:0][NumReadSlots-1:0] rd_valid_i,
    input  cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd_i,
    output logic       [NumDests-1:0][NumReadSlots-1:0] rd_ready_o,

    // Spy request, held until granted
    input  logic       spy_valid_i,
    input  cell_read_t spy_read_i,
    output logic       spy_ready_o,

    // Banks that may not be read this cycle
    input bank_mask_t blocked_i,

    // Granted reads, slot 0 first; two reads of one egress take the slots in lane order
    output logic       [NumReadSlots-1:0]                 slot_valid_o,
    output logic       [NumReadSlots-1:0]                 slot_spy_o,
    output logic       [NumReadSlots-1:0][DestIndexW-1:0] slot_dest_o,
    output cell_read_t [NumReadSlots-1:0]                 slot_read_o,
    output bank_mask_t                                    read_banks_o
);

  localparam int unsigned HeadLane = 0;
  localparam int unsigned NextLane = 1;

  // The spy only ever takes the last slot, so that slot 0 keeps the oldest
  // output read. It may hold the spy while slot 0 is empty.
  localparam int unsigned SpySlot = NumReadSlots - 1;
  localparam int unsigned SpyWaitW = $clog2(SpyGuardCycles + 1);

  logic [NumDests-1:0] head_request;
  logic [NumDests-1:0] pair_request;
  logic [NumDests-1:0] second_request;
  logic [NumDests-1:0] first_onehot;
  logic [NumDests-1:0] second_onehot;
  logic [NumDests-1:0] pair_onehot;
  logic [NumDests-1:0] lead_onehot;
  logic [NumDests-1:0][NumDests-1:0] same_bank;
  logic [DestIndexW-1:0] pointer_q;
  logic [DestIndexW-1:0] first_index;
  logic [DestIndexW-1:0] second_index;
  logic [DestIndexW-1:0] lead_index;
  logic first_found;
  logic second_found;
  logic pair_found;
  logic lead_is_first;
  bank_mask_t output_blocked;
  logic [NumDests-1:0] spy_same_bank;
  logic spy_request;
  logic spy_grant;
  logic [SpyWaitW-1:0] spy_wait_q;
  logic spy_guard_q;
  bank_mask_t spy_guard_bank_q;

  // Take the first request at or after the pointer
  function automatic logic [NumDests-1:0] first_from(logic [NumDests-1:0] requests,
                                                     logic [DestIndexW-1:0] pointer);
    logic [NumDests-1:0] grant;
    logic                found;
    grant = '0;
    found = 1'b0;
    for (int unsigned k = 0; k < NumDests; k++) begin
      if (!found && requests[pointer+DestIndexW'(k)]) begin
        found = 1'b1;
        grant[pointer+DestIndexW'(k)] = 1'b1;
      end
    end
    return grant;
  endfunction

  // Encode a one-hot grant
  function automatic logic [DestIndexW-1:0] grant_index(logic [NumDests-1:0] grant);
    logic [DestIndexW-1:0] index;
    index = '0;
    for (int unsigned e = 0; e < NumDests; e++) begin
      index = index | (DestIndexW'(e) & {DestIndexW{grant[e]}});
    end
    return index;
  endfunction

  // Count the cycles the spy waits, and raise the guard once it has waited
  // SpyGuardCycles. The guard and the bank it keeps are registered, so the
  // output search only sees them as one more blocked bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_wait_q <= '0;
      spy_guard_q <= 1'b0;
      spy_guard_bank_q <= '0;
    end else if (!spy_valid_i || spy_grant) begin
      spy_wait_q <= '0;
      spy_guard_q <= 1'b0;
      spy_guard_bank_q <= '0;
    end else if (spy_wait_q != SpyWaitW'(SpyGuardCycles)) begin
      spy_wait_q <= spy_wait_q + 1'b1;
      if (spy_wait_q == SpyWaitW'(SpyGuardCycles - 1)) begin
        spy_guard_q                            <= 1'b1;
        spy_guard_bank_q[spy_read_i.addr.bank] <= 1'b1;
      end
    end
  end

  // Keep the outputs out of the guarded spy's bank
  assign output_blocked = blocked_i | spy_guard_bank_q;

  // Drop requests to blocked banks. A pair is an egress whose head and next
  // read can both go in this cycle, in two banks. The guard leaves the
  // outputs one slot, so it allows neither a pair nor a second head.
  always_comb begin
    for (int unsigned e = 0; e < NumDests; e++) begin
      head_request[e] = rd_valid_i[e][HeadLane] && !output_blocked[rd_i[e][HeadLane].addr.bank];
      pair_request[e] = head_request[e] && !spy_guard_q && rd_valid_i[e][NextLane] &&
          !output_blocked[rd_i[e][NextLane].addr.bank] &&
          (rd_i[e][NextLane].addr.bank != rd_i[e][HeadLane].addr.bank);
    end
  end

  // Compare the banks of every pair of heads
  always_comb begin
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned f = 0; f < NumDests; f++) begin
        same_bank[e][f] = rd_i[e][HeadLane].addr.bank == rd_i[f][HeadLane].addr.bank;
      end
      spy_same_bank[e] = rd_i[e][HeadLane].addr.bank == spy_read_i.addr.bank;
    end
  end

  // Take the next head in another bank. The requests between the pointer and
  // the first grant are all idle, so both searches start at the pointer.
  always_comb begin
    first_onehot = first_from(head_request, pointer_q);
    for (int unsigned e = 0; e < NumDests; e++) begin
      second_request[e] = head_request[e] && !spy_guard_q && !first_onehot[e] &&
          ((first_onehot & same_bank[e]) == '0);
    end
    second_onehot = first_from(second_request, pointer_q);
    pair_onehot   = first_from(pair_request, pointer_q);
  end

  assign first_found  = first_onehot != '0;
  assign second_found = second_onehot != '0;
  assign pair_found   = pair_onehot != '0;
  assign first_index  = grant_index(first_onehot);
  assign second_index = grant_index(second_onehot);

  // Fall back to a head and its next read when no second head fits. The
  // first pair from the pointer is the first head's own pair when it has one,
  // since no head lies between the pointer and the first head.
  assign lead_onehot   = (second_found || !pair_found) ? first_onehot : pair_onehot;
  assign lead_index    = grant_index(lead_onehot);
  assign lead_is_first = lead_onehot == first_onehot;

  // Move the pointer past the last grant. A pair that passes over the first
  // head leaves the pointer there, so that head keeps its turn.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (second_found) begin
      pointer_q <= second_index + 1'b1;
    end else if (first_found && lead_is_first) begin
      pointer_q <= first_index + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumDests; e++) begin
      rd_ready_o[e][HeadLane] = lead_onehot[e] || second_onehot[e];
      rd_ready_o[e][NextLane] = lead_onehot[e] && !second_found && pair_found;
    end
  end

  // Give the spy the last slot when the outputs leave it free and slot 0
  // reads another bank. Under the guard the outputs take one slot at most,
  // never in the spy's bank, so only a blocked bank holds the spy back.
  assign spy_request = spy_valid_i && !blocked_i[spy_read_i.addr.bank];
  assign spy_grant = spy_request && !second_found && !pair_found &&
      ((first_onehot & spy_same_bank) == '0);
  assign spy_ready_o = spy_grant;

  assign slot_valid_o[0] = first_found;
  assign slot_spy_o[0] = 1'b0;
  assign slot_dest_o[0] = lead_index;
  assign slot_read_o[0] = rd_i[lead_index][HeadLane];
  assign slot_valid_o[1] = second_found || pair_found || spy_grant;
  assign slot_spy_o[1] = spy_grant;
  assign slot_dest_o[1] = second_found ? second_index : lead_index;

  always_comb begin
    if (second_found) begin
      slot_read_o[1] = rd_i[second_index][HeadLane];
    end else if (pair_found) begin
      slot_read_o[1] = rd_i[lead_index][NextLane];
    end else begin
      slot_read_o[1] = spy_read_i;
    end
  end

  // List the banks the grants use
  always_comb begin
    read_banks_o = '0;
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      if (slot_valid_o[s]) begin
        read_banks_o[slot_read_o[s].addr.bank] = 1'b1;
      end
    end
  end

  // Check the grants
  `EVB_ASSERT(GrantOnlyRequests, (rd_ready_o & ~rd_valid_i) == '0)
  `EVB_ASSERT(GrantsInDifferentBanks,
              (slot_valid_o == '1) |-> (slot_read_o[0].addr.bank != slot_read_o[1].addr.bank))
  `EVB_ASSERT(GrantsAvoidBlockedBanks, (read_banks_o & blocked_i) == '0)
  `EVB_ASSERT(SecondOnlyWithFirst, slot_valid_o[1] && !slot_spy_o[1] |-> slot_valid_o[0])
  `EVB_ASSERT(OneReadyPerGrant, $countones({rd_ready_o, spy_ready_o}) == $countones(slot_valid_o))
  `EVB_ASSERT(PairTakesSlotsInOrder, (slot_valid_o == '1) && !slot_spy_o[1] &&
                                     (slot_dest_o[0] == slot_dest_o[1]) |->
                                     rd_ready_o[slot_dest_o[0]][NextLane])
  `EVB_ASSERT_KNOWN(GrantKnown, rd_ready_o)

  // Check that each egress holds its requests until granted, moves its next
  // read up when only the head is granted, and never has a next read granted
  // without its head
  for (genvar e = 0; e < NumDests; e++) begin : gen_hold
    `EVB_ASSERT(NextOnlyWithHead, rd_ready_o[e][NextLane] |-> rd_ready_o[e][HeadLane])
    `EVB_ASSERT(HeadHeldUntilGranted, rd_valid_i[e][HeadLane] && !rd_ready_o[e][HeadLane] |=>
                                      rd_valid_i[e][HeadLane] && $stable(rd_i[e][HeadLane]))
    `EVB_ASSERT(NextHeldUntilGranted, rd_valid_i[e][NextLane] && !rd_ready_o[e][HeadLane] |=>
                                      rd_valid_i[e][NextLane] && $stable(rd_i[e][NextLane]))
    `EVB_ASSERT(NextMovesUp, rd_valid_i[e][NextLane] && rd_ready_o[e][HeadLane] &&
                             !rd_ready_o[e][NextLane] |=>
                             rd_valid_i[e][HeadLane] && (rd_i[e][HeadLane] == $past(rd_i[e][NextLane])))
    `EVB_ASSERT(NextOnlyBehindHead, rd_valid_i[e][NextLane] |-> rd_valid_i[e][HeadLane])
  end

  // Check that the spy holds its request, is granted only a free slot, and
  // under the guard leaves the outputs one slot outside its bank
  `EVB_ASSERT(SpyGrantOnlyRequested, spy_ready_o |-> spy_valid_i)
  `EVB_ASSERT(SpyInLastSlotOnly, slot_spy_o == (NumReadSlots'(spy_ready_o) << SpySlot))
  `EVB_ASSERT(SpyTakesFreeSlot, spy_ready_o |-> $countones(rd_ready_o) < NumReadSlots)
  `EVB_ASSERT(SpyHeldUntilGranted, spy_valid_i && !spy_ready_o |=>
                                   spy_valid_i && $stable(spy_read_i))
  `EVB_ASSERT(GuardKeepsSpyBank, spy_guard_q |->
                                 spy_guard_bank_q == (bank_mask_t'(1) << spy_read_i.addr.bank))
  `EVB_ASSERT(GuardLeavesOneSlot, spy_guard_q |-> $countones(rd_ready_o) <= 1)
  `EVB_ASSERT(GuardGrantsUnblockedSpy, spy_guard_q && spy_valid_i &&
                                       !blocked_i[spy_read_i.addr.bank] |-> spy_ready_o)
  `EVB_ASSERT_KNOWN(SpyGrantKnown, spy_ready_o)

`ifndef SYNTHESIS
  // Check that the spy waits at most SpyGuardCycles cycles in which its bank
  // is free, counted from its request
  logic [SpyWaitW:0] spy_free_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_free_waits_q <= '0;
    end else if (!spy_valid_i || spy_ready_o) begin
      spy_free_waits_q <= '0;
    end else if (!blocked_i[spy_read_i.addr.bank]) begin
      spy_free_waits_q <= spy_free_waits_q + 1'b1;
    end
  end

  `EVB_ASSERT(SpyGrantedInTime, spy_valid_i && !blocked_i[spy_read_i.addr.bank] &&
                                (spy_free_waits_q >= (SpyWaitW + 1)'(SpyGuardCycles)) |->
                                spy_ready_o)
`endif

  `EVB_COVER(SpyInFreeSlot, spy_ready_o && !spy_guard_q)
  `EVB_COVER(SpyAloneInCycle, spy_ready_o && !slot_valid_o[0])
  `EVB_COVER(SpyByGuard, spy_ready_o && spy_guard_q && (rd_valid_i != '0))
  `EVB_COVER(GuardDelayedByBlockedBank,
             spy_guard_q && spy_valid_i && blocked_i[spy_read_i.addr.bank])
  `EVB_COVER(HeadWithOwnNext, second_found == 1'b0 && pair_found && lead_is_first)
  `EVB_COVER(PairPassesFirstHead, !second_found && pair_found && !lead_is_first)
  `EVB_ASSERT_INIT(TwoReadSlots, NumReadSlots == 2)
  `EVB_ASSERT_INIT(DestsPowerOfTwo, (1 << DestIndexW) == NumDests)

endmodule
