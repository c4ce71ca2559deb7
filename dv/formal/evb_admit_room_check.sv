// Charge account checks

`include "evb_formal.svh"

module evb_admit_room_check
  import evb_pkg::*;
#(
    parameter int unsigned AcctW = CellCountW + 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the room unit
    input logic signed [AcctW-1:0]                cap_i,
    input logic signed [AcctW-1:0]                spy_cap_i,
    input logic signed [AcctW-1:0]                pool_free_i,
    input logic signed [AcctW-1:0]                pending_holds_i,
    input logic signed [AcctW-1:0]                hold_cells_i,
    input logic        [NumCommitSlots-1:0]       mon_charge_valid_i,
    input cell_count_t [NumCommitSlots-1:0]       mon_charge_cells_i,
    input logic                                   mon_return_valid_i,
    input cell_count_t                            mon_return_cells_i,
    input logic                                   spy_charge_valid_i,
    input cell_count_t                            spy_charge_cells_i,
    input logic                                   spy_return_valid_i,
    input cell_count_t                            spy_return_cells_i,
    input cell_count_t                            hold_leak_cells_i,
    input logic signed [AcctW-1:0]                charged_o,
    input logic signed [AcctW-1:0]                leaked_o,
    input cell_count_t                            mon_room_o,
    input cell_count_t                            spy_room_o,

    // Accounts of each holder, charges on their way to the pool term, and the room pipeline
    input logic signed [2:0][AcctW-1:0]           charge_history_i,
    input logic signed [AcctW-1:0]                pending_charge_i,
    input logic signed [AcctW-1:0]                step_cells_i,
    input logic signed [AcctW-1:0]                recent_cells_i,
    input logic signed [AcctW-1:0]                mon_charged_i,
    input logic signed [AcctW-1:0]                spy_charged_i,
    input logic signed [AcctW-1:0]                cap_room_i,
    input logic signed [AcctW-1:0]                spy_cap_room_i,
    input logic signed [AcctW-1:0]                pool_room_i,
    input logic signed [AcctW-1:0]                room_base_i,
    input logic signed [AcctW-1:0]                spy_room_base_i,
    input logic signed [AcctW-1:0]                room_i,
    input logic signed [AcctW-1:0]                spy_room_i
);

  // Cycles from the charge count to the pool term of admission
  localparam int unsigned PoolDelay = 3;

  typedef logic signed [AcctW-1:0] acct_t;
  typedef logic signed [AcctW+1:0] wide_t;

  acct_t mon_sum;
  acct_t spy_sum;
  acct_t charge_sum;
  acct_t mon_returned;
  acct_t spy_returned;
  acct_t [PoolDelay-1:0] taken_q;
  acct_t charged_last_q;
  acct_t mon_last_q;
  acct_t spy_last_q;
  logic signed [AcctW-1:0] cap_q;
  logic signed [AcctW-1:0] cap_second_q;
  logic signed [AcctW-1:0] cap_third_q;
  logic signed [AcctW-1:0] spy_cap_q;
  logic signed [AcctW-1:0] spy_cap_second_q;
  logic signed [AcctW-1:0] spy_cap_third_q;
  logic cap_steady;
  logic spy_cap_steady;

  // Sum the charges and returns of this cycle
  always_comb begin
    mon_sum = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (mon_charge_valid_i[s]) begin
        mon_sum = mon_sum + acct_t'(mon_charge_cells_i[s]);
      end
    end
    spy_sum      = spy_charge_valid_i ? acct_t'(spy_charge_cells_i) : '0;
    charge_sum   = mon_sum + spy_sum;
    mon_returned = mon_return_valid_i ? acct_t'(mon_return_cells_i) : '0;
    spy_returned = spy_return_valid_i ? acct_t'(spy_return_cells_i) : '0;
  end

  // Keep the charged and leaked cells that the pool term of this cycle was computed from
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      charged_last_q <= '0;
      mon_last_q     <= '0;
      spy_last_q     <= '0;
    end else begin
      taken_q        <= {taken_q[PoolDelay-2:0], charged_o + leaked_o};
      charged_last_q <= charged_o;
      mon_last_q     <= mon_charged_i;
      spy_last_q     <= spy_charged_i;
    end
  end

  // Keep the caps of the last cycles, through reset as well
  always_ff @(posedge clk_i) begin
    cap_q            <= cap_i;
    cap_second_q     <= cap_q;
    cap_third_q      <= cap_second_q;
    spy_cap_q        <= spy_cap_i;
    spy_cap_second_q <= spy_cap_q;
    spy_cap_third_q  <= spy_cap_second_q;
  end

  // Check the terms of a cap only once the cap has passed the room pipeline
  assign cap_steady = (cap_i == cap_q) && (cap_q == cap_second_q) && (cap_second_q == cap_third_q);
  assign spy_cap_steady = (spy_cap_i == spy_cap_q) && (spy_cap_q == spy_cap_second_q) &&
      (spy_cap_second_q == spy_cap_third_q);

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
`endif

  // Constrain the scheduler and the ledgers around the rooms. The spy's charge is judged with the
  // copies' charges of the same cycle.
  `EVB_PROVE_ASSUME(ChargesWithinRoom, mon_sum <= acct_t'(mon_room_o))
  `EVB_PROVE_ASSUME(SpyChargeWithinRoom, !spy_charge_valid_i || (charge_sum <= acct_t'(spy_room_o)))
  `EVB_PROVE_ASSUME(ReturnOfCharges, mon_returned <= acct_t'(mon_charged_i))
  `EVB_PROVE_ASSUME(ReturnOfSpyCharges, spy_returned <= acct_t'(spy_charged_i))
  `EVB_PROVE_ASSUME(LeakWithinReturn,
                    (mon_return_valid_i || spy_return_valid_i) ?
                    (acct_t'(hold_leak_cells_i) <= mon_returned + spy_returned) :
                    (hold_leak_cells_i == '0))
  `EVB_PROVE_ASSUME(PoolNetOfCharges,
                    wide_t'(pool_free_i) + wide_t'(taken_q[PoolDelay-1]) <= wide_t'(NumCells))
  `EVB_PROVE_ASSUME(HoldsWithinBuffer,
                    !pending_holds_i[AcctW-1] && (pending_holds_i <= acct_t'(4 * NumCells)) &&
                    !hold_cells_i[AcctW-1] && (hold_cells_i <= acct_t'(NumCells)))
  `EVB_PROVE_ASSUME(PoolWithinRange, pool_free_i >= -acct_t'(8 * NumCells))
  `EVB_PROVE_ASSUME(CapHeld,
                    !cap_i[AcctW-1] && (cap_i <= acct_t'({CellCountW{1'b1}})) &&
                    (!started_q || cap_steady))
  `EVB_PROVE_ASSUME(SpyCapHeld,
                    !spy_cap_i[AcctW-1] && (spy_cap_i <= acct_t'({CellCountW{1'b1}})) &&
                    (!started_q || spy_cap_steady))

  // Check each account against its cap, and both with the leak against the buffer
  `EVB_PROVE(ChargedIsBothAccounts, charged_o == mon_charged_i + spy_charged_i)
  `EVB_PROVE(ChargedWithinCap, !mon_charged_i[AcctW-1] && (mon_charged_i <= cap_i))
  `EVB_PROVE(SpyChargedWithinCap, !spy_charged_i[AcctW-1] && (spy_charged_i <= spy_cap_i))
  `EVB_PROVE(ChargedAndLeakedWithinBuffer,
             !leaked_o[AcctW-1] && (leaked_o <= acct_t'(NumCells)) &&
             !charged_o[AcctW-1] && (wide_t'(charged_o) + wide_t'(leaked_o) <= wide_t'(NumCells)))

  // Bound each stage of the room by the accounts, which the induction needs. A term may exceed
  // the free cells by the charges and holds it has not seen yet.
  wide_t accounts;
  wide_t charged;
  wide_t [2:0] history;
  acct_t room_max;
  wide_t debit_max;
  assign debit_max = wide_t'(room_max) + wide_t'(2 * NumCells);
  assign room_max = acct_t'({CellCountW{1'b1}});
  assign accounts = wide_t'(charged_o) + wide_t'(leaked_o);
  assign charged  = wide_t'(charged_o);
  assign history  = {wide_t'(charge_history_i[2]), wide_t'(charge_history_i[1]),
                     wide_t'(charge_history_i[0])};

  `EVB_PROVE(PendingChargesSummed,
             pending_charge_i == charge_history_i[0] + charge_history_i[1] + charge_history_i[2])
  `EVB_PROVE(HistoryWithinRoom,
             !charge_history_i[0][AcctW-1] && !charge_history_i[1][AcctW-1] &&
             !charge_history_i[2][AcctW-1] && (charge_history_i[0] <= room_max) &&
             (charge_history_i[1] <= room_max) && (charge_history_i[2] <= room_max))
  `EVB_PROVE(TakenWithinBuffer,
             !taken_q[0][AcctW-1] && !taken_q[1][AcctW-1] && !taken_q[2][AcctW-1] &&
             (taken_q[0] <= acct_t'(NumCells)) && (taken_q[1] <= acct_t'(NumCells)) &&
             (taken_q[2] <= acct_t'(NumCells)) && !charged_last_q[AcctW-1] &&
             (charged_last_q <= acct_t'(NumCells)))
  `EVB_PROVE(AccountsSinceLast, accounts <= wide_t'(taken_q[0]) + history[0])
  `EVB_PROVE(AccountsSinceTwo, accounts <= wide_t'(taken_q[1]) + history[0] + history[1])
  `EVB_PROVE(AccountsSinceThree,
             accounts <= wide_t'(taken_q[2]) + history[0] + history[1] + history[2])
  `EVB_PROVE(ChargedSinceLast, charged <= wide_t'(charged_last_q) + history[0])
  `EVB_PROVE(HoldersSinceLast,
             (wide_t'(mon_charged_i) <= wide_t'(mon_last_q) + history[0]) &&
             (wide_t'(spy_charged_i) <= wide_t'(spy_last_q) + history[0]))
  `EVB_PROVE(DebitsCoverCharges,
             (wide_t'(step_cells_i) >= history[0]) &&
             (wide_t'(recent_cells_i) >= history[0] + history[1]) &&
             (wide_t'(step_cells_i) <= debit_max) && (wide_t'(recent_cells_i) <= 2 * debit_max))
  `EVB_PROVE(TermsInRange,
             (cap_room_i >= -acct_t'(NumCells)) && (cap_room_i <= room_max) &&
             (room_base_i >= -acct_t'(NumCells)) && (room_base_i <= room_max) &&
             (spy_cap_room_i >= -acct_t'(NumCells)) && (spy_cap_room_i <= room_max) &&
             (spy_room_base_i >= -acct_t'(NumCells)) && (spy_room_base_i <= room_max))
  `EVB_PROVE(CapTermBound,
             !cap_steady ||
             (wide_t'(cap_room_i) + wide_t'(mon_charged_i) <= wide_t'(cap_i) + history[0]))
  `EVB_PROVE(SpyCapTermBound,
             !spy_cap_steady ||
             (wide_t'(spy_cap_room_i) + wide_t'(spy_charged_i) <= wide_t'(spy_cap_i) + history[0]))
  `EVB_PROVE(PoolTermBound, wide_t'(pool_room_i) + accounts <= wide_t'(NumCells) + history[0])
  `EVB_PROVE(BaseWithinCap,
             !cap_steady || (room_base_i <= 0) ||
             (wide_t'(room_base_i) + wide_t'(mon_charged_i) <=
              wide_t'(cap_i) + wide_t'(recent_cells_i)))
  `EVB_PROVE(SpyBaseWithinCap,
             !spy_cap_steady || (spy_room_base_i <= 0) ||
             (wide_t'(spy_room_base_i) + wide_t'(spy_charged_i) <=
              wide_t'(spy_cap_i) + wide_t'(recent_cells_i)))
  `EVB_PROVE(BaseWithinPool,
             (room_base_i <= 0) ||
             (wide_t'(room_base_i) + accounts <= wide_t'(NumCells) + wide_t'(recent_cells_i)))
  `EVB_PROVE(SpyBaseWithinPool,
             (spy_room_base_i <= 0) ||
             (wide_t'(spy_room_base_i) + accounts <= wide_t'(NumCells) + wide_t'(recent_cells_i)))
  `EVB_PROVE(RoomWithinAccounts,
             !room_i[AcctW-1] && (wide_t'(room_i) + accounts <= wide_t'(NumCells)))
  `EVB_PROVE(SpyRoomWithinAccounts,
             !spy_room_i[AcctW-1] && (wide_t'(spy_room_i) + accounts <= wide_t'(NumCells)))
  `EVB_PROVE(RoomWithinCap,
             !cap_steady || (wide_t'(room_i) + wide_t'(mon_charged_i) <= wide_t'(cap_i)))
  `EVB_PROVE(SpyRoomWithinCap,
             !spy_cap_steady || (wide_t'(spy_room_i) + wide_t'(spy_charged_i) <= wide_t'(spy_cap_i)))

  // Reach the charges of both holders and their returns in one cycle
  `EVB_PROVE_COVER(CoverSpyAndCopyCharges, spy_charge_valid_i && (mon_charge_valid_i != '0))
  `EVB_PROVE_COVER(CoverBothReturns, mon_return_valid_i && spy_return_valid_i)

endmodule
