// Scheduler order and dispatch checks

`include "evb_formal.svh"

module evb_sched_check
  import evb_pkg::*;
#(
    // Cycles from an open to the earliest close of the same handle
    parameter int unsigned MinCloseDelay = 3,
    // Cycles from a close to the offer when the destination has nothing else to send
    parameter int unsigned IdleBound = 2,
    // Cycles a destination that takes events may go without an offer while
    // one of its completion-ordered events waits
    parameter int unsigned StallBound = 6,
    // Cycles from a take to the done of that event where destinations take events
    parameter int unsigned DoneCycles = 2,
    // Properties checked in a proof: every one (0), the ID order (1), the
    // records and handle returns (2), the idle bypass (3), the offer rate of
    // a destination that takes events (4) or the offers themselves (5)
    parameter int unsigned Part = 0,
    // Let every destination take each offer and finish it within DoneCycles
    parameter bit DestsTakeEvents = 1'b0,
    // Cycles after the close of an event in which an older event of its class may still open out
    // of order, which is the scheduler's delay of ID-ordered closes
    parameter int unsigned OpenWindow = 11,
    // Keep the traffic to one ID-ordered class on destination 0 in data-driven mode
    parameter bit OneQueue = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Ports of the scheduler
    input logic                              open_valid_i,
    input open_rec_t                         open_i,
    input logic         [NumCommitSlots-1:0] closed_valid_i,
    input close_rec_t   [NumCommitSlots-1:0] closed_i,
    input logic         [      NumDests-1:0] event_valid_o,
    input event_rec_t   [      NumDests-1:0] event_o,
    input logic         [      NumDests-1:0] event_ready_i,
    input logic         [      NumDests-1:0] done_valid_i,
    input egress_done_t [      NumDests-1:0] done_i,
    input logic                              release_valid_o,
    input handle_t                           release_handle_o,
    input side_count_t  [    NumClasses-1:0] out_of_order_freed_o,

    // Destination chosen for an open, two cycles after it
    input logic      chosen_valid,
    input open_rec_t chosen_open,
    input dest_t     chosen_dest,

    // Class picked by the round robin of each destination
    input logic   [           NumDests-1:0] pick_valid,
    input class_t [           NumDests-1:0] pick_cls,
    input logic   [           NumDests-1:0] dest_free,
    input logic   [NumDests*NumClasses-1:0] head_ready
);

  localparam int unsigned MaxInflight = 6;
  localparam int unsigned AgeMax = (IdleBound > MinCloseDelay ? IdleBound : MinCloseDelay) + 1;
  localparam int unsigned StallW = $clog2(StallBound + 1);
  localparam int unsigned AgeW = $clog2(AgeMax + 1);
  localparam int unsigned DoneAgeW = $clog2(DoneCycles + 2);
  localparam int unsigned WindowW = 4;
  localparam int unsigned HeldW = $clog2(NumSideEntries + 1);

  typedef logic [AgeW-1:0] age_t;
  typedef logic [DoneAgeW-1:0] done_age_t;
  typedef logic [StallW-1:0] stall_t;

  // Events as the neighbours see them
  logic [NumHandles-1:0] live_q;
  event_id_t [NumHandles-1:0] id_q;
  class_t [NumHandles-1:0] cls_q;
  logic [NumHandles-1:0] routed_q;
  dest_t [NumHandles-1:0] dest_q;
  logic [NumHandles-1:0] closed_q;
  logic [NumHandles-1:0] discard_q;
  logic [NumHandles-1:0] offered_q;
  logic [NumHandles-1:0] taken_q;
  logic [NumHandles-1:0] done_q;
  logic [NumHandles-1:0] promised_q;
  age_t [NumHandles-1:0] open_age_q;
  age_t [NumHandles-1:0] wait_q;
  logic [NumHandles-1:0] ooo_q;

  // Per class, the newest ID closed longer ago than the window, as the ID lane's watermark
  // stands for every header it decides
  logic [NumClasses-1:0] mark_valid_q;
  event_id_t [NumClasses-1:0] mark_q;
  logic [NumClasses-1:0] mark_valid_d;
  event_id_t [NumClasses-1:0] mark_d;
  logic [OpenWindow-1:0][NumCommitSlots-1:0] close_hist_valid_q;
  handle_t [OpenWindow-1:0][NumCommitSlots-1:0] close_hist_handle_q;

  // Age of every pair of events, from the compare of their IDs at the later open
  logic [NumHandles-1:0][NumHandles-1:0] older_q;
  logic [NumHandles-1:0] held_newer;

  // Per destination and class, the newest ID taken
  logic [NumDests-1:0][NumClasses-1:0] last_valid_q;
  event_id_t [NumDests-1:0][NumClasses-1:0] last_id_q;
  logic [NumDests-1:0] monotonic_ok;

  // Out-of-order places the ID lane has handed out
  logic [HeldW-1:0] held_q;
  logic [HeldW+1:0] freed_sum;
  logic open_allowed;
  logic ooo_ahead;

  // Events taken by each destination and not yet done, oldest first
  handle_t [NumDests-1:0][MaxInflight-1:0] flight_q;
  logic [NumDests-1:0][MaxInflight-1:0] flight_valid_q;
  done_age_t [NumDests-1:0] flight_age_q;
  logic [1:0] recent_close_q;

  logic [NumHandles-1:0] offer_now;
  logic [NumHandles-1:0] take_now;
  logic [NumHandles-1:0] done_now;
  logic [NumHandles-1:0] close_now;
  logic [NumHandles-1:0] idle_close_now;
  logic [NumDests-1:0] dest_busy;
  logic [NumDests-1:0] sent_ok;
  logic [NumDests-1:0] fields_ok;
  logic [NumDests-1:0] id_ok;
  logic [NumDests-1:0] order_ok;
  logic [NumDests-1:0] once_ok;
  logic second_take;
  logic open_in_order;
  logic closes_legal;
  logic [NumDests-1:0] dones_legal;
  logic release_ok;
  logic [NumDests-1:0] dest_waiting;
  stall_t [NumDests-1:0] stall_q;
  logic [NumHandles-1:0] idle_late;

  // Every ID lies in the 32 values around 2^32. The design uses IDs only through their
  // differences, so this window stands for any other, and it keeps the solver to the low bits.
  localparam logic [EventIdW-WindowW-1:0] BlockBelow = '1;
  localparam logic [EventIdW-WindowW-1:0] BlockAbove = '0;

  // Compare an opening ID once with the IDs held, in the sense the set compares them
  always_comb begin
    held_newer = '0;
    if (open_valid_i) begin
      for (int h = 0; h < NumHandles; h++) begin
        held_newer[h] = id_newer(id_q[h], open_i.event_id);
      end
    end
  end

  // Sort this cycle's port events by handle
  always_comb begin
    offer_now = '0;
    take_now  = '0;
    done_now  = '0;
    close_now = '0;
    for (int d = 0; d < NumDests; d++) begin
      if (event_valid_o[d]) begin
        offer_now[event_o[d].handle] = 1'b1;
      end
      if (event_valid_o[d] && event_ready_i[d]) begin
        take_now[event_o[d].handle] = 1'b1;
      end
      if (done_valid_i[d]) begin
        done_now[done_i[d].handle] = 1'b1;
      end
    end
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s]) begin
        close_now[closed_i[s].handle] = 1'b1;
      end
    end
  end

  // Mark destinations that still have an event to send or to finish
  always_comb begin
    dest_busy = '0;
    for (int h = 0; h < NumHandles; h++) begin
      if (live_q[h] && routed_q[h] && closed_q[h] && !discard_q[h] && !done_q[h]) begin
        dest_busy[dest_q[h]] = 1'b1;
      end
    end
  end

  // Find closes that meet a destination with nothing else to send. The bypass
  // also waits for closes of the two cycles before, on any destination, and
  // never takes a close of a class with a monitoring prescale.
  always_comb begin
    idle_close_now = '0;
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s] && !closed_i[s].discard && (closed_valid_i == NumCommitSlots'(1 << s)) &&
          (recent_close_q == '0) && routed_q[closed_i[s].handle] &&
          !cfg_i.cls[cls_q[closed_i[s].handle]].id_ordered &&
          (cfg_i.cls[cls_q[closed_i[s].handle]].mon_prescale == '0) &&
          !dest_busy[dest_q[closed_i[s].handle]]) begin
        idle_close_now[closed_i[s].handle] = 1'b1;
      end
    end
  end

  // Follow every handle from open to release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      id_q           <= '0;
      cls_q          <= '0;
      routed_q       <= '0;
      dest_q         <= '0;
      closed_q       <= '0;
      discard_q      <= '0;
      offered_q      <= '0;
      taken_q        <= '0;
      done_q         <= '0;
      promised_q     <= '0;
      open_age_q     <= '0;
      wait_q         <= '0;
      ooo_q          <= '0;
`ifdef FORMAL
      older_q        <= '0;
`endif
      recent_close_q <= '0;
    end else begin
      for (int h = 0; h < NumHandles; h++) begin
        if (open_age_q[h] != age_t'(AgeMax)) begin
          open_age_q[h] <= open_age_q[h] + 1'b1;
        end
        if (closed_q[h] && (wait_q[h] != age_t'(AgeMax))) begin
          wait_q[h] <= wait_q[h] + 1'b1;
        end
        if (offer_now[h]) begin
          offered_q[h] <= 1'b1;
        end
        if (take_now[h]) begin
          taken_q[h] <= 1'b1;
        end
        if (done_now[h]) begin
          done_q[h] <= 1'b1;
        end
      end
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (closed_valid_i[s]) begin
          closed_q[closed_i[s].handle]   <= 1'b1;
          discard_q[closed_i[s].handle]  <= closed_i[s].discard;
          wait_q[closed_i[s].handle]     <= age_t'(1);
          promised_q[closed_i[s].handle] <= idle_close_now[closed_i[s].handle];
        end
      end
      if (chosen_valid) begin
        routed_q[chosen_open.handle] <= 1'b1;
        dest_q[chosen_open.handle]   <= chosen_dest;
      end
      if (release_valid_o) begin
        live_q[release_handle_o] <= 1'b0;
      end
      if (open_valid_i) begin
        live_q[open_i.handle]     <= 1'b1;
        id_q[open_i.handle]       <= open_i.event_id;
        cls_q[open_i.handle]      <= open_i.cls;
        routed_q[open_i.handle]   <= 1'b0;
        closed_q[open_i.handle]   <= 1'b0;
        discard_q[open_i.handle]  <= 1'b0;
        offered_q[open_i.handle]  <= 1'b0;
        taken_q[open_i.handle]    <= 1'b0;
        done_q[open_i.handle]     <= 1'b0;
        promised_q[open_i.handle] <= 1'b0;
        open_age_q[open_i.handle] <= '0;
        wait_q[open_i.handle]     <= '0;
        ooo_q[open_i.handle]      <= open_i.out_of_order;
`ifdef FORMAL
        for (int h = 0; h < NumHandles; h++) begin
          older_q[h][open_i.handle] <= !held_newer[h];
          older_q[open_i.handle][h] <= held_newer[h];
        end
`endif
      end
      recent_close_q <= {recent_close_q[0], closed_valid_i != '0};
    end
  end

  // Queue the events each destination has taken, to check its dones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      flight_valid_q <= '0;
      flight_age_q   <= '0;
    end else begin
      for (int d = 0; d < NumDests; d++) begin
        logic [MaxInflight-1:0] valid;
        handle_t [MaxInflight-1:0] entry;
        valid = flight_valid_q[d];
        entry = flight_q[d];
        if (done_valid_i[d]) begin
          valid = {1'b0, valid[MaxInflight-1:1]};
          entry = {handle_t'(0), entry[MaxInflight-1:1]};
          flight_age_q[d] <= '0;
        end else if (valid[0] && (flight_age_q[d] != '1)) begin
          flight_age_q[d] <= flight_age_q[d] + 1'b1;
        end
        if (event_valid_o[d] && event_ready_i[d]) begin
          for (int k = MaxInflight - 1; k >= 0; k--) begin
            if (!valid[k] && (k == 0 || valid[k-1])) begin
              valid[k] = 1'b1;
              entry[k] = event_o[d].handle;
            end
          end
        end
        flight_valid_q[d] <= valid;
        flight_q[d]       <= entry;
      end
    end
  end

  // Check each offer against the open and close of its handle, and the ID order
  always_comb begin
    for (int d = 0; d < NumDests; d++) begin
      handle_t handle;
      handle = event_o[d].handle;
      sent_ok[d] = !event_valid_o[d] || (live_q[handle] && closed_q[handle] &&
          !discard_q[handle] && routed_q[handle] && (dest_q[handle] == dest_t'(d)));
      fields_ok[d] = !event_valid_o[d] || ((event_o[d].dest == dest_t'(d)) &&
          (event_o[d].cls == cls_q[handle]));
      id_ok[d] = !event_valid_o[d] || (event_o[d].event_id == id_q[handle]);
      once_ok[d] = !event_valid_o[d] || !taken_q[handle];
      order_ok[d] = 1'b1;
      if (event_valid_o[d] && event_ready_i[d] && cfg_i.cls[event_o[d].cls].id_ordered) begin
        for (int h = 0; h < NumHandles; h++) begin
          logic h_older;
          // Take the age from the matrix in a proof, and compare the IDs in a simulation, where
          // the matrix of every handle pair would cost more than the scheduler itself
`ifdef FORMAL
          h_older = older_q[h][handle];
`else
          h_older = !id_newer(id_q[h], event_o[d].event_id);
`endif
          if ((handle_t'(h) != handle) && live_q[h] && routed_q[h] &&
              (dest_q[h] == dest_t'(d)) && (cls_q[h] == event_o[d].cls) && !taken_q[h] &&
              !discard_q[h] && h_older) begin
            order_ok[d] = 1'b0;
          end
        end
      end
    end
  end

  // Check that the IDs taken from each queue only grow
  always_comb begin
    for (int d = 0; d < NumDests; d++) begin
      monotonic_ok[d] = 1'b1;
      if (event_valid_o[d] && event_ready_i[d] && cfg_i.cls[event_o[d].cls].id_ordered &&
          last_valid_q[d][event_o[d].cls] &&
          !id_newer(id_q[event_o[d].handle], last_id_q[d][event_o[d].cls])) begin
        monotonic_ok[d] = 1'b0;
      end
    end
  end

  // Move the class marks past the events closed longer ago than the window
  always_comb begin
    mark_valid_d = mark_valid_q;
    mark_d = mark_q;
    for (int s = 0; s < NumCommitSlots; s++) begin
      handle_t h;
      h = close_hist_handle_q[OpenWindow-1][s];
      if (close_hist_valid_q[OpenWindow-1][s] &&
          (!mark_valid_d[cls_q[h]] || id_newer(id_q[h], mark_d[cls_q[h]]))) begin
        mark_valid_d[cls_q[h]] = 1'b1;
        mark_d[cls_q[h]] = id_q[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_hist_valid_q  <= '0;
      close_hist_handle_q <= '0;
    end else begin
      for (int s = 0; s < NumCommitSlots; s++) begin
        close_hist_valid_q[0][s]  <= closed_valid_i[s];
        close_hist_handle_q[0][s] <= closed_i[s].handle;
      end
      for (int k = 1; k < OpenWindow; k++) begin
        close_hist_valid_q[k]  <= close_hist_valid_q[k-1];
        close_hist_handle_q[k] <= close_hist_handle_q[k-1];
      end
    end
  end

  always_comb begin
    freed_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      freed_sum = freed_sum + (HeldW + 2)'(out_of_order_freed_o[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= '0;
      mark_q       <= '0;
      last_valid_q <= '0;
      last_id_q    <= '0;
      held_q       <= '0;
    end else begin
      mark_valid_q <= mark_valid_d;
      mark_q       <= mark_d;
      for (int d = 0; d < NumDests; d++) begin
        if (event_valid_o[d] && event_ready_i[d]) begin
          last_valid_q[d][event_o[d].cls] <= 1'b1;
          last_id_q[d][event_o[d].cls]    <= id_q[event_o[d].handle];
        end
      end
      held_q <= held_q + HeldW'(open_valid_i && open_i.out_of_order) - HeldW'(freed_sum);
    end
  end

  // Mark a take that follows an earlier take of the same queue
  always_comb begin
    second_take = 1'b0;
    for (int h = 0; h < NumHandles; h++) begin
      if (event_valid_o[0] && event_ready_i[0] && cfg_i.cls[event_o[0].cls].id_ordered &&
          live_q[h] && taken_q[h] && (dest_q[h] == dest_t'(0)) && (cls_q[h] == event_o[0].cls)) begin
        second_take = 1'b1;
      end
    end
  end

  // A handle returns only once its event is done or discarded
  assign release_ok = !release_valid_o || (live_q[release_handle_o] &&
      closed_q[release_handle_o] && (discard_q[release_handle_o] || done_q[release_handle_o]));

  // Count the waits of closed events that have not been offered yet
  always_comb begin
    dest_waiting = '0;
    for (int h = 0; h < NumHandles; h++) begin
      logic waiting;
      waiting = live_q[h] && closed_q[h] && !discard_q[h] && !offered_q[h] && !offer_now[h];
      idle_late[h] = waiting && promised_q[h] && (wait_q[h] >= age_t'(IdleBound));
      if (waiting && routed_q[h] && !cfg_i.cls[cls_q[h]].id_ordered) begin
        dest_waiting[dest_q[h]] = 1'b1;
      end
    end
  end

  // Count the cycles each destination goes without an offer while it has a
  // completion-ordered event waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      for (int d = 0; d < NumDests; d++) begin
        if (event_valid_o[d] || !dest_waiting[d]) begin
          stall_q[d] <= '0;
        end else if (stall_q[d] != stall_t'(StallBound)) begin
          stall_q[d] <= stall_q[d] + 1'b1;
        end
      end
    end
  end

  // State what the ID lane, the close commit and the egresses guarantee
  // An ID-ordered open is newer than every event of its class held, unless it opens out of order.
  // Then it has a place and is newer than the class mark. Every ID lies in the window.
  always_comb begin
    open_in_order = 1'b1;
    open_allowed  = 1'b1;
    if (open_valid_i && cfg_i.cls[open_i.cls].id_ordered) begin
      for (int h = 0; h < NumHandles; h++) begin
        if (live_q[h] && (cls_q[h] == open_i.cls)) begin
          if (!open_i.out_of_order && held_newer[h]) begin
            open_in_order = 1'b0;
          end
          if (open_i.event_id == id_q[h]) begin
            open_allowed = 1'b0;
          end
        end
      end
      if ((open_i.event_id[EventIdW-1:WindowW] != BlockBelow) &&
          (open_i.event_id[EventIdW-1:WindowW] != BlockAbove)) begin
        open_allowed = 1'b0;
      end
      if (open_i.out_of_order && ((held_q == HeldW'(NumSideEntries)) ||
                                  (mark_valid_q[open_i.cls] &&
                                   !id_newer(open_i.event_id, mark_q[open_i.cls])))) begin
        open_allowed = 1'b0;
      end
    end
    if (open_valid_i && open_i.out_of_order && !cfg_i.cls[open_i.cls].id_ordered) begin
      open_allowed = 1'b0;
    end
  end

  // Mark a take of an out-of-order event while a newer event of its queue, opened before it, waits
  always_comb begin
    ooo_ahead = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      if (event_valid_o[d] && event_ready_i[d] && ooo_q[event_o[d].handle]) begin
        for (int h = 0; h < NumHandles; h++) begin
          if (live_q[h] && routed_q[h] && !ooo_q[h] && !taken_q[h] &&
              (dest_q[h] == dest_t'(d)) && (cls_q[h] == event_o[d].cls)) begin
            ooo_ahead = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    closes_legal = 1'b1;
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s]) begin
        closes_legal = closes_legal && live_q[closed_i[s].handle] &&
            !closed_q[closed_i[s].handle] &&
            (open_age_q[closed_i[s].handle] >= age_t'(MinCloseDelay - 1));
      end
    end
    if ((closed_valid_i == '1) && (closed_i[0].handle == closed_i[NumCommitSlots-1].handle)) begin
      closes_legal = 1'b0;
    end
  end

  always_comb begin
    for (int d = 0; d < NumDests; d++) begin
      dones_legal[d] = !done_valid_i[d] || (flight_valid_q[d][0] &&
          (done_i[d].handle == flight_q[d][0]) && (done_i[d].cls == cls_q[flight_q[d][0]]));
    end
  end

`ifdef FORMAL
  // Start the proof in reset and hold the configuration
  logic started_q = 1'b0;
  cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (cfg_i == cfg_q);
    end
  end
`endif

  `EVB_PROVE_ASSUME(OpenFreeHandle, !open_valid_i || !live_q[open_i.handle])
  `EVB_PROVE_ASSUME(OpenInIdOrder, open_in_order)
  `EVB_PROVE_ASSUME(OpenOutOfOrderAllowed, open_allowed)
  `EVB_PROVE_ASSUME(CloseOpenHandleOnce, closes_legal)
  `EVB_PROVE_ASSUME(DoneOldestTaken, dones_legal == '1)

  // Keep each pick to a ready class of a free destination, which the round
  // robin proof shows, so that a proof may cut the round robin out
  for (genvar d = 0; d < NumDests; d++) begin : gen_pick
    `EVB_PROVE_ASSUME(
        PickReadyClass,
        !pick_valid[d] || (dest_free[d] && head_ready[d*NumClasses+int'(pick_cls[d])]))
  end

  // Let every destination take events and finish them quickly, with the
  // class quanta covering the bytes of each event
  if (DestsTakeEvents) begin : gen_ready_env
    `EVB_PROVE_ASSUME(DestReady, event_ready_i == '1)
    for (genvar d = 0; d < NumDests; d++) begin : gen_dest
      `EVB_PROVE_ASSUME(DoneInTime,
                        !flight_valid_q[d][0] || done_valid_i[d] ||
                                    (flight_age_q[d] < done_age_t'(DoneCycles - 1)))
      `EVB_PROVE_ASSUME(
          BytesWithinQuantum,
          !done_valid_i[d] || (done_i[d].bytes <= event_bytes_t'(cfg_i.cls[done_i[d].cls].quantum)))
    end
  end

  // Narrow the traffic to a single queue
  if (OneQueue) begin : gen_one_queue
    `EVB_PROVE_ASSUME(OneDestination, (cfg_i.dest_enable == 4'b0001) && (cfg_i.mode == ModeData))
    `EVB_PROVE_ASSUME(OneClass, !open_valid_i || (open_i.cls == class_t'(1)))
    `EVB_PROVE_ASSUME(ClassIdOrdered, cfg_i.cls[1].id_ordered)
  end

  // Check the ID order of each destination
  if (Part == 0 || Part == 1) begin : gen_order
    `EVB_PROVE(IdOrderPerDest, order_ok == '1)
    `EVB_PROVE(IdsTakenInOrder, monotonic_ok == '1)
  end

  // Check that every offer is of a closed event and is taken once
  if (Part == 0 || Part == 5) begin : gen_offers
    `EVB_PROVE(OfferOfClosedEvent, sent_ok == '1)
    `EVB_PROVE(OfferTakenOnce, once_ok == '1)
  end

  // Check the records and the handle returns
  if (Part == 0 || Part == 2) begin : gen_records
    `EVB_PROVE(OfferFieldsMatch, fields_ok == '1)
    `EVB_PROVE(OfferIdMatches, id_ok == '1)
    `EVB_PROVE(ReleaseAfterDone, release_ok)
  end

  // Check the offer of a close to a destination with nothing else to send
  if (Part == 0 || Part == 3) begin : gen_idle
    `EVB_PROVE(IdleCloseOffered, idle_late == '0)
  end

  if (Part == 4) begin : gen_bound
    for (genvar d = 0; d < NumDests; d++) begin : gen_dest
      `EVB_PROVE(OfferWithinStallBound, stall_q[d] < stall_t'(StallBound))
    end
  end

  `EVB_PROVE_COVER(IdOrderedTaken,
                   (event_valid_o[0] && event_ready_i[0] && cfg_i.cls[event_o[0].cls].id_ordered))
  `EVB_PROVE_COVER(IdOrderedTakenTwice, second_take)
  `EVB_PROVE_COVER(IdleCloseMade, idle_close_now != '0)
  `EVB_PROVE_COVER(OutOfOrderTakenAhead, ooo_ahead)

endmodule
