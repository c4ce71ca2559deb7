// Linked event queues of the scheduler

`include "evb_assert.svh"

module evb_sched_queues
  import evb_pkg::*;
#(
    parameter int unsigned NumAppends = 3,
    localparam int unsigned NumQueues = NumDests * NumClasses,
    localparam int unsigned QueueW = $clog2(NumQueues),
    localparam int unsigned AddedW = $clog2(NumAppends + 1),
    localparam int unsigned SideW = (NumSideEntries > 1) ? $clog2(NumSideEntries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Events joining their queues, taken in slot order
    input logic    [NumAppends-1:0]             append_valid_i,
    input logic    [NumAppends-1:0][QueueW-1:0] append_queue_i,
    input handle_t [NumAppends-1:0]             append_handle_i,
    input logic    [NumAppends-1:0]             append_closed_i,

    // Event ID of the append in slot 0, the only slot of ID-ordered events
    input event_id_t append_id_i,

    // Out-of-order events entering the set
    input logic                 fill_valid_i,
    input logic    [QueueW-1:0] fill_queue_i,
    input handle_t              fill_handle_i,
    input event_id_t            fill_id_i,

    // Closes of ID-ordered events already linked
    input logic    [NumCommitSlots-1:0] close_valid_i,
    input handle_t [NumCommitSlots-1:0] close_handle_i,
    input logic    [NumCommitSlots-1:0] close_discard_i,

    // Unlink the head of one queue, given both one-hot and by index. The one-hot is zero
    // without a pop.
    input logic                 pop_valid_i,
    input logic [NumQueues-1:0] pop_select_i,
    input logic [   QueueW-1:0] pop_queue_i,

    // Queue heads and fill
    output handle_t       [NumQueues-1:0] head_o,
    output logic          [NumQueues-1:0] ready_o,
    output logic          [NumQueues-1:0] skip_o,
    output logic          [NumQueues-1:0] occupied_o,
    output handle_count_t [NumQueues-1:0] count_o,
    output logic                          busy_o,

    // Set entry freed by a pop
    output logic   freed_valid_o,
    output class_t freed_cls_o
);

  typedef logic [QueueW-1:0] queue_t;
  typedef logic [SideW-1:0] side_index_t;
  typedef logic [NumSideEntries-1:0] side_mask_t;

  // Per handle
  handle_t [NumHandles-1:0] next_q;
  logic [NumHandles-1:0] closed_flag_q;
  logic [NumHandles-1:0] discard_flag_q;
  logic [NumAppends-1:0] next_we;
  handle_t [NumAppends-1:0] next_waddr;
  handle_count_t [NumQueues-1:0] link_count;
  handle_t [NumQueues-1:0] link_tail;

  // Per queue
  handle_t [NumQueues-1:0] head_q;
  handle_t [NumQueues-1:0] head_d;
  handle_t [NumQueues-1:0] tail_q;
  handle_t [NumQueues-1:0] tail_d;
  handle_count_t [NumQueues-1:0] count_q;
  handle_count_t [NumQueues-1:0] count_d;
  logic [NumQueues-1:0] head_closed_q;
  logic [NumQueues-1:0] head_closed_d;
  logic [NumQueues-1:0] head_discard_q;
  logic [NumQueues-1:0] head_discard_d;
  logic [NumQueues-1:0] pending;
  logic [NumQueues-1:0] pop_mask;
  logic [NumQueues-1:0][AddedW-1:0] added;
  handle_count_t [NumQueues-1:0] kept_count;
  handle_count_t [NumQueues-1:0] popped_count;
  handle_t [NumQueues-1:0] first_handle;
  logic [NumQueues-1:0] first_closed;
  logic [NumQueues-1:0] take_first;
  logic [NumQueues-1:0] single;
  logic [NumQueues-1:0] occupied_d;
  logic [NumQueues-1:0] occupied_q;
  handle_t popped_head;

  // Head replacement after a pop, over two stages
  logic step_valid_q;
  logic [NumQueues-1:0] step_mask_q;
  logic [NumQueues-1:0] load_mask_q;
  queue_t step_queue_q;
  handle_t step_handle_q;
  logic load_valid_q;
  queue_t load_queue_q;
  handle_t load_head_q;
  logic load_closed;
  logic load_discard;

  // ID of each linked head, read back after a new head loads
  event_id_t [NumQueues-1:0] head_id_q;
  logic [NumQueues-1:0] head_id_valid_q;
  event_id_t id_rdata;
  logic [RamReadLatency-1:0] id_read_valid_q;
  queue_t [RamReadLatency-1:0] id_read_queue_q;
  handle_t [RamReadLatency-1:0] id_read_handle_q;
  logic id_return;
  queue_t id_return_queue;
  handle_t id_return_handle;
  event_id_t [NumQueues-1:0] first_id;
  logic [NumQueues-1:0] first_has_id;

  // Out-of-order set
  side_mask_t side_valid_q;
  handle_t [NumSideEntries-1:0] side_handle_q;
  event_id_t [NumSideEntries-1:0] side_id_q;
  queue_t [NumSideEntries-1:0] side_queue_q;
  side_mask_t side_closed_q;
  side_mask_t side_closed_d;
  side_mask_t side_discard_q;
  side_mask_t side_discard_d;
  side_mask_t [NumSideEntries-1:0] side_older_q;
  side_mask_t [NumSideEntries-1:0] side_same_q;
  handle_count_t [NumQueues-1:0] side_count_q;
  side_mask_t side_oldest;
  side_mask_t [NumQueues-1:0] oldest_mask;
  side_mask_t fill_newer;
  side_mask_t fill_same;
  side_index_t fill_index;
  logic fill_room;
  logic fill_closed;
  logic fill_discard;
  logic [NumQueues-1:0] side_any;
  event_id_t [NumQueues-1:0] side_id;

  // Oldest entry of each queue, registered with its flags
  side_mask_t [NumQueues-1:0] side_pick_q;
  logic [NumQueues-1:0] side_any_q;
  logic [NumQueues-1:0] pick_closed_q;
  logic [NumQueues-1:0] pick_discard_q;
  logic [NumQueues-1:0] side_fresh_q;
  logic [NumQueues-1:0] side_changed;
  handle_count_t [NumQueues-1:0] side_kept_count;
  handle_t [NumQueues-1:0] side_handle;

  // Choice between the linked head and the oldest entry
  logic [NumQueues-1:0] choice_q;
  logic [NumQueues-1:0] choice_valid_q;
  logic [NumQueues-1:0] changed;
  logic [NumQueues-1:0] offer_side;
  logic [NumQueues-1:0] offer_ok;
  logic [NumQueues-1:0] offer_closed;
  logic [NumQueues-1:0] offer_discard;
  logic [NumQueues-1:0] pop_any;
  logic [NumQueues-1:0] side_pop_any;
  side_mask_t side_pop_mask;
  logic side_pop;

  // Block a queue while its new head is fetched. A pop takes the side the queue offers.
  assign pop_any = pop_select_i;
  assign side_pop_any = pop_any & offer_side;
  assign side_pop = side_pop_any != '0;
  assign pop_mask = pop_any & ~offer_side;
  assign pending = step_mask_q | load_mask_q;

  // Find the popped head and whether others stay behind it
  always_comb begin
    popped_head = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      single[q]   = count_q[q] <= handle_count_t'(1);
      popped_head = popped_head | (head_q[q] & {HandleW{pop_select_i[q]}});
    end
  end

  // Read the flags of the new head, taking this cycle's closes too
  always_comb begin
    load_closed  = closed_flag_q[load_head_q];
    load_discard = discard_flag_q[load_head_q];
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (close_valid_i[s] && (close_handle_i[s] == load_head_q)) begin
        load_closed  = 1'b1;
        load_discard = close_discard_i[s];
      end
    end
  end

  // Update the queues: closes on heads, new heads, then appends
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    head_closed_d = head_closed_q;
    head_discard_d = head_discard_q;
    added = '0;

    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (close_valid_i[s] && occupied_q[q] && !pending[q] &&
            (close_handle_i[s] == head_q[q])) begin
          head_closed_d[q]  = 1'b1;
          head_discard_d[q] = close_discard_i[s];
        end
      end
    end

    if (load_valid_q) begin
      head_d[load_queue_q] = load_head_q;
      head_closed_d[load_queue_q] = load_closed;
      head_discard_d[load_queue_q] = load_discard;
    end

    // Note the first append of each queue as its head candidate
    first_handle = '0;
    first_closed = '0;
    first_id = '0;
    first_has_id = '0;
    for (int unsigned s = NumAppends; s > 0; s--) begin
      if (append_valid_i[s-1]) begin
        first_handle[append_queue_i[s-1]] = append_handle_i[s-1];
        first_closed[append_queue_i[s-1]] = append_closed_i[s-1];
        first_id[append_queue_i[s-1]] = (s == 1) ? append_id_i : '0;
        first_has_id[append_queue_i[s-1]] = s == 1;
      end
    end

    for (int unsigned s = 0; s < NumAppends; s++) begin
      if (append_valid_i[s]) begin
        tail_d[append_queue_i[s]] = append_handle_i[s];
        added[append_queue_i[s]]  = added[append_queue_i[s]] + 1'b1;
      end
    end

    // Let the first append become the head of a queue left empty. The pop
    // comes last, as the select of a two-way choice, since it settles late.
    for (int unsigned q = 0; q < NumQueues; q++) begin
      kept_count[q] = count_q[q] + handle_count_t'(added[q]);
      popped_count[q] = kept_count[q] - 1'b1;
      count_d[q] = pop_mask[q] ? popped_count[q] : kept_count[q];
      occupied_d[q] = pop_mask[q] ? (popped_count[q] != '0) : (kept_count[q] != '0);
      take_first[q] = (added[q] != '0) && (!occupied_q[q] || (single[q] && pop_mask[q]));
      if (take_first[q]) begin
        head_d[q] = first_handle[q];
        head_closed_d[q] = first_closed[q];
        head_discard_d[q] = 1'b0;
      end
    end
  end

  // Link the appends behind the tail without waiting for the pop. When a pop
  // empties the queue in the same cycle, the link lands on the handle that
  // leaves, whose link is never read again, so the pop stays off this path.
  always_comb begin
    link_count = count_q;
    link_tail  = tail_q;
    next_we    = '0;
    next_waddr = '0;
    for (int unsigned s = 0; s < NumAppends; s++) begin
      if (append_valid_i[s]) begin
        next_we[s]    = link_count[append_queue_i[s]] != '0;
        next_waddr[s] = link_tail[append_queue_i[s]];
        link_tail[append_queue_i[s]] = append_handle_i[s];
        link_count[append_queue_i[s]] = link_count[append_queue_i[s]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      occupied_q     <= '0;
      head_closed_q  <= '0;
      head_discard_q <= '0;
      step_valid_q   <= 1'b0;
      step_mask_q    <= '0;
      load_mask_q    <= '0;
      step_queue_q   <= '0;
      step_handle_q  <= '0;
      load_valid_q   <= 1'b0;
      load_queue_q   <= '0;
      load_head_q    <= '0;
    end else begin
      head_q         <= head_d;
      tail_q         <= tail_d;
      count_q        <= count_d;
      occupied_q     <= occupied_d;
      head_closed_q  <= head_closed_d;
      head_discard_q <= head_discard_d;

      // A pop that leaves members behind fetches the next head
      step_mask_q    <= pop_mask & ~single;
      step_valid_q   <= (pop_mask & ~single) != '0;
      step_queue_q   <= pop_queue_i;
      step_handle_q  <= popped_head;
      load_mask_q    <= step_mask_q;
      load_valid_q   <= step_valid_q;
      load_queue_q   <= step_queue_q;
      load_head_q    <= next_q[step_handle_q];
    end
  end

  // Keep the closed and discard flags of every handle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_flag_q  <= '0;
      discard_flag_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumAppends; s++) begin
        if (append_valid_i[s]) begin
          closed_flag_q[append_handle_i[s]]  <= append_closed_i[s];
          discard_flag_q[append_handle_i[s]] <= 1'b0;
        end
      end
      if (fill_valid_i) begin
        closed_flag_q[fill_handle_i]  <= 1'b0;
        discard_flag_q[fill_handle_i] <= 1'b0;
      end
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (close_valid_i[s]) begin
          closed_flag_q[close_handle_i[s]]  <= 1'b1;
          discard_flag_q[close_handle_i[s]] <= close_discard_i[s];
        end
      end
    end
  end

  // Link each appended event behind the tail. The links sit in flops because
  // three appends can land in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumAppends; s++) begin
        if (next_we[s]) begin
          next_q[next_waddr[s]] <= append_handle_i[s];
        end
      end
    end
  end

  // Keep the IDs of the ID-ordered events for the head compare
  evb_ram_1r1w #(
      .Depth(NumHandles),
      .Width(EventIdW)
  ) u_id_ram (
      .clk_i  (clk_i),
      .re_i   (load_valid_q),
      .raddr_i(load_head_q),
      .rdata_o(id_rdata),
      .we_i   (append_valid_i[0]),
      .waddr_i(append_handle_i[0]),
      .wdata_i(append_id_i)
  );

  // Track the ID reads of new heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_read_valid_q  <= '0;
      id_read_queue_q  <= '0;
      id_read_handle_q <= '0;
    end else begin
      id_read_valid_q[0]  <= load_valid_q;
      id_read_queue_q[0]  <= load_queue_q;
      id_read_handle_q[0] <= load_head_q;
      for (int unsigned k = 1; k < RamReadLatency; k++) begin
        id_read_valid_q[k]  <= id_read_valid_q[k-1];
        id_read_queue_q[k]  <= id_read_queue_q[k-1];
        id_read_handle_q[k] <= id_read_handle_q[k-1];
      end
    end
  end

  assign id_return = id_read_valid_q[RamReadLatency-1];
  assign id_return_queue = id_read_queue_q[RamReadLatency-1];
  assign id_return_handle = id_read_handle_q[RamReadLatency-1];

  // Take the ID of a head that is still in place
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_id_q       <= '0;
      head_id_valid_q <= '0;
    end else begin
      if (id_return && occupied_q[id_return_queue] && !pending[id_return_queue] &&
          (head_q[id_return_queue] == id_return_handle)) begin
        head_id_q[id_return_queue]       <= id_rdata;
        head_id_valid_q[id_return_queue] <= 1'b1;
      end
      if (load_valid_q) begin
        head_id_valid_q[load_queue_q] <= 1'b0;
      end
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (take_first[q]) begin
          head_id_q[q]       <= first_id[q];
          head_id_valid_q[q] <= first_has_id[q];
        end
      end
    end
  end

  // Find the oldest entry of each queue from the age matrix
  always_comb begin
    for (int unsigned i = 0; i < NumSideEntries; i++) begin
      side_oldest[i] = side_valid_q[i];
      for (int unsigned j = 0; j < NumSideEntries; j++) begin
        if ((j != i) && side_valid_q[j] && side_same_q[i][j] && !side_older_q[i][j]) begin
          side_oldest[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    side_any = '0;
    oldest_mask = '0;
    side_id = '0;
    for (int unsigned i = 0; i < NumSideEntries; i++) begin
      if (side_oldest[i]) begin
        side_any[side_queue_q[i]] = 1'b1;
        oldest_mask[side_queue_q[i]][i] = 1'b1;
        side_id[side_queue_q[i]] = side_id_q[i];
      end
    end
  end

  // Register the oldest entry of each queue. The offer and the pop then start from flops, and a
  // fill or a side pop of a queue holds back its offer for a cycle while the pick is redone.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      side_changed[q] = side_pop_any[q] || (fill_valid_i && (fill_queue_i == queue_t'(q)));
      side_kept_count[q] = side_count_q[q] +
          handle_count_t'(fill_valid_i && (fill_queue_i == queue_t'(q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_pick_q    <= '0;
      side_any_q     <= '0;
      side_fresh_q   <= '1;
      pick_closed_q  <= '0;
      pick_discard_q <= '0;
    end else begin
      side_pick_q  <= oldest_mask;
      side_any_q   <= side_any;
      side_fresh_q <= ~side_changed;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        pick_closed_q[q]  <= (oldest_mask[q] & side_closed_d) != '0;
        pick_discard_q[q] <= (oldest_mask[q] & side_discard_d) != '0;
      end
    end
  end

  // Read the handle of each picked entry and the entry a pop frees
  always_comb begin
    side_handle   = '0;
    side_pop_mask = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < NumSideEntries; i++) begin
        if (side_pick_q[q][i]) begin
          side_handle[q] = side_handle[q] | side_handle_q[i];
        end
      end
      if (side_pop_any[q]) begin
        side_pop_mask = side_pop_mask | side_pick_q[q];
      end
    end
  end

  // Place a new entry in the lowest free slot and compare its ID with the held ones
  always_comb begin
    fill_index = '0;
    for (int i = NumSideEntries - 1; i >= 0; i--) begin
      if (!side_valid_q[i]) begin
        fill_index = side_index_t'(i);
      end
    end
    fill_room = side_valid_q != '1;
    for (int unsigned j = 0; j < NumSideEntries; j++) begin
      fill_newer[j] = id_newer(side_id_q[j], fill_id_i);
      fill_same[j]  = side_valid_q[j] && (side_queue_q[j] == fill_queue_i);
    end
    fill_closed  = 1'b0;
    fill_discard = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (close_valid_i[s] && (close_handle_i[s] == fill_handle_i)) begin
        fill_closed  = 1'b1;
        fill_discard = close_discard_i[s];
      end
    end
  end

  // Take this cycle's closes of held entries
  always_comb begin
    side_closed_d  = side_closed_q;
    side_discard_d = side_discard_q;
    for (int unsigned i = 0; i < NumSideEntries; i++) begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (close_valid_i[s] && side_valid_q[i] && (close_handle_i[s] == side_handle_q[i])) begin
          side_closed_d[i]  = 1'b1;
          side_discard_d[i] = close_discard_i[s];
        end
      end
    end
  end

  // Update the set: closes, the popped entry, then the new entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q   <= '0;
      side_handle_q  <= '0;
      side_id_q      <= '0;
      side_queue_q   <= '0;
      side_closed_q  <= '0;
      side_discard_q <= '0;
      side_older_q   <= '0;
      side_same_q    <= '0;
      side_count_q   <= '0;
    end else begin
      side_closed_q  <= side_closed_d;
      side_discard_q <= side_discard_d;

      if (side_pop) begin
        side_valid_q <= side_valid_q & ~side_pop_mask;
      end

      if (fill_valid_i) begin
        side_valid_q[fill_index]   <= 1'b1;
        side_handle_q[fill_index]  <= fill_handle_i;
        side_id_q[fill_index]      <= fill_id_i;
        side_queue_q[fill_index]   <= fill_queue_i;
        side_closed_q[fill_index]  <= fill_closed;
        side_discard_q[fill_index] <= fill_discard;
        for (int unsigned j = 0; j < NumSideEntries; j++) begin
          side_older_q[fill_index][j] <= fill_newer[j];
          side_older_q[j][fill_index] <= !fill_newer[j];
          side_same_q[fill_index][j]  <= fill_same[j] && (side_index_t'(j) != fill_index);
          side_same_q[j][fill_index]  <= fill_same[j] && (side_index_t'(j) != fill_index);
        end
      end

      for (int unsigned q = 0; q < NumQueues; q++) begin
        side_count_q[q] <= side_pop_any[q] ? side_kept_count[q] - 1'b1 : side_kept_count[q];
      end
    end
  end

  // Register the compare of the linked head with the oldest entry. A change of either side in a
  // cycle leaves the registered choice stale in the next, so it is marked invalid there.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      changed[q] = pop_any[q] || take_first[q] || (load_valid_q && (load_queue_q == queue_t'(q))) ||
          (fill_valid_i && (fill_queue_i == queue_t'(q))) ||
          (id_return && (id_return_queue == queue_t'(q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q       <= '0;
      choice_valid_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        choice_q[q]       <= id_newer(head_id_q[q], side_id[q]);
        choice_valid_q[q] <= !changed[q] && head_id_valid_q[q] && side_any[q];
      end
    end
  end

  // Offer the older side, the linked head alone, or the oldest entry alone
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      offer_side[q] = side_any_q[q] && (!occupied_q[q] || choice_q[q]);
      if (side_any_q[q] && occupied_q[q]) begin
        offer_ok[q] = !pending[q] && choice_valid_q[q] && side_fresh_q[q];
      end else begin
        offer_ok[q] = side_fresh_q[q] && (side_any_q[q] || (occupied_q[q] && !pending[q]));
      end
      offer_closed[q]  = offer_side[q] ? pick_closed_q[q] : head_closed_q[q];
      offer_discard[q] = offer_side[q] ? pick_discard_q[q] : head_discard_q[q];
      head_o[q] = offer_side[q] ? side_handle[q] : head_q[q];
      occupied_o[q] = occupied_q[q] || (side_count_q[q] != '0);
      count_o[q] = count_q[q] + side_count_q[q];
      ready_o[q] = offer_ok[q] && offer_closed[q] && !offer_discard[q];
      skip_o[q] = offer_ok[q] && offer_closed[q] && offer_discard[q];
    end
  end

  assign busy_o = step_valid_q || load_valid_q || (id_read_valid_q != '0);
  assign freed_valid_o = side_pop;
  assign freed_cls_o = class_t'(pop_queue_i);

`ifndef SYNTHESIS
  // Entries of each queue, for the checks
  side_mask_t [NumQueues-1:0] queue_members;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      for (int unsigned i = 0; i < NumSideEntries; i++) begin
        queue_members[q][i] = side_valid_q[i] && (side_queue_q[i] == queue_t'(q));
      end
    end
  end
`endif

  // Check the queue operations
  `EVB_ASSERT(PopOnlyReadyHead, pop_valid_i |-> (ready_o[pop_queue_i] || skip_o[pop_queue_i]))
  `EVB_ASSERT(PopSelectMatchesIndex, pop_valid_i |-> pop_select_i == (NumQueues'(1) << pop_queue_i))
  `EVB_ASSERT(PopSelectOnlyOnPop, !pop_valid_i |-> pop_select_i == '0)
  `EVB_ASSERT(PendingNeverEmpty, step_valid_q |-> count_q[step_queue_q] != '0)
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    `EVB_ASSERT(CountBounded, count_q[q] <= handle_count_t'(NumHandles))
    `EVB_ASSERT(OccupiedMatchesCount, occupied_q[q] == (count_q[q] != '0))
    `EVB_ASSERT(SingleMemberHeadIsTail,
                (count_q[q] == handle_count_t'(1)) && !pending[q] |-> head_q[q] == tail_q[q])
  end
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_close
    `EVB_ASSERT(CloseOnlyOpenHandles, close_valid_i[s] |-> !closed_flag_q[close_handle_i[s]])
  end
  `EVB_ASSERT(SetNeverOverflows, fill_valid_i |-> fill_room)
  for (genvar q = 0; q < NumQueues; q++) begin : gen_side_queue
    `EVB_ASSERT(OneOldestEntry, $onehot0(side_oldest & queue_members[q]))
    `EVB_ASSERT(OldestWhenHeld, (side_count_q[q] != '0) == side_any[q])
    `EVB_ASSERT(CountsHeldEntries,
                side_count_q[q] == handle_count_t'($countones(queue_members[q])))
    `EVB_ASSERT(ChoiceOfHeldSides, choice_valid_q[q] |-> side_any[q] && head_id_valid_q[q])
    `EVB_ASSERT(PickOneHot, $onehot0(side_pick_q[q]))
    `EVB_ASSERT(PickHeldWhenAny, side_any_q[q] == (side_pick_q[q] != '0))
    `EVB_ASSERT(FreshPickIsOldest, side_fresh_q[q] |-> side_pick_q[q] == oldest_mask[q])
    `EVB_ASSERT(FreshPickHeld, side_fresh_q[q] |-> side_any_q[q] == side_any[q])
    `EVB_ASSERT(SidePopOfFreshPick, side_pop_any[q] |-> side_fresh_q[q] && side_any_q[q])
    `EVB_ASSERT(FreshPickClosed,
                side_fresh_q[q] |-> pick_closed_q[q] == ((side_pick_q[q] & side_closed_q) != '0))
    `EVB_ASSERT(FreshPickDiscard,
                side_fresh_q[q] |-> pick_discard_q[q] == ((side_pick_q[q] & side_discard_q) != '0))
  end
  for (genvar i = 0; i < NumSideEntries; i++) begin : gen_side_entry
    for (genvar j = 0; j < NumSideEntries; j++) begin : gen_pair
      if (i != j) begin : gen_other
        `EVB_ASSERT(AgeAntisymmetric,
                    side_valid_q[i] && side_valid_q[j] && side_same_q[i][j] |->
                        side_older_q[i][j] != side_older_q[j][i])
        `EVB_ASSERT(AgeMatchesIds,
                    side_valid_q[i] && side_valid_q[j] && side_same_q[i][j] |->
                        side_older_q[i][j] == id_newer(side_id_q[j], side_id_q[i]))
        `EVB_ASSERT(SameQueueMatches,
                    side_valid_q[i] && side_valid_q[j] |->
                        side_same_q[i][j] == (side_queue_q[i] == side_queue_q[j]))
      end
    end
  end
  `EVB_ASSERT_KNOWN(OutputsKnown, {ready_o, skip_o, occupied_o, busy_o, freed_valid_o})
  `EVB_ASSERT_INIT(QueuesFitIndex, NumQueues == (1 << QueueW))

endmodule
