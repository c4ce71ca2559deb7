// FIFO order and level checks

`include "evb_formal.svh"

module evb_fifo_check #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input logic [     Width-1:0] push_data_i,
    input logic                  pop_valid_o,
    input logic                  pop_ready_i,
    input logic [     Width-1:0] pop_data_o,
    input logic [CountWidth-1:0] count_o,
    input logic [PointerWidth-1:0] write_pointer_i,
    input logic [PointerWidth-1:0] read_pointer_i
);

  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // Reference queue
  logic [Depth-1:0][Width-1:0] model_q;
  logic [PointerWidth-1:0] model_head_q;
  logic [PointerWidth-1:0] model_tail_q;
  logic [CountWidth-1:0] model_count_q;
  logic [Width-1:0] model_head_data;
  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // Keep every accepted entry in order of arrival
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q       <= '0;
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (push) begin
        for (int entry = 0; entry < Depth; entry++) begin
          if (model_tail_q == PointerWidth'(entry)) begin
            model_q[entry] <= push_data_i;
          end
        end
        model_tail_q <= (model_tail_q == LastEntry) ? '0 : model_tail_q + 1'b1;
      end
      if (pop) begin
        model_head_q <= (model_head_q == LastEntry) ? '0 : model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Select the oldest entry without indexing past the queue
  always_comb begin
    model_head_data = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (model_head_q == PointerWidth'(entry)) begin
        model_head_data = model_q[entry];
      end
    end
  end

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

  // Check the handshakes against the level
  `EVB_PROVE(NoPushWhenFull, !push || (count_o < FullCount))
  `EVB_PROVE(NoPopWhenEmpty, !pop_valid_o || (count_o != '0))
  // The ready output is gated with the reset, so the sampled reset is part of
  // the expression for the cycle in which the reset is released
  `EVB_PROVE(ReadyWhileRoom, (count_o == FullCount) || push_ready_o || !rst_ni)
  `EVB_PROVE(CountMatchesModel, count_o == model_count_q)

  // Check that entries leave once each and in order
  `EVB_PROVE(PopInOrder, !pop_valid_o || (pop_data_o == model_head_data))

  // Check that no pointer leaves the store
  `EVB_PROVE(PointersInStore, (write_pointer_i <= LastEntry) && (read_pointer_i <= LastEntry))

endmodule
