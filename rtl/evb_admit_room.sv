// Charge accounts and rooms

`include "evb_assert.svh"

module evb_admit_room
  import evb_pkg::*;
#(
    parameter int unsigned AcctW = CellCountW + 6
) (
    input logic clk_i,
    input logic rst_ni,
    // The rooms read only the BUSY levels and the class kinds
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic reinit_i,
    input logic cfg_valid_i,
    input logic cfg_changed_i,
    input logic settling_i,

    // Admission state
    input logic signed [     AcctW-1:0] cap_i,
    input logic signed [     AcctW-1:0] spy_cap_i,
    input logic signed [     AcctW-1:0] pool_free_i,
    input logic signed [     AcctW-1:0] pending_holds_i,
    input logic signed [     AcctW-1:0] hold_cells_i,
    input cell_count_t [NumClasses-1:0] reservable_i,

    // Charges, returns and leaked cells
    input logic        [NumCommitSlots-1:0] mon_charge_valid_i,
    input cell_count_t [NumCommitSlots-1:0] mon_charge_cells_i,
    input logic                             mon_return_valid_i,
    input cell_count_t                      mon_return_cells_i,
    input logic                             spy_charge_valid_i,
    input cell_count_t                      spy_charge_cells_i,
    input logic                             spy_return_valid_i,
    input cell_count_t                      spy_return_cells_i,
    input cell_count_t                      hold_leak_cells_i,

    // Accounts and rooms
    output logic signed [AcctW-1:0] charged_o,
    output logic signed [AcctW-1:0] leaked_o,
    output cell_count_t             mon_charged_o,
    output cell_count_t             spy_charged_o,
    output logic                    blackout_o,
    output logic                    blackout_end_o,
    output cell_count_t             mon_room_o,
    output cell_count_t             spy_room_o
);

  localparam int unsigned ChargeWindow = 3;
  localparam int unsigned NumMonSets = 1 << NumCommitSlots;
  localparam int unsigned SpySlot = NumCommitSlots;
  localparam int unsigned NumChargeSets = 2 * NumMonSets;
  localparam int unsigned DebitWindow = 9;
  localparam int unsigned RoomSettle = 16;
  localparam int unsigned RoomSettleW = $clog2(RoomSettle + 1);
  localparam int unsigned ShiftW = 2;
  localparam int unsigned NumPairs = NumClasses / 2;

  typedef logic signed [AcctW-1:0] acct_t;
  typedef logic [ShiftW-1:0] shift_t;

  // Charge and leak accounts
  logic        [        SpySlot:0] charge_valid;
  logic                            charge_any;
  acct_t       [   NumMonSets-1:0] mon_option;
  acct_t       [NumChargeSets-1:0] charge_option;
  acct_t       [NumChargeSets-1:0] room_option;
  acct_t       [NumChargeSets-1:0] spy_room_option;
  acct_t                           room_less_holds;
  acct_t                           spy_room_less_holds;
  acct_t                           mon_charge_now;
  acct_t                           spy_charge_now;
  acct_t                           charge_now;
  acct_t                           mon_return_now;
  acct_t                           spy_return_now;
  acct_t                           return_now;
  logic                            return_any;
  acct_t                           leak_now;
  acct_t                           charged_q;
  acct_t                           leaked_q;
  acct_t                           mon_charged_q;
  acct_t                           spy_charged_q;
  logic        [ ChargeWindow-1:0] charge_seen_q;
  acct_t       [ ChargeWindow-1:0] charge_history_q;
  acct_t                           pending_charge_q;
  logic                            blackout;
  logic                            blackout_q;

  // Level copies
  cell_count_t                     xoff_q;
  cell_count_t                     headroom_q;
  acct_t                           need_q;
  acct_t                           xon_q;
  logic        [   NumClasses-1:0] watched_q;
  logic                            any_watched_q;
  shift_t      [   NumClasses-1:0] shift_q;
  logic                            levels_changed;
  logic        [  RoomSettleW-1:0] room_settle_q;

  // Mirror of BUSY cause 0
  logic        [   NumClasses-1:0] class_low;
  logic        [   NumClasses-1:0] class_high;
  logic                            space_busy_d;
  logic                            space_busy_q;

  // Headroom term
  acct_t       [   NumClasses-1:0] slack_q;
  acct_t       [   NumClasses-1:0] term_q;
  acct_t       [     NumPairs-1:0] term_pair_q;
  acct_t                           term_min_q;
  acct_t                           headroom_room_q;
  acct_t                           debit_now;
  acct_t       [NumChargeSets-1:0] charged_option;
  acct_t       [NumChargeSets-1:0] pending_option;
  acct_t       [NumChargeSets-1:0] debit_option;
  acct_t       [NumChargeSets-1:0] recent_option;
  acct_t                           spy_charged_less;
  acct_t                           spy_charged_more;
  acct_t       [  DebitWindow-1:0] debit_history_q;
  acct_t                           pending_debit_q;

  // Rooms
  acct_t                           step_cells_q;
  acct_t                           recent_cells_q;
  acct_t                           cap_room_q;
  acct_t                           spy_cap_room_q;
  acct_t                           pool_room_q;
  acct_t                           room_base_q;
  acct_t                           spy_room_base_q;
  logic                            room_closed;
  acct_t                           room_d;
  acct_t                           room_q;
  acct_t                           spy_room_d;
  acct_t                           spy_room_q;

  // Sum the charges of this cycle and take the returns and their leak
  // The charge cells arrive ahead of their valid bits, which the monitor and
  // the spy decide on the rooms of this cycle. So the sum of each set of valid
  // bits is built first and the valid bits select one, here and in the rooms
  // below. The spy's bit is the top bit of a set.
  assign charge_valid = {spy_charge_valid_i, mon_charge_valid_i};
  assign charge_any   = (charge_valid != '0);
  assign return_any   = mon_return_valid_i || spy_return_valid_i;

  always_comb begin
    for (int unsigned v = 0; v < NumMonSets; v++) begin
      mon_option[v] = '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (v[s]) begin
          mon_option[v] = mon_option[v] + acct_t'(mon_charge_cells_i[s]);
        end
      end
    end
    for (int unsigned v = 0; v < NumChargeSets; v++) begin
      charge_option[v] = mon_option[v%NumMonSets];
      if (v[SpySlot]) begin
        charge_option[v] = charge_option[v] + acct_t'(spy_charge_cells_i);
      end
    end
    mon_charge_now = mon_option[mon_charge_valid_i];
    spy_charge_now = spy_charge_valid_i ? acct_t'(spy_charge_cells_i) : '0;
    charge_now     = charge_option[charge_valid];
    mon_return_now = mon_return_valid_i ? acct_t'(mon_return_cells_i) : '0;
    spy_return_now = spy_return_valid_i ? acct_t'(spy_return_cells_i) : '0;
    return_now     = mon_return_now + spy_return_now;
    leak_now       = return_any ? acct_t'(hold_leak_cells_i) : '0;
  end

  // Build each next count for every set of valid bits, so that the late
  // valid bits of the spy only select among finished sums
  always_comb begin
    for (int unsigned v = 0; v < NumChargeSets; v++) begin
      charged_option[v] = charged_q - return_now + charge_option[v];
      pending_option[v] = pending_charge_q - charge_history_q[ChargeWindow-1] + charge_option[v];
      debit_option[v]   = charge_option[v] + (hold_cells_i <<< 1);
      recent_option[v]  = debit_option[v] + step_cells_q;
    end
    spy_charged_less = spy_charged_q - spy_return_now;
    spy_charged_more = spy_charged_less + acct_t'(spy_charge_cells_i);
  end

  // Count the charged and the leaked cells
  // The charge count is the total of both holders, which admission takes.
  // The leaked cells stay out of the shared pool until the sweep at the next
  // drain, which is the reinit that clears them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
      leaked_q  <= '0;
    end else if (reinit_i) begin
      charged_q <= '0;
      leaked_q  <= '0;
    end else begin
      charged_q <= charged_option[charge_valid];
      leaked_q  <= leaked_q + leak_now;
    end
  end

  // Count the charges of each holder against its cap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_charged_q <= '0;
      spy_charged_q <= '0;
    end else if (reinit_i) begin
      mon_charged_q <= '0;
      spy_charged_q <= '0;
    end else begin
      mon_charged_q <= mon_charged_q + mon_charge_now - mon_return_now;
      spy_charged_q <= spy_charge_valid_i ? spy_charged_more : spy_charged_less;
    end
  end

  // Track the charges that stage 4 does not see yet
  // Stage 4 takes the charge count three cycles after it moves, so the last
  // three charges and the one of this cycle are in flight.
  assign blackout = charge_any || (charge_seen_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_seen_q    <= '0;
      charge_history_q <= '0;
      pending_charge_q <= '0;
      blackout_q       <= 1'b0;
    end else begin
      charge_seen_q    <= {charge_seen_q[ChargeWindow-2:0], charge_any};
      charge_history_q <= {charge_history_q[ChargeWindow-2:0], charge_now};
      pending_charge_q <= pending_option[charge_valid];
      blackout_q       <= blackout;
    end
  end

  // Copy the BUSY levels and the watched classes
  // The sum and the watched flags are registered as BUSY registers them, so
  // the mirror below steps exactly with cause 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q        <= '0;
      headroom_q    <= '0;
      need_q        <= '0;
      xon_q         <= '0;
      watched_q     <= '0;
      any_watched_q <= 1'b0;
      shift_q       <= '0;
    end else begin
      xoff_q     <= cfg_i.xoff_cells;
      headroom_q <= cfg_i.headroom_cells;
      need_q     <= acct_t'(cfg_i.xoff_cells) + acct_t'(cfg_i.headroom_cells);
      xon_q      <= acct_t'(cfg_i.xon_cells);
      for (int c = 0; c < NumClasses; c++) begin
        watched_q[c] <= cfg_i.cls[c].lossless && (cfg_i.cls[c].expected_enabled != '0);
        shift_q[c]   <= cfg_i.cls[c].alpha_log2[2] ? '0 : shift_t'(cfg_i.cls[c].alpha_log2);
      end
      any_watched_q <= (watched_q != '0);
    end
  end

  // Keep the room closed until new levels have passed the headroom pipeline
  always_comb begin
    levels_changed = cfg_changed_i || (xoff_q != cfg_i.xoff_cells) ||
        (headroom_q != cfg_i.headroom_cells) || (xon_q != acct_t'(cfg_i.xon_cells));
    for (int c = 0; c < NumClasses; c++) begin
      if ((watched_q[c] != (cfg_i.cls[c].lossless && (cfg_i.cls[c].expected_enabled != '0))) ||
          (shift_q[c] != (cfg_i.cls[c].alpha_log2[2] ? '0 : shift_t'(cfg_i.cls[c].alpha_log2))))
      begin
        levels_changed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_settle_q <= RoomSettleW'(RoomSettle);
    end else if (levels_changed) begin
      room_settle_q <= RoomSettleW'(RoomSettle);
    end else if (room_settle_q != '0) begin
      room_settle_q <= room_settle_q - 1'b1;
    end
  end

  // Step a copy of BUSY cause 0 on the same reservable counts
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_low[c]  = watched_q[c] && (acct_t'(reservable_i[c]) < need_q);
      class_high[c] = !watched_q[c] || (acct_t'(reservable_i[c]) > xon_q);
    end
    space_busy_d = space_busy_q ? !(&class_high) : (|class_low);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_busy_q <= 1'b0;
    end else begin
      space_busy_q <= space_busy_d;
    end
  end

  // Headroom stage 1: reservable cells above the BUSY level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        slack_q[c] <= acct_t'(reservable_i[c]) - need_q;
      end
    end
  end

  // Headroom stage 2: scale the slack down by alpha
  // A charge lowers the free shared cells by its size and the threshold room
  // of a class by its size times alpha, so the slack of a class with alpha
  // above one covers only a fraction of it. A class that BUSY does not watch
  // gives the whole buffer, which never limits the room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (!watched_q[c]) begin
          term_q[c] <= acct_t'(NumCells);
        end else if (slack_q[c][AcctW-1]) begin
          term_q[c] <= '0;
        end else begin
          term_q[c] <= slack_q[c] >>> shift_q[c];
        end
      end
    end
  end

  // Headroom stages 3 and 4: smallest term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_pair_q <= '0;
      term_min_q  <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        term_pair_q[p] <= (term_q[2*p] < term_q[2*p+1]) ? term_q[2*p] : term_q[2*p+1];
      end
      term_min_q <= (term_pair_q[0] < term_pair_q[1]) ? term_pair_q[0] : term_pair_q[1];
    end
  end

  // Keep the debits of the last cycles that the headroom term does not see
  // A hold can lower the reservable count of its own class by its size in the
  // reserve and again in the threshold, so holds count twice here. The window
  // reaches back to the oldest hold the reservable count has not taken.
  assign debit_now = charge_now + (hold_cells_i <<< 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_cells_q    <= '0;
      recent_cells_q  <= '0;
      debit_history_q <= '0;
      pending_debit_q <= '0;
    end else begin
      step_cells_q    <= debit_option[charge_valid];
      recent_cells_q  <= recent_option[charge_valid];
      debit_history_q <= {debit_history_q[DebitWindow-2:0], step_cells_q};
      pending_debit_q <= pending_debit_q + step_cells_q - debit_history_q[DebitWindow-1];
    end
  end

  // Headroom stage 5: take out the debits up to two cycles back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headroom_room_q <= '0;
    end else if (!any_watched_q) begin
      headroom_room_q <= acct_t'(NumCells);
    end else begin
      headroom_room_q <= term_min_q - pending_debit_q - step_cells_q;
    end
  end

  // Rooms for charges, first the caps and the pool apart
  // Every term starts from the state of two cycles back. The pool term
  // already sets aside two of the largest events, for the open that holds in
  // the next cycle and the open the table may decide then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_room_q     <= '0;
      spy_cap_room_q <= '0;
      pool_room_q    <= '0;
    end else begin
      cap_room_q     <= cap_i - mon_charged_q;
      spy_cap_room_q <= spy_cap_i - spy_charged_q;
      pool_room_q    <= pool_free_i - pending_holds_i - pending_charge_q;
    end
  end

  // Take the smallest term of each room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_base_q     <= '0;
      spy_room_base_q <= '0;
    end else begin
      logic cap_below_pool;
      logic cap_below_headroom;
      logic spy_below_pool;
      logic spy_below_headroom;
      logic pool_below_headroom;
      cap_below_pool      = cap_room_q <= pool_room_q;
      cap_below_headroom  = cap_room_q <= headroom_room_q;
      spy_below_pool      = spy_cap_room_q <= pool_room_q;
      spy_below_headroom  = spy_cap_room_q <= headroom_room_q;
      pool_below_headroom = pool_room_q <= headroom_room_q;
      if (pool_room_q[AcctW-1] || headroom_room_q[AcctW-1]) begin
        room_base_q <= '0;
      end else if (cap_below_pool && cap_below_headroom) begin
        room_base_q <= cap_room_q;
      end else if (!cap_below_pool && pool_below_headroom) begin
        room_base_q <= pool_room_q;
      end else begin
        room_base_q <= headroom_room_q;
      end
      if (pool_room_q[AcctW-1] || headroom_room_q[AcctW-1]) begin
        spy_room_base_q <= '0;
      end else if (spy_below_pool && spy_below_headroom) begin
        spy_room_base_q <= spy_cap_room_q;
      end else if (!spy_below_pool && pool_below_headroom) begin
        spy_room_base_q <= pool_room_q;
      end else begin
        spy_room_base_q <= headroom_room_q;
      end
    end
  end

  // Take out what moved since and register the rooms
  // Each room takes out every charge of this cycle, of either holder, so
  // neither room of the next cycle counts cells that the other holder took.
  // The rooms close in the cycle in which cause 0 rises, so no charge is
  // raised while it is asserted.
  assign room_closed = !cfg_valid_i || cfg_changed_i || settling_i || (room_settle_q != '0) ||
      reinit_i || space_busy_d;

  always_comb begin
    room_less_holds     = room_base_q - recent_cells_q - (hold_cells_i <<< 1);
    spy_room_less_holds = spy_room_base_q - recent_cells_q - (hold_cells_i <<< 1);
    for (int unsigned v = 0; v < NumChargeSets; v++) begin
      room_option[v]     = room_less_holds - charge_option[v];
      spy_room_option[v] = spy_room_less_holds - charge_option[v];
    end
    room_d     = room_option[charge_valid];
    spy_room_d = spy_room_option[charge_valid];
    if (room_d[AcctW-1] || room_closed) begin
      room_d = '0;
    end
    if (spy_room_d[AcctW-1] || room_closed) begin
      spy_room_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q     <= '0;
      spy_room_q <= '0;
    end else begin
      room_q     <= room_d;
      spy_room_q <= spy_room_d;
    end
  end

  assign charged_o      = charged_q;
  assign leaked_o       = leaked_q;
  assign mon_charged_o  = cell_count_t'(mon_charged_q);
  assign spy_charged_o  = cell_count_t'(spy_charged_q);
  assign blackout_o     = blackout;
  assign blackout_end_o = blackout_q && !blackout;
  assign mon_room_o     = cell_count_t'(room_q);
  assign spy_room_o     = cell_count_t'(spy_room_q);

  // Check the accounts and the rooms
  `EVB_ASSERT(ChargedNeverNegative,
              !charged_q[AcctW-1] && !mon_charged_q[AcctW-1] && !spy_charged_q[AcctW-1])
  `EVB_ASSERT(ChargedIsBothAccounts, charged_q == mon_charged_q + spy_charged_q)
  `EVB_ASSERT(LeakedWithinBuffer, !leaked_q[AcctW-1] && (leaked_q <= acct_t'(NumCells)))
  `EVB_ASSERT(ChargesWithinCap, cfg_valid_i && !settling_i |-> mon_charged_q <= cap_i)
  `EVB_ASSERT(SpyChargesWithinCap, cfg_valid_i && !settling_i |-> spy_charged_q <= spy_cap_i)
  `EVB_ASSERT(RoomWithinCap, (room_q != '0) |-> room_q <= cap_i - mon_charged_q)
  `EVB_ASSERT(SpyRoomWithinCap, (spy_room_q != '0) |-> spy_room_q <= spy_cap_i - spy_charged_q)
  `EVB_ASSERT(ChargesWithinRoom, mon_charge_now <= room_q)
  `EVB_ASSERT(SpyChargeWithinRoom, spy_charge_valid_i |-> charge_now <= spy_room_q)
  `EVB_ASSERT(ReturnWithinCharges, mon_return_now <= mon_charged_q + mon_charge_now)
  `EVB_ASSERT(SpyReturnWithinCharges, spy_return_now <= spy_charged_q + spy_charge_now)
  `EVB_ASSERT(LeakOnlyWithReturn, !return_any |-> (hold_leak_cells_i == '0))
  `EVB_ASSERT(LeakWithinReturn, return_any |-> (acct_t'(hold_leak_cells_i) <= return_now))
  `EVB_ASSERT(NoRoomWhileSpaceBusy, space_busy_q |-> (room_q == '0) && (spy_room_q == '0))
  `EVB_ASSERT_KNOWN(ChargesKnown, {mon_charge_valid_i, mon_return_valid_i, spy_charge_valid_i,
                                   spy_return_valid_i})
  `EVB_ASSERT_KNOWN(RoomKnown, {mon_room_o, spy_room_o, charged_o, leaked_o, mon_charged_o,
                                spy_charged_o, blackout_o})
  `EVB_COVER(ChargeRoomCapped,
             (cap_room_q <= pool_room_q) && (cap_room_q <= headroom_room_q) && (room_q != '0))
  `EVB_COVER(ChargeRoomPoolBound,
             (pool_room_q < cap_room_q) && (pool_room_q < headroom_room_q) && (room_q != '0))
  `EVB_COVER(
      ChargeRoomHeadroomBound,
      any_watched_q && (headroom_room_q < cap_room_q) && (headroom_room_q < pool_room_q) && (room_q != '0))
  `EVB_COVER(
      SpyRoomCapped,
      (spy_cap_room_q <= pool_room_q) && (spy_cap_room_q <= headroom_room_q) && (spy_room_q != '0))
  `EVB_COVER(
      SpyRoomPoolBound,
      (pool_room_q < spy_cap_room_q) && (pool_room_q < headroom_room_q) && (spy_room_q != '0))
  `EVB_COVER(
      SpyRoomHeadroomBound,
      any_watched_q && (headroom_room_q < spy_cap_room_q) && (headroom_room_q < pool_room_q) && (spy_room_q != '0))
  `EVB_COVER(RoomHeldBySpaceBusy, space_busy_q && any_watched_q && (class_low == '0))
  `EVB_COVER(TwoChargesInOneCycle, mon_charge_valid_i == '1)
  `EVB_COVER(SpyAndCopyCharges, spy_charge_valid_i && (mon_charge_valid_i != '0))
  `EVB_COVER(SpyAndTwoCopyCharges, charge_valid == '1)
  `EVB_COVER(BothReturnsInOneCycle, mon_return_valid_i && spy_return_valid_i)
  `EVB_COVER(LeakWithReturn, return_any && (hold_leak_cells_i != '0))
  `EVB_COVER(LeakWithBothReturns,
             mon_return_valid_i && spy_return_valid_i && (hold_leak_cells_i != '0))
  `EVB_ASSERT_INIT(EvenClasses, NumClasses == 2 * NumPairs)
  `EVB_ASSERT(RoomOptionTakesDebit,
              room_option[charge_valid] == room_base_q - recent_cells_q - debit_now)
  `EVB_ASSERT(SpyRoomOptionTakesDebit,
              spy_room_option[charge_valid] == spy_room_base_q - recent_cells_q - debit_now)

endmodule
