// Flop FIFO

`include "evb_assert.svh"

module evb_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  full_o,
    output logic                  empty_o
);

  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Depth-1:0][Width-1:0] storage_q;
  logic [PointerWidth-1:0] write_pointer_d;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic full_d;
  logic full_q;
  logic empty_d;
  logic empty_q;
  logic push_ready_q;
  logic [Width-1:0] read_data;
  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_q;
  assign pop  = pop_ready_i && !empty_q;

  // Advance the pointers with an explicit wrap for any depth
  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d  = read_pointer_q;
    if (push) begin
      write_pointer_d = (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
    end
    if (pop) begin
      read_pointer_d = (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // Track the fill level and its flags as registers
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
    full_d  = (count_d == FullCount);
    empty_d = (count_d == '0);
  end

  // Reset ready high so a push offered in the first cycle after reset is
  // taken; the ready output is gated with the reset to stay low before that
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      full_q          <= 1'b0;
      empty_q         <= 1'b1;
      push_ready_q    <= 1'b1;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q  <= read_pointer_d;
      count_q         <= count_d;
      full_q          <= full_d;
      empty_q         <= empty_d;
      push_ready_q    <= !full_d;
    end
  end

  // Write the entry without reset, since only written entries are read. Each
  // entry compares the pointer itself, so no index can fall past the store
  // when the depth is not a power of two.
  for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (push && (write_pointer_q == PointerWidth'(entry))) begin
        storage_q[entry] <= push_data_i;
      end
    end
  end

  // Select the head entry
  always_comb begin
    read_data = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (read_pointer_q == PointerWidth'(entry)) begin
        read_data = storage_q[entry];
      end
    end
  end

  // The reset is the synchronized one, so gating ready with it is a timed
  // flop-to-output path and keeps the port closed exactly while in reset.
  /* verilator lint_off SYNCASYNCNET */
  assign push_ready_o = push_ready_q && rst_ni;
  /* verilator lint_on SYNCASYNCNET */
  assign pop_valid_o  = !empty_q;
  assign pop_data_o   = read_data;
  assign count_o      = count_q;
  assign full_o       = full_q;
  assign empty_o      = empty_q;

  // Check the handshakes and the fill level
  `EVB_ASSERT(NoPushWhenFull, full_q |-> !push_ready_o)
  `EVB_ASSERT(NoPopWhenEmpty, empty_q |-> !pop_valid_o)

  // Check the count range only where the counter can exceed it
  if (Depth < (2 ** CountWidth) - 1) begin : gen_count_range
    `EVB_ASSERT(CountInRange, count_q <= FullCount)
  end

  // Check the pointer range only where a pointer could pass the store
  if (Depth < (2 ** PointerWidth)) begin : gen_pointer_range
    `EVB_ASSERT(PointersInStore, (write_pointer_q <= LastEntry) && (read_pointer_q <= LastEntry))
  end

  `EVB_ASSERT(FlagsMatchCount, (full_q == (count_q == FullCount)) && (empty_q == (count_q == '0)))
  `EVB_ASSERT(CountTracksTransfers, $past(rst_ni) |-> count_q == $past(count_q) + $past(push)
                                    - $past(pop))
  `EVB_ASSERT(HeadHeldUntilPopped, pop_valid_o && !pop_ready_i |=> $stable(pop_data_o))
  `EVB_ASSERT_KNOWN(ControlKnown, {push_ready_o, pop_valid_o, count_o})
  `EVB_ASSERT_KNOWN(PopDataKnown, pop_valid_o ? pop_data_o : '0)
  `EVB_ASSERT_INIT(DepthPositive, Depth >= 1)
  `EVB_ASSERT_INIT(WidthPositive, Width >= 1)

endmodule
