// Scheduler queue order checks

`include "evb_formal.svh"

module evb_sched_queues_check
  import evb_pkg::*;
#(
    parameter int unsigned NumAppends = 3,
    localparam int unsigned NumQueues = NumDests * NumClasses,
    localparam int unsigned QueueW = $clog2(NumQueues)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the queues
    input logic      [NumAppends-1:0]             append_valid_i,
    input logic      [NumAppends-1:0][QueueW-1:0] append_queue_i,
    input handle_t   [NumAppends-1:0]             append_handle_i,
    input logic      [NumAppends-1:0]             append_closed_i,
    input event_id_t                              append_id_i,
    input logic                                   fill_valid_i,
    input logic      [    QueueW-1:0]             fill_queue_i,
    input handle_t                                fill_handle_i,
    input event_id_t                              fill_id_i,
    input logic      [NumCommitSlots-1:0]         close_valid_i,
    input handle_t   [NumCommitSlots-1:0]         close_handle_i,
    input logic      [NumCommitSlots-1:0]         close_discard_i,
    input logic                                   pop_valid_i,
    input logic      [ NumQueues-1:0]             pop_select_i,
    input logic      [    QueueW-1:0]             pop_queue_i,
    input handle_t   [ NumQueues-1:0]             head_o,
    input logic      [ NumQueues-1:0]             ready_o,
    input logic      [ NumQueues-1:0]             skip_o,
    input logic                                   freed_valid_o,
    input class_t                                 freed_cls_o
);

  localparam int unsigned WindowW = 4;
  localparam int unsigned SideCountW = $clog2(NumHandles + 1);

  typedef logic [QueueW-1:0] queue_t;

  // Events held in the queues
  logic [NumHandles-1:0] member_q;
  queue_t [NumHandles-1:0] queue_q;
  event_id_t [NumHandles-1:0] id_q;
  logic [NumHandles-1:0] side_q;
  logic [NumHandles-1:0] closed_q;
  logic [NumHandles-1:0] by_close_q;

  // Age of every pair of events, from the compare of their IDs when the later one joined
  logic [NumHandles-1:0][NumHandles-1:0] older_q;
  logic [NumHandles-1:0] append_newer;
  logic [NumHandles-1:0] held_newer;
  logic append_newer_than_fill;

  // Newest ID taken from each queue
  logic [NumQueues-1:0] popped_valid_q;
  event_id_t [NumQueues-1:0] popped_id_q;

  logic [SideCountW-1:0] side_count;
  logic [NumQueues-1:0] completion_queue;
  logic [NumQueues-1:0] offer_oldest;
  logic [NumQueues-1:0] offer_member;
  logic pops_legal;
  logic appends_legal;
  logic fill_legal;
  logic closes_legal;
  logic pop_in_order;
  logic freed_exact;
  logic side_popped;
  handle_t popped_handle;
  logic side_behind_linked;

  // Every ID lies in the 32 values around 2^32. The design uses IDs only through their
  // differences, so this window stands for any other, and it keeps the solver to the low bits.
  localparam logic [EventIdW-WindowW-1:0] BlockBelow = '1;
  localparam logic [EventIdW-WindowW-1:0] BlockAbove = '0;

  function automatic logic in_window(event_id_t id);
    return (id[EventIdW-1:WindowW] == BlockBelow) || (id[EventIdW-1:WindowW] == BlockAbove);
  endfunction

  // Compare each new ID once with the IDs held, each in the same sense as the queues compare it:
  // a linked event against an entry, and a held entry against a new one
  always_comb begin
    append_newer = '0;
    held_newer = '0;
    for (int h = 0; h < NumHandles; h++) begin
      if (append_valid_i[0]) begin
        append_newer[h] = id_newer(append_id_i, id_q[h]);
      end
      if (fill_valid_i) begin
        held_newer[h] = id_newer(id_q[h], fill_id_i);
      end
    end
    append_newer_than_fill = id_newer(append_id_i, fill_id_i);
  end

  // Follow every event from its append or fill to its pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q       <= '0;
      queue_q        <= '0;
      id_q           <= '0;
      side_q         <= '0;
      closed_q       <= '0;
      by_close_q     <= '0;
      older_q        <= '0;
      popped_valid_q <= '0;
      popped_id_q    <= '0;
    end else begin
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (close_valid_i[s]) begin
          closed_q[close_handle_i[s]] <= 1'b1;
        end
      end
      if (pop_valid_i) begin
        member_q[popped_handle] <= 1'b0;
        if (ready_o[pop_queue_i]) begin
          popped_valid_q[pop_queue_i] <= 1'b1;
          popped_id_q[pop_queue_i]    <= id_q[popped_handle];
        end
      end
      for (int s = 0; s < NumAppends; s++) begin
        if (append_valid_i[s]) begin
          member_q[append_handle_i[s]]   <= 1'b1;
          queue_q[append_handle_i[s]]    <= append_queue_i[s];
          id_q[append_handle_i[s]]       <= (s == 0) ? append_id_i : '0;
          side_q[append_handle_i[s]]     <= 1'b0;
          closed_q[append_handle_i[s]]   <= append_closed_i[s];
          by_close_q[append_handle_i[s]] <= s != 0;
        end
      end
      if (append_valid_i[0]) begin
        for (int h = 0; h < NumHandles; h++) begin
          older_q[h][append_handle_i[0]] <= append_newer[h];
          older_q[append_handle_i[0]][h] <= !append_newer[h];
        end
      end
      if (fill_valid_i) begin
        for (int h = 0; h < NumHandles; h++) begin
          older_q[h][fill_handle_i] <= !held_newer[h];
          older_q[fill_handle_i][h] <= held_newer[h];
        end
        if (append_valid_i[0]) begin
          older_q[fill_handle_i][append_handle_i[0]] <= append_newer_than_fill;
          older_q[append_handle_i[0]][fill_handle_i] <= !append_newer_than_fill;
        end
      end
      if (fill_valid_i) begin
        member_q[fill_handle_i]   <= 1'b1;
        queue_q[fill_handle_i]    <= fill_queue_i;
        id_q[fill_handle_i]       <= fill_id_i;
        side_q[fill_handle_i]     <= 1'b1;
        closed_q[fill_handle_i]   <= 1'b0;
        by_close_q[fill_handle_i] <= 1'b0;
      end
    end
  end

  // Count the events in the set and mark the queues of completion order
  always_comb begin
    side_count = '0;
    completion_queue = '0;
    for (int h = 0; h < NumHandles; h++) begin
      if (member_q[h] && side_q[h]) begin
        side_count = side_count + 1'b1;
      end
      if (member_q[h] && by_close_q[h]) begin
        completion_queue[queue_q[h]] = 1'b1;
      end
    end
  end

  // The offer of an ID-ordered queue is its oldest event, discarded or not
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      offer_member[q] = !(ready_o[q] || skip_o[q]) ||
          (member_q[head_o[q]] && (queue_q[head_o[q]] == queue_t'(q)));
      offer_oldest[q] = 1'b1;
      if ((ready_o[q] || skip_o[q]) && !completion_queue[q]) begin
        for (int h = 0; h < NumHandles; h++) begin
          if (member_q[h] && (queue_q[h] == queue_t'(q)) && (handle_t'(h) != head_o[q]) &&
              !older_q[head_o[q]][h]) begin
            offer_oldest[q] = 1'b0;
          end
        end
      end
    end
  end

  assign popped_handle = head_o[pop_queue_i];
  assign side_popped = pop_valid_i && side_q[popped_handle];

  // Each pop that dispatches takes a newer ID than the queue gave before
  assign pop_in_order = !pop_valid_i || !ready_o[pop_queue_i] || completion_queue[pop_queue_i] ||
      !popped_valid_q[pop_queue_i] || id_newer(id_q[popped_handle], popped_id_q[pop_queue_i]);

  // A freed place is reported for exactly the pops of the set, with the queue's class
  assign freed_exact = (freed_valid_o == side_popped) &&
      (!freed_valid_o || (freed_cls_o == class_t'(pop_queue_i)));

`ifdef FORMAL
  // State what the scheduler and the ID lane guarantee
  always_comb begin
    appends_legal = 1'b1;
    for (int s = 0; s < NumAppends; s++) begin
      if (append_valid_i[s]) begin
        appends_legal = appends_legal && !member_q[append_handle_i[s]] &&
            !(fill_valid_i && (fill_handle_i == append_handle_i[s]));
        for (int t = 0; t < s; t++) begin
          if (append_valid_i[t] && (append_handle_i[t] == append_handle_i[s])) begin
            appends_legal = 1'b0;
          end
        end
      end
    end
    if (append_valid_i[0]) begin
      appends_legal = appends_legal && !append_closed_i[0] && in_window(append_id_i) &&
          (!popped_valid_q[append_queue_i[0]] ||
           id_newer(append_id_i, popped_id_q[append_queue_i[0]]));
      for (int h = 0; h < NumHandles; h++) begin
        if (member_q[h] && (queue_q[h] == append_queue_i[0])) begin
          appends_legal = appends_legal && !by_close_q[h] && append_newer[h];
        end
      end
      if (fill_valid_i && (fill_queue_i == append_queue_i[0])) begin
        appends_legal = appends_legal && append_newer_than_fill;
      end
    end
    for (int s = 1; s < NumAppends; s++) begin
      if (append_valid_i[s]) begin
        appends_legal = appends_legal && append_closed_i[s];
        for (int h = 0; h < NumHandles; h++) begin
          if (member_q[h] && (queue_q[h] == append_queue_i[s]) && !by_close_q[h]) begin
            appends_legal = 1'b0;
          end
        end
        if (append_valid_i[0] && (append_queue_i[0] == append_queue_i[s])) begin
          appends_legal = 1'b0;
        end
        if (fill_valid_i && (fill_queue_i == append_queue_i[s])) begin
          appends_legal = 1'b0;
        end
      end
    end
  end

  always_comb begin
    fill_legal = 1'b1;
    if (fill_valid_i) begin
      fill_legal = !member_q[fill_handle_i] && (side_count < SideCountW'(NumSideEntries)) &&
          in_window(fill_id_i) &&
          (!popped_valid_q[fill_queue_i] || id_newer(fill_id_i, popped_id_q[fill_queue_i]));
      for (int h = 0; h < NumHandles; h++) begin
        if (member_q[h] && (queue_q[h] == fill_queue_i)) begin
          fill_legal = fill_legal && !by_close_q[h] && (id_q[h] != fill_id_i);
        end
      end
    end
  end

  always_comb begin
    closes_legal = 1'b1;
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (close_valid_i[s]) begin
        closes_legal = closes_legal && member_q[close_handle_i[s]] &&
            !closed_q[close_handle_i[s]] && !by_close_q[close_handle_i[s]];
      end
    end
    if ((close_valid_i == '1) && (close_handle_i[0] == close_handle_i[NumCommitSlots-1])) begin
      closes_legal = 1'b0;
    end
  end

  assign pops_legal = pop_valid_i ?
      ((pop_select_i == (NumQueues'(1) << pop_queue_i)) && (ready_o[pop_queue_i] || skip_o[pop_queue_i])) :
      (pop_select_i == '0);
`endif

  // Mark an offer from the set while a linked event waits in the same queue
  always_comb begin
    side_behind_linked = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      if (ready_o[q] && side_q[head_o[q]]) begin
        for (int h = 0; h < NumHandles; h++) begin
          if (member_q[h] && !side_q[h] && (queue_q[h] == queue_t'(q))) begin
            side_behind_linked = 1'b1;
          end
        end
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

  `EVB_PROVE_ASSUME(AppendsLegal, appends_legal)
  `EVB_PROVE_ASSUME(FillLegal, fill_legal)
  `EVB_PROVE_ASSUME(ClosesLegal, closes_legal)
  `EVB_PROVE_ASSUME(PopsLegal, pops_legal)

  `EVB_PROVE(OfferIsMember, offer_member == '1)
  `EVB_PROVE(OfferIsOldest, offer_oldest == '1)
  `EVB_PROVE(PopsInIdOrder, pop_in_order)
  `EVB_PROVE(FreedExact, freed_exact)

  `EVB_PROVE_COVER(SetOfferedAheadOfLinked, side_behind_linked)

endmodule
