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

    // Banks that may not be read this cycle
    input bank_mask_t blocked_i,

    // Granted reads, slot 0 first; two reads of one egress take the slots in lane order
    output logic       [NumReadSlots-1:0]                 slot_valid_o,
    output logic       [NumReadSlots-1:0][DestIndexW-1:0] slot_dest_o,
    output cell_read_t [NumReadSlots-1:0]                 slot_read_o,
    output bank_mask_t                                    read_banks_o
);

  localparam int unsigned HeadLane = 0;
  localparam int unsigned NextLane = 1;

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

  // Drop requests to blocked banks. A pair is an egress whose head and next
  // read can both go in this cycle, in two banks.
  always_comb begin
    for (int unsigned e = 0; e < NumDests; e++) begin
      head_request[e] = rd_valid_i[e][HeadLane] && !blocked_i[rd_i[e][HeadLane].addr.bank];
      pair_request[e] = head_request[e] && rd_valid_i[e][NextLane] &&
          !blocked_i[rd_i[e][NextLane].addr.bank] &&
          (rd_i[e][NextLane].addr.bank != rd_i[e][HeadLane].addr.bank);
    end
  end

  // Compare the banks of every pair of heads
  always_comb begin
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned f = 0; f < NumDests; f++) begin
        same_bank[e][f] = rd_i[e][HeadLane].addr.bank == rd_i[f][HeadLane].addr.bank;
      end
    end
  end

  // Take the next head in another bank. The requests between the pointer and
  // the first grant are all idle, so both searches start at the pointer.
  always_comb begin
    first_onehot = first_from(head_request, pointer_q);
    for (int unsigned e = 0; e < NumDests; e++) begin
      second_request[e] = head_request[e] && !first_onehot[e] &&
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

  assign slot_valid_o[0] = first_found;
  assign slot_dest_o[0]  = lead_index;
  assign slot_read_o[0]  = rd_i[lead_index][HeadLane];
  assign slot_valid_o[1] = second_found || pair_found;
  assign slot_dest_o[1]  = second_found ? second_index : lead_index;
  assign slot_read_o[1]  = second_found ? rd_i[second_index][HeadLane] : rd_i[lead_index][NextLane];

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
  `EVB_ASSERT(SecondOnlyWithFirst, slot_valid_o[1] |-> slot_valid_o[0])
  `EVB_ASSERT(OneReadyPerGrant, $countones(rd_ready_o) == $countones(slot_valid_o))
  `EVB_ASSERT(PairTakesSlotsInOrder, (slot_valid_o == '1) && (slot_dest_o[0] == slot_dest_o[1]) |->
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

  `EVB_COVER(HeadWithOwnNext, second_found == 1'b0 && pair_found && lead_is_first)
  `EVB_COVER(PairPassesFirstHead, !second_found && pair_found && !lead_is_first)
  `EVB_ASSERT_INIT(TwoReadSlots, NumReadSlots == 2)
  `EVB_ASSERT_INIT(DestsPowerOfTwo, (1 << DestIndexW) == NumDests)

endmodule
