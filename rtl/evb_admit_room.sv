// Monitoring charge room

`include "evb_assert.svh"

module evb_admit_room
  import evb_pkg::*;
#(
    parameter int unsigned AcctW = CellCountW + 6
) (
    input logic clk_i,
    input logic rst_ni,
    // The room reads only the BUSY levels and the class kinds
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic reinit_i,
    input logic cfg_valid_i,
    input logic cfg_changed_i,
    input logic settling_i,

    // Admission state
    input logic signed [     AcctW-1:0] cap_i,
    input logic signed [     AcctW-1:0] pool_free_i,
    input logic signed [     AcctW-1:0] pending_holds_i,
    input logic signed [     AcctW-1:0] hold_cells_i,
    input cell_count_t [NumClasses-1:0] reservable_i,

    // Charges, returns and leaked cells
    input logic        [NumCommitSlots-1:0] mon_charge_valid_i,
    input cell_count_t [NumCommitSlots-1:0] mon_charge_cells_i,
    input logic                             mon_return_valid_i,
    input cell_count_t                      mon_return_cells_i,
    input cell_count_t                      mon_leak_cells_i,

    // Accounts and room
    output logic signed [AcctW-1:0] charged_o,
    output logic signed [AcctW-1:0] leaked_o,
    output logic                    blackout_o,
    output logic                    blackout_end_o,
    output cell_count_t             mon_room_o
);

  localparam int unsigned ChargeWindow = 3;
  localparam int unsigned NumChargeSets = 1 << NumCommitSlots;
  localparam int unsigned DebitWindow = 9;
  localparam int unsigned RoomSettle = 16;
  localparam int unsigned RoomSettleW = $clog2(RoomSettle + 1);
  localparam int unsigned ShiftW = 2;
  localparam int unsigned NumPairs = NumClasses / 2;

  typedef logic signed [AcctW-1:0] acct_t;
  typedef logic [ShiftW-1:0] shift_t;

  // Charge and leak accounts
  acct_t       [NumChargeSets-1:0] charge_option;
  acct_t       [NumChargeSets-1:0] room_option;
  acct_t                           room_less_holds;
  acct_t                           charge_now;
  acct_t                           return_now;
  acct_t                           leak_now;
  acct_t                           charged_q;
  acct_t                           leaked_q;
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
  acct_t       [  DebitWindow-1:0] debit_history_q;
  acct_t                           pending_debit_q;

  // Room
  acct_t                           step_cells_q;
  acct_t                           recent_cells_q;
  acct_t                           cap_room_q;
  acct_t                           pool_room_q;
  acct_t                           room_base_q;
  acct_t                           room_d;
  acct_t                           room_q;

  // Sum the charges of this cycle and take the return and its leak
  // The charge cells arrive ahead of their valid bits, which the monitor
  // decides on the room of this cycle. So the sum of each set of valid bits is
  // built first and the valid bits select one, here and in the room below.
  always_comb begin
    for (int unsigned v = 0; v < NumChargeSets; v++) begin
      charge_option[v] = '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (v[s]) begin
          charge_option[v] = charge_option[v] + acct_t'(mon_charge_cells_i[s]);
        end
      end
    end
    charge_now = charge_option[mon_charge_valid_i];
    return_now = mon_return_valid_i ? acct_t'(mon_return_cells_i) : '0;
    leak_now   = mon_return_valid_i ? acct_t'(mon_leak_cells_i) : '0;
  end

  // Count the charged and the leaked cells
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
      charged_q <= charged_q + charge_now - return_now;
      leaked_q  <= leaked_q + leak_now;
    end
  end

  // Track the charges that stage 4 does not see yet
  // Stage 4 takes the charge count three cycles after it moves, so the last
  // three charges and the one of this cycle are in flight.
  assign blackout = (mon_charge_valid_i != '0) || (charge_seen_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_seen_q    <= '0;
      charge_history_q <= '0;
      pending_charge_q <= '0;
      blackout_q       <= 1'b0;
    end else begin
      charge_seen_q    <= {charge_seen_q[ChargeWindow-2:0], mon_charge_valid_i != '0};
      charge_history_q <= {charge_history_q[ChargeWindow-2:0], charge_now};
      pending_charge_q <= pending_charge_q + charge_now - charge_history_q[ChargeWindow-1];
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
      step_cells_q    <= debit_now;
      recent_cells_q  <= debit_now + step_cells_q;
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

  // Room for charges, first the cap and the pool apart
  // Both terms start from the state of two cycles back. The pool term already
  // sets aside two of the largest events, for the open that holds in the next
  // cycle and the open the table may decide then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_room_q  <= '0;
      pool_room_q <= '0;
    end else begin
      cap_room_q  <= cap_i - charged_q;
      pool_room_q <= pool_free_i - pending_holds_i - pending_charge_q;
    end
  end

  // Take the smallest term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_base_q <= '0;
    end else begin
      logic cap_below_pool;
      logic cap_below_headroom;
      logic pool_below_headroom;
      cap_below_pool      = cap_room_q <= pool_room_q;
      cap_below_headroom  = cap_room_q <= headroom_room_q;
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
    end
  end

  // Take out what moved since and register the room
  // The room closes in the cycle in which cause 0 rises, so no charge is
  // raised while it is asserted.
  always_comb begin
    room_less_holds = room_base_q - recent_cells_q - (hold_cells_i <<< 1);
    for (int unsigned v = 0; v < NumChargeSets; v++) begin
      room_option[v] = room_less_holds - charge_option[v];
    end
    room_d = room_option[mon_charge_valid_i];
    if (room_d[AcctW-1] || !cfg_valid_i || cfg_changed_i || settling_i ||
        (room_settle_q != '0) || reinit_i || space_busy_d) begin
      room_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= room_d;
    end
  end

  assign charged_o      = charged_q;
  assign leaked_o       = leaked_q;
  assign blackout_o     = blackout;
  assign blackout_end_o = blackout_q && !blackout;
  assign mon_room_o     = cell_count_t'(room_q);

  // Check the accounts and the room
  `EVB_ASSERT(ChargedNeverNegative, !charged_q[AcctW-1])
  `EVB_ASSERT(LeakedWithinBuffer, !leaked_q[AcctW-1] && (leaked_q <= acct_t'(NumCells)))
  `EVB_ASSERT(ChargesWithinCap, cfg_valid_i && !settling_i |-> charged_q <= cap_i)
  `EVB_ASSERT(RoomWithinCap, (room_q != '0) |-> room_q <= cap_i - charged_q)
  `EVB_ASSERT(ChargesWithinRoom, charge_now <= room_q)
  `EVB_ASSERT(ReturnWithinCharges, return_now <= charged_q + charge_now)
  `EVB_ASSERT(LeakOnlyWithReturn, !mon_return_valid_i |-> (mon_leak_cells_i == '0))
  `EVB_ASSERT(LeakWithinReturn, mon_return_valid_i |-> (mon_leak_cells_i <= mon_return_cells_i))
  `EVB_ASSERT(NoRoomWhileSpaceBusy, space_busy_q |-> (room_q == '0))
  `EVB_ASSERT_KNOWN(ChargesKnown, {mon_charge_valid_i, mon_return_valid_i})
  `EVB_ASSERT_KNOWN(RoomKnown, {mon_room_o, charged_o, leaked_o, blackout_o})
  `EVB_COVER(ChargeRoomCapped,
             (cap_room_q <= pool_room_q) && (cap_room_q <= headroom_room_q) && (room_q != '0))
  `EVB_COVER(ChargeRoomPoolBound,
             (pool_room_q < cap_room_q) && (pool_room_q < headroom_room_q) && (room_q != '0))
  `EVB_COVER(
      ChargeRoomHeadroomBound,
      any_watched_q && (headroom_room_q < cap_room_q) && (headroom_room_q < pool_room_q) && (room_q != '0))
  `EVB_COVER(RoomHeldBySpaceBusy, space_busy_q && any_watched_q && (class_low == '0))
  `EVB_COVER(TwoChargesInOneCycle, mon_charge_valid_i == '1)
  `EVB_COVER(LeakWithReturn, mon_return_valid_i && (mon_leak_cells_i != '0))
  `EVB_ASSERT_INIT(EvenClasses, NumClasses == 2 * NumPairs)
  `EVB_ASSERT(RoomOptionTakesDebit,
              room_option[mon_charge_valid_i] == room_base_q - recent_cells_q - debit_now)

endmodule
