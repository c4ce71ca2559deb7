// Cell read arbiter checks

`include "evb_formal.svh"

module evb_read_arb_check
  import evb_pkg::*;
#(
    localparam int unsigned DestIndexW = $clog2(NumDests),
    localparam int unsigned WaitW = $clog2(SpyGuardCycles + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests of the egresses and the spy
    input logic       [NumDests-1:0][NumReadSlots-1:0] rd_valid_i,
    input cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd_i,
    input logic       [NumDests-1:0][NumReadSlots-1:0] rd_ready_o,
    input logic                                        spy_valid_i,
    input cell_read_t                                  spy_read_i,
    input logic                                        spy_ready_o,
    input bank_mask_t                                  blocked_i,

    // Granted reads
    input logic       [NumReadSlots-1:0]                 slot_valid_o,
    input logic       [NumReadSlots-1:0]                 slot_spy_o,
    input logic       [NumReadSlots-1:0][DestIndexW-1:0] slot_dest_o,
    input cell_read_t [NumReadSlots-1:0]                 slot_read_o,
    input bank_mask_t                                    read_banks_o
);

  localparam int unsigned HeadLane = 0;
  localparam int unsigned NextLane = 1;
  localparam int unsigned CountW = $clog2(NumDests * NumReadSlots + 2);

  logic [WaitW-1:0] spy_free_waits_q;
  logic spy_bank_free;
  logic [CountW-1:0] grant_count;
  logic [CountW-1:0] slot_count;
  logic [NumReadSlots-1:0] slot_of_grant;
  logic [NumReadSlots-1:0] slot_in_blocked;
  logic spy_waited_out;
  logic spy_in_last_slot;
  logic slots_distinct;

  // Count the cycles the spy has waited while its bank was free
  assign spy_bank_free = !blocked_i[spy_read_i.addr.bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_free_waits_q <= '0;
    end else if (!spy_valid_i || spy_ready_o) begin
      spy_free_waits_q <= '0;
    end else if (spy_bank_free && (spy_free_waits_q != WaitW'(SpyGuardCycles))) begin
      spy_free_waits_q <= spy_free_waits_q + 1'b1;
    end
  end

  assign spy_waited_out = spy_free_waits_q == WaitW'(SpyGuardCycles);

  // Count the grants and the slots they fill
  always_comb begin
    grant_count = CountW'(spy_ready_o);
    slot_count  = '0;
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned l = 0; l < NumReadSlots; l++) begin
        grant_count = grant_count + CountW'(rd_ready_o[e][l]);
      end
    end
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      slot_count = slot_count + CountW'(slot_valid_o[s]);
    end
  end

  // Match every filled slot with the grant that fills it
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      if (slot_spy_o[s]) begin
        slot_of_grant[s] = spy_ready_o && (slot_read_o[s] == spy_read_i);
      end else begin
        slot_of_grant[s] = 1'b0;
        for (int unsigned l = 0; l < NumReadSlots; l++) begin
          if (rd_ready_o[slot_dest_o[s]][l] && (rd_i[slot_dest_o[s]][l] == slot_read_o[s])) begin
            slot_of_grant[s] = 1'b1;
          end
        end
      end
      slot_in_blocked[s] = slot_valid_o[s] && blocked_i[slot_read_o[s].addr.bank];
    end
  end

  // Name the spy's slot, and tell a pair of one egress from two grants
  assign spy_in_last_slot = slot_valid_o[NumReadSlots-1] && slot_spy_o[NumReadSlots-1] &&
      (slot_read_o[NumReadSlots-1] == spy_read_i);
  assign slots_distinct = (slot_valid_o != '1) || (slot_spy_o != '0) ||
      (slot_dest_o[0] != slot_dest_o[1]) || rd_ready_o[slot_dest_o[0]][NextLane];

`ifdef FORMAL
  // Start the proof in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Keep the requests of the last cycle
  logic       [NumDests-1:0][NumReadSlots-1:0] rd_valid_q;
  cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd_q;
  logic       [NumDests-1:0][NumReadSlots-1:0] rd_ready_q;
  logic                                        spy_valid_q;
  cell_read_t                                  spy_read_q;
  logic                                        spy_ready_q;
  logic                                        past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= '0;
      rd_q         <= '0;
      rd_ready_q   <= '0;
      spy_valid_q  <= 1'b0;
      spy_read_q   <= '0;
      spy_ready_q  <= 1'b0;
      past_valid_q <= 1'b0;
    end else begin
      rd_valid_q   <= rd_valid_i;
      rd_q         <= rd_i;
      rd_ready_q   <= rd_ready_o;
      spy_valid_q  <= spy_valid_i;
      spy_read_q   <= spy_read_i;
      spy_ready_q  <= spy_ready_o;
      past_valid_q <= 1'b1;
    end
  end

  // Hold each egress request until it is granted
  for (genvar e = 0; e < NumDests; e++) begin : gen_hold
    `EVB_PROVE_ASSUME(NextOnlyBehindHead, !rd_valid_i[e][NextLane] || rd_valid_i[e][HeadLane])
    `EVB_PROVE_ASSUME(HeadHeldUntilGranted,
                      !past_valid_q || !rd_valid_q[e][HeadLane] || rd_ready_q[e][HeadLane] ||
                      (rd_valid_i[e][HeadLane] && (rd_i[e][HeadLane] == rd_q[e][HeadLane])))
    `EVB_PROVE_ASSUME(NextHeldUntilGranted,
                      !past_valid_q || !rd_valid_q[e][NextLane] || rd_ready_q[e][HeadLane] ||
                      (rd_valid_i[e][NextLane] && (rd_i[e][NextLane] == rd_q[e][NextLane])))
    `EVB_PROVE_ASSUME(NextMovesUp,
                      !past_valid_q || !rd_valid_q[e][NextLane] || !rd_ready_q[e][HeadLane] ||
                      rd_ready_q[e][NextLane] ||
                      (rd_valid_i[e][HeadLane] && (rd_i[e][HeadLane] == rd_q[e][NextLane])))
  end

  // Hold the spy request until it is granted
  `EVB_PROVE_ASSUME(
      SpyHeldUntilGranted,
      !past_valid_q || !spy_valid_q || spy_ready_q || (spy_valid_i && (spy_read_i == spy_read_q)))
`endif

  // Check the progress bound of the spy
  `EVB_PROVE(SpyGrantedInTime, !spy_valid_i || !spy_bank_free || !spy_waited_out || spy_ready_o)

  // Check where the spy may be granted
  `EVB_PROVE(SpyGrantOnlyRequested, !spy_ready_o || spy_valid_i)
  `EVB_PROVE(SpyNeverBlocked, !spy_ready_o || spy_bank_free)
  `EVB_PROVE(SpyAloneInSlot, !spy_ready_o || spy_in_last_slot)
  `EVB_PROVE(SpyOnlyInLastSlot, slot_spy_o[0] == 1'b0)
  `EVB_PROVE(SpyOutsideOtherBank,
             !spy_ready_o || !slot_valid_o[0] || (slot_read_o[0].addr.bank != spy_read_i.addr.bank))

  // Check the grants of the outputs with the spy present
  `EVB_PROVE(GrantOnlyRequests, (rd_ready_o & ~rd_valid_i) == '0)
  `EVB_PROVE(OneGrantPerSlot, grant_count == slot_count)
  `EVB_PROVE(EverySlotGranted, (slot_of_grant | ~slot_valid_o) == '1)
  `EVB_PROVE(SlotsDiffer, slots_distinct)
  `EVB_PROVE(GrantsInDifferentBanks,
             slot_valid_o != '1 || (slot_read_o[0].addr.bank != slot_read_o[1].addr.bank))
  `EVB_PROVE(GrantsAvoidBlockedBanks, slot_in_blocked == '0)
  `EVB_PROVE(ReadBanksOfSlots, (read_banks_o & blocked_i) == '0)

  // Reach a spy grant at the bound while outputs ask, and one beside an output
  `EVB_PROVE_COVER(CoverSpyAtBound, spy_ready_o && (rd_valid_i != '0) && spy_waited_out)
  `EVB_PROVE_COVER(CoverSpyBesideOutput, spy_ready_o && slot_valid_o[0])
  `EVB_PROVE_COVER(CoverSpyBankBlockedAtBound, spy_valid_i && !spy_bank_free && spy_waited_out)

endmodule
