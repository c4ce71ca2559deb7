// Monitor choice and queue checks

`include "evb_formal.svh"

module evb_sched_monitor_check
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Ports of the monitor
    input logic        [NumCommitSlots-1:0] closed_valid_i,
    input close_rec_t  [NumCommitSlots-1:0] closed_i,
    input class_t      [NumCommitSlots-1:0] arrive_cls_i,
    input logic        [NumCommitSlots-1:0] chosen_o,
    input cell_count_t                      mon_room_i,
    input logic        [NumCommitSlots-1:0] mon_charge_valid_o,
    input cell_count_t [NumCommitSlots-1:0] mon_charge_cells_o,
    input logic        [NumCommitSlots-1:0] copy_valid_o,
    input handle_t     [NumCommitSlots-1:0] copy_handle_o,
    input class_t      [NumCommitSlots-1:0] copy_cls_o,
    input logic                             head_valid_o,
    input handle_t                          head_handle_o,
    input logic                             pop_i
);

  localparam int unsigned PlaceW = $clog2(MonQueueDepth);
  localparam int unsigned CountW = $clog2(MonQueueDepth + 1);

  typedef logic [CountW-1:0] count_t;

  // Choices of the previous cycle
  logic [NumCommitSlots-1:0] chosen_q;
  handle_t [NumCommitSlots-1:0] chosen_handle_q;
  class_t [NumCommitSlots-1:0] chosen_cls_q;
  cell_count_t [NumCommitSlots-1:0] chosen_charge_q;

  // Reference queue of copies in choice order
  handle_t [MonQueueDepth-1:0] order_q;
  count_t count_q;
  count_t pushes;
  logic [CellCountW:0] charge_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q        <= '0;
      chosen_handle_q <= '0;
      chosen_cls_q    <= '0;
      chosen_charge_q <= '0;
    end else begin
      chosen_q <= chosen_o;
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        chosen_handle_q[s] <= closed_i[s].handle;
        chosen_cls_q[s]    <= arrive_cls_i[s];
        chosen_charge_q[s] <= cfg_i.cls[arrive_cls_i[s]].max_event_cells;
      end
    end
  end

  // Sum the charges of the cycle
  always_comb begin
    charge_sum = '0;
    pushes     = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (mon_charge_valid_o[s]) begin
        charge_sum = charge_sum + (CellCountW + 1)'(mon_charge_cells_o[s]);
      end
      pushes = pushes + count_t'(copy_valid_o[s]);
    end
  end

  // Pop the head and push the copies behind the entries that stay, slot 0 first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      count_q <= '0;
    end else begin
      handle_t [MonQueueDepth-1:0] next;
      count_t fill;
      next = order_q;
      fill = count_q;
      if (pop_i && (count_q != '0)) begin
        for (int unsigned i = 0; i + 1 < MonQueueDepth; i++) begin
          next[i] = order_q[i+1];
        end
        fill = fill - 1'b1;
      end
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (copy_valid_o[s] && (fill < count_t'(MonQueueDepth))) begin
          next[fill[PlaceW-1:0]] = copy_handle_o[s];
          fill = fill + 1'b1;
        end
      end
      order_q <= next;
      count_q <= count_q + pushes - count_t'(pop_i && (count_q != '0));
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

  // Take pops only from a queue that offers a copy
  `EVB_PROVE_ASSUME(PopOnlyOfferedHead, !pop_i || head_valid_o)

  // Check the charges against the room
  `EVB_PROVE(ChargesFitRoom, charge_sum <= {1'b0, mon_room_i})

  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_slot
    `EVB_PROVE(ChargeWithCopy, mon_charge_valid_o[s] == copy_valid_o[s])
    `EVB_PROVE(ChargeIsEventSize,
               !copy_valid_o[s] ||
               ((mon_charge_cells_o[s] == chosen_charge_q[s]) && (copy_cls_o[s] == chosen_cls_q[s])))
    `EVB_PROVE(CopyOfChoice,
               !copy_valid_o[s] || (chosen_q[s] && (copy_handle_o[s] == chosen_handle_q[s])))
  end

  // Check the queue against the reference
  `EVB_PROVE(QueueNeverOverflows, (CountW + 1)'(count_q) + (CountW + 1)'(pushes) <=
             (CountW + 1)'(MonQueueDepth) + (CountW + 1)'(pop_i))
  `EVB_PROVE(HeadWhileQueued, head_valid_o == (count_q != '0))
  `EVB_PROVE(CopiesInChoiceOrder, !head_valid_o || (head_handle_o == order_q[0]))

  // Reach a full queue and two copies in one cycle
  `EVB_PROVE_COVER(CoverQueueFull, count_q == count_t'(MonQueueDepth))
  `EVB_PROVE_COVER(CoverTwoCopies, copy_valid_o == '1)

  // Check the choice of each slot
  `EVB_PROVE(ChoiceOfClose, (chosen_o & ~closed_valid_i) == '0)

endmodule
