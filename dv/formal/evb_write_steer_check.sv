// Cell write take checks

`include "evb_formal.svh"

module evb_write_steer_check
  import evb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input bank_mask_t alloc_avail_i,
    input bank_mask_t alloc_take_o
);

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

  // Take only banks with a prefetched row, at most two per cycle
  `EVB_PROVE(TakeOnlyAvailable, (alloc_take_o & ~alloc_avail_i) == '0)
  `EVB_PROVE(TakeAtMostTwo, $countones(alloc_take_o) <= NumWriteSlots)

endmodule
