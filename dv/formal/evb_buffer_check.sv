// Buffer keep read checks

`include "evb_formal.svh"

module evb_buffer_check
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reads taken from the egresses and the frees they cause
    input logic       [    NumDests-1:0][NumReadSlots-1:0] rd_valid_i,
    input cell_read_t [    NumDests-1:0][NumReadSlots-1:0] rd_i,
    input logic       [    NumDests-1:0][NumReadSlots-1:0] rd_ready_o,
    input logic                                            spy_rd_valid_i,
    input cell_read_t                                      spy_rd_i,
    input logic                                            spy_rd_ready_o,
    input logic       [NumReadSlots-1:0]                   free_valid_o,
    input cell_free_t [NumReadSlots-1:0]                   free_o
);

  // Cycles from a read taken to the free of its cell
  localparam int unsigned FreeDelay = 3;
  localparam int unsigned TakenW = $clog2(NumDests * NumReadSlots + 2);

  typedef struct packed {
    logic       valid;
    logic       spy;
    cell_addr_t addr;
    logic       keep;
    class_t     cls;
  } taken_t;

  taken_t [NumReadSlots-1:0] taken;
  logic [TakenW-1:0] taken_count;
  taken_t [FreeDelay-1:0][NumReadSlots-1:0] history_q;
  taken_t [NumReadSlots-1:0] due;

  // List the reads taken in this cycle, the spy's last, at most one per read slot
  always_comb begin
    taken       = '0;
    taken_count = '0;
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned l = 0; l < NumReadSlots; l++) begin
        if (rd_valid_i[e][l] && rd_ready_o[e][l]) begin
          for (int unsigned s = 0; s < NumReadSlots; s++) begin
            if (taken_count == TakenW'(s)) begin
              taken[s] = '{
                  valid: 1'b1,
                  spy: 1'b0,
                  addr: rd_i[e][l].addr,
                  keep: rd_i[e][l].keep,
                  cls: rd_i[e][l].cls
              };
            end
          end
          taken_count = taken_count + 1'b1;
        end
      end
    end
    if (spy_rd_valid_i && spy_rd_ready_o) begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        if (taken_count == TakenW'(s)) begin
          taken[s] = '{
              valid: 1'b1,
              spy: 1'b1,
              addr: spy_rd_i.addr,
              keep: spy_rd_i.keep,
              cls: spy_rd_i.cls
          };
        end
      end
      taken_count = taken_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[FreeDelay-2:0], taken};
    end
  end

  assign due = history_q[FreeDelay-1];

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

  // Check the reads taken in a cycle, the spy's included
  `EVB_PROVE(ReadsFitSlots, taken_count <= TakenW'(NumReadSlots))
  `EVB_PROVE(SpyGrantOnlyRequested, !spy_rd_ready_o || spy_rd_valid_i)

  // Check each free against the reads taken three cycles before
  for (genvar s = 0; s < NumReadSlots; s++) begin : gen_slot
    logic free_matched;
    logic kept_freed;
    logic spy_freed;

    // Whatever its keep bit, a spy read must not free
    always_comb begin
      free_matched = 1'b0;
      kept_freed   = 1'b0;
      spy_freed    = 1'b0;
      for (int unsigned r = 0; r < NumReadSlots; r++) begin
        if (due[r].valid && (due[r].addr == free_o[s].addr)) begin
          if (due[r].spy) begin
            spy_freed = 1'b1;
          end else if (due[r].keep) begin
            kept_freed = 1'b1;
          end else if (due[r].cls == free_o[s].cls) begin
            free_matched = 1'b1;
          end
        end
      end
    end

    `EVB_PROVE(KeptReadNeverFrees, !(free_valid_o[s] && kept_freed))
    `EVB_PROVE(SpyReadNeverFrees, !(free_valid_o[s] && spy_freed))
    `EVB_PROVE(FreeOfPlainRead, !free_valid_o[s] || (free_matched && !free_o[s].held))
  end

  // Check that every plain read frees its cell
  logic [1:0] plain_due;
  logic [1:0] frees;
  always_comb begin
    plain_due = '0;
    frees     = '0;
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      plain_due = plain_due + 2'(due[s].valid && !due[s].spy && !due[s].keep);
      frees     = frees + 2'(free_valid_o[s]);
    end
  end

  `EVB_PROVE(PlainReadsFreed, frees == plain_due)

endmodule
