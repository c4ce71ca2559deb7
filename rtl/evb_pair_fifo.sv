// Two-lane flop FIFO

`include "evb_assert.svh"

module evb_pair_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned Lanes = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane 1 pushes only with lane 0, behind it
    input  logic [Lanes-1:0]            push_valid_i,
    output logic [Lanes-1:0]            push_ready_o,
    input  logic [Lanes-1:0][Width-1:0] push_data_i,

    // Lane 0 is the head and lane 1 the entry behind it
    output logic [Lanes-1:0]            pop_valid_o,
    input  logic [Lanes-1:0]            pop_ready_i,
    output logic [Lanes-1:0][Width-1:0] pop_data_o,

    output logic [CountWidth-1:0] count_o,
    output logic                  empty_o
);

  logic [Depth-1:0][Width-1:0] storage_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] read_next;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic [Lanes-1:0] push_ready_q;
  logic [Lanes-1:0] pop_valid_q;
  logic [CountWidth-1:0] pushes;
  logic [CountWidth-1:0] pops;

  // Count the transfers of this cycle
  assign pushes = CountWidth'(push_valid_i[0] && push_ready_o[0]) +
      CountWidth'(push_valid_i[0] && push_valid_i[1] && push_ready_o[1]);
  assign pops = CountWidth'(pop_ready_i[0] && pop_valid_q[0]) +
      CountWidth'(pop_ready_i[0] && pop_ready_i[1] && pop_valid_q[1]);
  assign count_d = count_q + pushes - pops;

  // Keep the pointers, the count and the lane flags as registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      push_ready_q    <= '1;
      pop_valid_q     <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + PointerWidth'(pushes);
      read_pointer_q  <= read_pointer_q + PointerWidth'(pops);
      count_q         <= count_d;
      push_ready_q[0] <= count_d < CountWidth'(Depth);
      push_ready_q[1] <= count_d < CountWidth'(Depth - 1);
      pop_valid_q[0]  <= count_d >= CountWidth'(1);
      pop_valid_q[1]  <= count_d >= CountWidth'(2);
    end
  end

  // Write the entries without reset, since only written entries are read
  always_ff @(posedge clk_i) begin
    if (pushes != '0) begin
      storage_q[write_pointer_q] <= push_data_i[0];
    end
    if (pushes == CountWidth'(2)) begin
      storage_q[write_pointer_q+1'b1] <= push_data_i[1];
    end
  end

  // Offer the two oldest entries
  assign read_next = read_pointer_q + 1'b1;
  assign pop_data_o[0] = storage_q[read_pointer_q];
  assign pop_data_o[1] = storage_q[read_next];
  assign pop_valid_o = pop_valid_q;

  // The reset is the synchronized one, so the gate is a timed flop-to-output
  // path that keeps the port closed exactly while in reset
  /* verilator lint_off SYNCASYNCNET */
  assign push_ready_o = push_ready_q & {Lanes{rst_ni}};
  /* verilator lint_on SYNCASYNCNET */
  assign count_o = count_q;
  assign empty_o = !pop_valid_q[0];

  // Check the lane order, the flags and the fill level
  `EVB_ASSERT(PushLaneOrder, push_valid_i[1] |-> push_valid_i[0])
  `EVB_ASSERT(PopLaneOrder, pop_ready_i[1] |-> pop_ready_i[0])
  `EVB_ASSERT(CountInRange, count_q <= CountWidth'(Depth))
  `EVB_ASSERT(FlagsMatchCount, (pop_valid_q[0] == (count_q >= CountWidth'(1))) &&
                               (pop_valid_q[1] == (count_q >= CountWidth'(2))) &&
                               (push_ready_q[0] == (count_q < CountWidth'(Depth))) &&
                               (push_ready_q[1] == (count_q < CountWidth'(Depth - 1))))
  `EVB_ASSERT(HeadHeldUntilPopped, pop_valid_o[0] && !pop_ready_i[0] |=> $stable(pop_data_o[0]))
  `EVB_ASSERT(NextMovesUpOnOnePop, pop_valid_o[1] && pop_ready_i[0] && !pop_ready_i[1] |=>
                                   pop_data_o[0] == $past(pop_data_o[1]))
  `EVB_ASSERT_KNOWN(ControlKnown, {push_ready_o, pop_valid_o, count_o})
  `EVB_ASSERT_INIT(DepthPowerOfTwo, (Depth >= 2) && ((1 << PointerWidth) == Depth))
  `EVB_ASSERT_INIT(WidthPositive, Width >= 1)

endmodule
