// Held cell checks of the block

`include "evb_formal.svh"

module evb_hold_cells_check
  import evb_pkg::*;
#(
    parameter int unsigned AcctW = CellCountW + 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer reads, frees and the leak sweep
    input logic       [NumDests-1:0][NumReadSlots-1:0] rd_valid_i,
    input cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd_i,
    input logic       [NumDests-1:0][NumReadSlots-1:0] rd_ready_i,
    input logic       [NumFreeSlots-1:0]               free_valid_i,
    input cell_free_t [NumFreeSlots-1:0]               free_i,
    input logic                                        leak_i,

    // Class credits of kept primaries and the charge accounts of both holders
    input logic          [NumDests-1:0] credit_valid_i,
    input class_credit_t [NumDests-1:0] credit_i,
    input cell_count_t                  mon_charged_i,
    input cell_count_t                  spy_charged_i,
    input logic signed   [   AcctW-1:0] leaked_i
);

  typedef logic signed [AcctW+1:0] count_t;

  logic [NumCells-1:0] kept_read_q;
  count_t held_q;
  count_t credited;
  count_t freed_held;
  count_t kept_reads;

  // Sum the cells credited and the held cells freed in this cycle
  always_comb begin
    credited   = '0;
    freed_held = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (credit_valid_i[d]) begin
        credited = credited + count_t'(credit_i[d].cells);
      end
    end
    for (int unsigned f = 0; f < NumFreeSlots; f++) begin
      if (free_valid_i[f] && free_i[f].held) begin
        freed_held = freed_held + count_t'(1);
      end
    end
  end

  // Mark the cells read with the keep bit until they are freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_read_q <= '0;
      held_q      <= '0;
    end else if (leak_i) begin
      kept_read_q <= '0;
      held_q      <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDests; d++) begin
        for (int unsigned l = 0; l < NumReadSlots; l++) begin
          if (rd_valid_i[d][l] && rd_ready_i[d][l] && rd_i[d][l].keep) begin
            kept_read_q[rd_i[d][l].addr] <= 1'b1;
          end
        end
      end
      for (int unsigned f = 0; f < NumFreeSlots; f++) begin
        if (free_valid_i[f]) begin
          kept_read_q[free_i[f].addr] <= 1'b0;
        end
      end
      held_q <= held_q + credited - freed_held;
    end
  end

  // Count the cells read with the keep bit and not freed, for coverage
  always_comb begin
    kept_reads = '0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      kept_reads = kept_reads + count_t'(kept_read_q[c]);
    end
  end

  // Check that the charges of the monitor and the spy cover the cells their classes gave up
  `EVB_PROVE(HeldCellsNotNegative, !held_q[AcctW+1])
  `EVB_PROVE(HeldCellsCovered,
             held_q <= count_t'(mon_charged_i) + count_t'(spy_charged_i) + count_t'(leaked_i))

  // Check that a release walk frees only cells read with the keep bit
  for (genvar f = 0; f < NumFreeSlots; f++) begin : gen_free
    `EVB_PROVE(HeldFreeOfKeptRead,
               !(free_valid_i[f] && free_i[f].held) || kept_read_q[free_i[f].addr])
  end

  `EVB_PROVE_COVER(CoverCellsHeld, held_q > count_t'(1))
  `EVB_PROVE_COVER(CoverKeptReadsBeyondHeld, kept_reads > held_q)

endmodule
