// Deficit round robin of one destination

`include "evb_assert.svh"

module evb_drr
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Quantum per class in bytes
    input logic [NumClasses-1:0][15:0] quantum_i,

    // Queue state of the destination's classes
    input logic [NumClasses-1:0] ready_i,
    input logic [NumClasses-1:0] occupied_i,
    input logic [NumClasses-1:0] owed_i,
    input logic                  free_i,

    // The monitor queue, a further contender where the destination is the monitoring one
    input logic [15:0] mon_quantum_i,
    input logic        mon_ready_i,
    input logic        mon_occupied_i,
    input logic        mon_owed_i,

    // The pick was taken this cycle
    input logic grant_i,

    // Bytes of a finished event, charged to its class or to the monitor queue
    input logic         charge_valid_i,
    input class_t       charge_cls_i,
    input logic         charge_mon_i,
    input event_bytes_t charge_bytes_i,

    // Class to send next, or the monitor queue
    output logic   pick_valid_o,
    output class_t pick_cls_o,
    output logic   pick_mon_o
);

  localparam int unsigned QuantumW = 16;
  localparam int unsigned ShiftMax = 10;
  localparam int unsigned ShiftW = $clog2(ShiftMax + 1);
  localparam int unsigned DeficitW = QuantumW + ShiftMax + 2;
  localparam int unsigned MaxOwed = 2;
  localparam int unsigned NumContenders = NumClasses + 1;
  localparam int unsigned ContenderW = $clog2(NumContenders);
  localparam int unsigned MonContender = NumClasses;

  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic [ContenderW-1:0] contender_t;

  deficit_t [NumContenders-1:0] balance_q;
  deficit_t [NumContenders-1:0] balance_d;
  deficit_t [NumContenders-1:0] charged;
  deficit_t [NumContenders-1:0] refilled;
  deficit_t [NumContenders-1:0] refilled_plain;
  deficit_t [NumContenders-1:0] refilled_wide;
  deficit_t [NumContenders-1:0] charge_amount;
  logic [NumContenders-1:0] ready;
  logic [NumContenders-1:0] unused_q;
  logic [NumContenders-1:0] positive;
  logic [NumContenders-1:0] eligible;
  logic [NumContenders-1:0] eligible_after;
  logic [NumContenders-1:0] after_q;
  logic [NumContenders-1:0] after_d;
  logic [ShiftW-1:0] shift_q;
  contender_t pick;
  contender_t charge_index;
  logic pick_found;
  logic refill;
  logic [NumContenders-1:0][QuantumW-1:0] quantum;
  deficit_t [NumContenders-1:0] credit_d;
  deficit_t [NumContenders-1:0] credit_q;
  deficit_t [NumContenders-1:0] credit;
  logic granted_q;
  logic widened_q;
  logic widen;

  // Treat a zero quantum as one byte so a contender cannot starve
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      quantum[c] = (quantum_i[c] == '0) ? QuantumW'(1) : quantum_i[c];
    end
    quantum[MonContender] = (mon_quantum_i == '0) ? QuantumW'(1) : mon_quantum_i;
  end

  assign ready = {mon_ready_i, ready_i};
  assign charge_index = charge_mon_i ? contender_t'(MonContender) : contender_t'(charge_cls_i);

  // A contender may send while its deficit is above zero. Each balance holds its deficit less
  // one, so the test is the sign bit alone and needs no compare of the whole word.
  always_comb begin
    for (int unsigned c = 0; c < NumContenders; c++) begin
      positive[c] = !balance_q[c][DeficitW-1];
    end
  end

  assign eligible = ready & positive;
  assign eligible_after = eligible & after_q;

  // Keep serving the current contender while it is eligible, then move round. The mask marks
  // the contenders at or after the last pick, so the lowest eligible one in it comes first.
  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int c = NumContenders - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        pick = contender_t'(c);
        pick_found = 1'b1;
      end
    end
    for (int c = NumContenders - 1; c >= 0; c--) begin
      if (eligible_after[c]) begin
        pick = contender_t'(c);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumContenders; c++) begin
      after_d[c] = contender_t'(c) >= pick;
    end
  end

  // Start a new round when every ready class has spent its deficit. Rounds
  // that follow without a send double the credit, so a lone class with a small
  // quantum and large events does not idle for many refill cycles. Every ready
  // class gets the same number of rounds, which keeps the shares. No round
  // starts in the cycle after a grant, while the credit register still holds
  // the shift from before the grant.
  assign refill = free_i && (ready != '0) && (eligible == '0) && !granted_q;
  assign widen  = refill && (shift_q != ShiftW'(ShiftMax));

  // Keep each class's credit, its quantum shifted by the rounds without a
  // send, in a register that trails the shift by one cycle, so the late grant
  // never reaches the credit registers. A flag of the last cycle's widening
  // doubles the register at the refill.
  always_comb begin
    for (int unsigned c = 0; c < NumContenders; c++) begin
      credit_d[c] = deficit_t'(quantum[c]) <<< shift_q;
      credit[c]   = widened_q ? (credit_q[c] <<< 1) : credit_q[c];
    end
  end

  // Register whether each contender is empty and owes nothing, which takes the queue occupancy
  // off the deficit path. A contender taken in cycle t is still occupied in t and owes from t + 1,
  // so the late flag never clears a deficit that a send in flight will be charged to.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_q <= '0;
    end else begin
      unused_q <= ~{mon_occupied_i, occupied_i} & ~{mon_owed_i, owed_i};
    end
  end

  // Build the charged and the refilled balance ahead of the refill, which picks one
  // The refilled balance is one three-input sum for each credit, plain and doubled, so the late
  // widening flag only selects and no adder follows another.
  always_comb begin
    for (int unsigned c = 0; c < NumContenders; c++) begin
      charge_amount[c] = (charge_valid_i && (charge_index == contender_t'(c))) ?
          deficit_t'(charge_bytes_i) : '0;
      charged[c] = balance_q[c] - charge_amount[c];
      refilled_plain[c] = balance_q[c] + credit_q[c] - charge_amount[c];
      refilled_wide[c] = balance_q[c] + (credit_q[c] <<< 1) - charge_amount[c];
      refilled[c] = widened_q ? refilled_wide[c] : refilled_plain[c];
      if (refill && ready[c]) begin
        balance_d[c] = refilled[c];
      end else if (refill && unused_q[c] && positive[c]) begin
        balance_d[c] = '1;
      end else begin
        balance_d[c] = charged[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '1;
      credit_q  <= '0;
      granted_q <= 1'b1;
      widened_q <= 1'b0;
      shift_q   <= '0;
      after_q   <= '1;
    end else begin
      balance_q <= balance_d;
      credit_q  <= credit_d;
      granted_q <= grant_i;
      widened_q <= widen;
      if (grant_i) begin
        after_q <= after_d;
        shift_q <= '0;
      end else if (widen) begin
        shift_q <= shift_q + 1'b1;
      end
    end
  end

  assign pick_valid_o = free_i && pick_found && (pick != contender_t'(MonContender));
  assign pick_mon_o   = free_i && pick_found && (pick == contender_t'(MonContender));
  assign pick_cls_o   = class_t'(pick);

  // Check the deficits stay in range
  for (genvar c = 0; c < NumContenders; c++) begin : gen_range
    `EVB_ASSERT(DeficitAboveFloor, balance_q[c] >= -(deficit_t'(MaxOwed) <<< EventBytesW))
  end
  `EVB_ASSERT(GrantOnlyOnPick, grant_i |-> pick_valid_o || pick_mon_o)
  `EVB_ASSERT(MonChargeOnlyCopy, charge_valid_i && charge_mon_i |-> mon_owed_i)
  for (genvar c = 0; c < NumContenders; c++) begin : gen_credit
    `EVB_ASSERT(CreditMatchesShift, refill |-> credit[c] == (deficit_t'(quantum[c]) <<< shift_q))
  end
  `EVB_ASSERT(NoRefillOnGrant, !(grant_i && refill))
  `EVB_ASSERT(NoRefillAfterGrant, granted_q |-> !refill)
  `EVB_ASSERT_KNOWN(PickKnown, {pick_valid_o, pick_mon_o, pick_cls_o})
  `EVB_ASSERT_INIT(WideEnough, DeficitW > EventBytesW + $clog2(MaxOwed) + 1)

endmodule
