// Block-level checks

`include "evb_formal.svh"

module evb_top_check
  import evb_pkg::*;
#(
    // Properties checked in a proof: every one (0), cells (1), fragments (2),
    // space (3), ID order (4) or the emission bound (5)
    parameter int unsigned Part = 0,
    // Cycles from the last trailer of an event to its first beat out
    parameter int unsigned EmitBound = 24,
    // Environment of a proof: free register accesses (0), no register
    // accesses (1), or no register accesses with the configuration cut to a
    // free constant by the job (2)
    parameter int unsigned Env = 0,
    // Longest class timeout and fragment share under environment 2
    parameter int unsigned TimeoutMax = 12,
    parameter int unsigned FragCellsMax = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    input cfg_t cfg_i,
    input logic run_start_i,

    // Fragment and trigger inputs
    input port_mask_t frag_tvalid_i,
    input port_mask_t frag_tready_o,
    input port_mask_t frag_tlast_i,
    input word_t [NumPorts-1:0] frag_tdata_i,
    input logic trig_tvalid_i,
    input logic trig_tready_o,
    input logic [TrigW-1:0] trig_tdata_i,

    // APB
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,

    // Headers and accepts that reach the ID lane
    input logic      hdr_valid_i,
    input logic      hdr_ready_i,
    input event_id_t hdr_event_id_i,
    input logic      trig_pop_valid_i,
    input logic      trig_pop_ready_i,
    input trig_word_t trig_pop_i,

    // Cells
    input bank_mask_t                            alloc_take_i,
    input row_t        [NumBanks-1:0]            alloc_row_i,
    input logic        [NumFreeSlots-1:0]        free_valid_i,
    input cell_free_t  [NumFreeSlots-1:0]        free_i,
    input cell_count_t                           free_cells_i,
    input cell_count_t                           allocated_cells_i,
    input logic        [CellCountW:0]            pending_cells_i,
    input logic                                  leak_i,
    input logic                                  leak_check_i,
    input logic                                  alloc_idle_i,
    input port_mask_t                            cell_valid_i,

    // Events through the table and the close commit
    input logic                                open_valid_i,
    input open_rec_t                           open_i,
    input port_mask_t                          close_valid_i,
    input frag_close_t [NumPorts-1:0]          close_i,
    input logic        [    NumHandles-1:0]    complete_i,
    input logic        [NumCommitSlots-1:0]    commit_valid_i,
    input commit_t     [NumCommitSlots-1:0]    commit_i,
    input logic        [NumCommitSlots-1:0]    closed_valid_i,
    input close_rec_t  [NumCommitSlots-1:0]    closed_i,
    input logic        [ NumErrorSlots-1:0]    err_valid_i,
    input error_rec_t  [ NumErrorSlots-1:0]    err_i,

    // Outputs
    input logic         [NumDests-1:0] event_valid_i,
    input event_rec_t   [NumDests-1:0] event_i,
    input logic         [NumDests-1:0] event_ready_i,
    input logic         [NumDests-1:0] desc_rd_valid_i,
    input port_t        [NumDests-1:0] desc_rd_port_i,
    input handle_t      [NumDests-1:0] desc_rd_handle_i,
    input logic         [NumDests-1:0] desc_rd_ready_i,
    input logic         [NumDests-1:0] done_valid_i,
    input egress_done_t [NumDests-1:0] done_i,
    input logic         [NumDests-1:0] egress_idle_i,
    input logic         [NumDests-1:0] evt_tvalid_o,
    input logic         [NumDests-1:0] evt_tready_i
);

  localparam int unsigned HeldW = CellCountW + 1;
  localparam int unsigned AgeW = $clog2(EmitBound + 2);
  localparam int unsigned WaitW = $clog2(NumHandles + 1);
  localparam event_id_t StaleSpan = event_id_t'(1) << 30;

  typedef logic [HeldW-1:0] held_count_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [WaitW-1:0] wait_count_t;

  typedef enum logic [2:0] {
    FragIdle   = 3'd0,
    FragStored = 3'd1,
    FragRaced  = 3'd2,
    FragOwed   = 3'd3,
    FragOut    = 3'd4
  } frag_state_e;

  // Serial arithmetic of event IDs
  function automatic logic id_newer(event_id_t a, event_id_t b);
    event_id_t diff;
    diff = a - b;
    return (diff != '0) && !diff[EventIdW-1];
  endfunction

  function automatic logic id_stale(event_id_t last, event_id_t carried);
    event_id_t diff;
    diff = carried - last;
    return !diff[EventIdW-1] && (diff > StaleSpan);
  endfunction

  // ----------------------------------------------------------------------
  // Cells
  // ----------------------------------------------------------------------

  // Holders of each cell as the allocator's users see them. The allocator
  // counts a take three cycles and a free four cycles after it happens.
  logic [NumCells-1:0] held_q;
  logic [NumCells-1:0] held_d;
  logic [NumCells-1:0] taken;
  logic [NumCells-1:0] freed;
  held_count_t alloc_view_q;
  logic [1:0][2:0] take_pipe_q;
  logic [2:0][2:0] free_pipe_q;
  cell_addr_t [NumBanks-1:0] take_cell;
  logic take_ok;
  logic free_ok;

  always_comb begin
    taken   = '0;
    freed   = '0;
    take_ok = 1'b1;
    free_ok = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      take_cell[b].row  = alloc_row_i[b];
      take_cell[b].bank = bank_t'(b);
      if (alloc_take_i[b]) begin
        if (held_q[take_cell[b]]) begin
          take_ok = 1'b0;
        end
        taken[take_cell[b]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumFreeSlots; s++) begin
      if (free_valid_i[s]) begin
        if (!held_q[free_i[s].addr] || freed[free_i[s].addr]) begin
          free_ok = 1'b0;
        end
        freed[free_i[s].addr] = 1'b1;
      end
    end
    held_d = (held_q & ~freed) | taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      alloc_view_q <= '0;
      take_pipe_q  <= '0;
      free_pipe_q  <= '0;
    end else if (leak_i) begin
      held_q       <= '0;
      alloc_view_q <= '0;
      take_pipe_q  <= '0;
      free_pipe_q  <= '0;
    end else begin
      held_q       <= held_d;
      take_pipe_q  <= {take_pipe_q[0], 3'($countones(alloc_take_i))};
      free_pipe_q  <= {free_pipe_q[1:0], 3'($countones(free_valid_i))};
      alloc_view_q <= alloc_view_q + held_count_t'(take_pipe_q[1]) -
          held_count_t'(free_pipe_q[2]);
    end
  end

  // ----------------------------------------------------------------------
  // Fragments of lossless events
  // ----------------------------------------------------------------------

  logic [NumHandles-1:0] tracked_q;
  logic [NumHandles-1:0] open_q;
  logic [NumHandles-1:0] closed_q;
  logic [NumHandles-1:0] discard_q;
  event_id_t [NumHandles-1:0] id_q;
  class_t [NumHandles-1:0] cls_q;
  port_mask_t [NumHandles-1:0] received_q;
  frag_state_e [NumHandles-1:0][NumPorts-1:0] frag_q;
  frag_state_e [NumHandles-1:0][NumPorts-1:0] frag_d;
  logic [NumHandles-1:0] committing;
  logic reuse_ok;
  logic close_once_ok;
  logic in_close_ok;
  logic sent_once_ok;
  logic recorded_once_ok;
  logic out_at_done_ok;
  logic [NumDests-1:0] copy_q;

  always_comb begin
    committing = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (commit_valid_i[s]) begin
        committing[commit_i[s].handle] = 1'b1;
      end
    end
  end

  always_comb begin
    frag_d           = frag_q;
    reuse_ok         = 1'b1;
    close_once_ok    = 1'b1;
    in_close_ok      = 1'b1;
    sent_once_ok     = 1'b1;
    recorded_once_ok = 1'b1;

    // Accept the fragments that end while their event is open
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (close_valid_i[p] && tracked_q[close_i[p].handle] && open_q[close_i[p].handle]) begin
        if (frag_q[close_i[p].handle][p] != FragIdle) begin
          close_once_ok = 1'b0;
        end
        frag_d[close_i[p].handle][p] = committing[close_i[p].handle] ? FragRaced : FragStored;
      end
    end

    // Take the received ports of each close record
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s] && tracked_q[closed_i[s].handle]) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (frag_q[closed_i[s].handle][p] == FragStored && !closed_i[s].received[p]) begin
            in_close_ok = 1'b0;
          end
          if (frag_q[closed_i[s].handle][p] inside {FragStored, FragRaced}) begin
            frag_d[closed_i[s].handle][p] = closed_i[s].received[p] ? FragOwed : FragIdle;
          end
        end
      end
    end

    // Send each owed fragment once in its primary. A monitoring copy reads
    // fragments that are owed or already out, and changes nothing.
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (desc_rd_valid_i[d] && desc_rd_ready_i[d] && tracked_q[desc_rd_handle_i[d]]) begin
        if (copy_q[d]) begin
          if (!(frag_q[desc_rd_handle_i[d]][desc_rd_port_i[d]] inside {FragOwed, FragOut}) ||
              discard_q[desc_rd_handle_i[d]]) begin
            sent_once_ok = 1'b0;
          end
        end else begin
          if ((frag_q[desc_rd_handle_i[d]][desc_rd_port_i[d]] != FragOwed) ||
              discard_q[desc_rd_handle_i[d]]) begin
            sent_once_ok = 1'b0;
          end
          frag_d[desc_rd_handle_i[d]][desc_rd_port_i[d]] = FragOut;
        end
      end
    end

    // Record the fragments of a discarded event once
    for (int unsigned s = 0; s < NumErrorSlots; s++) begin
      if (err_valid_i[s] && (err_i[s].kind == ErrTimeoutDiscarded)) begin
        for (int unsigned h = 0; h < NumHandles; h++) begin
          if (tracked_q[h] && closed_q[h] && discard_q[h] && (id_q[h] == err_i[s].event_id) &&
              (cls_q[h] == err_i[s].cls)) begin
            for (int unsigned p = 0; p < NumPorts; p++) begin
              if (err_i[s].received[p] && (frag_q[h][p] == FragOut)) begin
                recorded_once_ok = 1'b0;
              end
              if (err_i[s].received[p] && (frag_q[h][p] == FragOwed)) begin
                frag_d[h][p] = FragOut;
              end
            end
          end
        end
      end
    end

    // An output reports an event done only after reading every fragment
    out_at_done_ok = 1'b1;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && !done_i[d].copy && tracked_q[done_i[d].handle]) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (frag_q[done_i[d].handle][p] inside {FragStored, FragRaced, FragOwed}) begin
            out_at_done_ok = 1'b0;
          end
        end
      end
    end

    // A handle opens again only after every fragment of its last event is out
    if (open_valid_i) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (frag_q[open_i.handle][p] inside {FragStored, FragRaced, FragOwed}) begin
          reuse_ok = 1'b0;
        end
        frag_d[open_i.handle][p] = FragIdle;
      end
    end
  end

  // Note whether each output walks a copy. An output takes its next event
  // only after every descriptor of the last one has returned.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDests; d++) begin
        if (event_valid_i[d] && event_ready_i[d]) begin
          copy_q[d] <= event_i[d].copy;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q  <= '0;
      open_q     <= '0;
      closed_q   <= '0;
      discard_q  <= '0;
      id_q       <= '0;
      cls_q      <= '0;
      received_q <= '0;
      frag_q     <= '0;
    end else begin
      frag_q <= frag_d;
      open_q <= open_q & ~committing;
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (closed_valid_i[s]) begin
          closed_q[closed_i[s].handle]   <= 1'b1;
          discard_q[closed_i[s].handle]  <= closed_i[s].discard;
          received_q[closed_i[s].handle] <= closed_i[s].received;
        end
      end
      if (open_valid_i) begin
        tracked_q[open_i.handle]  <= cfg_i.cls[open_i.cls].lossless;
        open_q[open_i.handle]     <= 1'b1;
        closed_q[open_i.handle]   <= 1'b0;
        discard_q[open_i.handle]  <= 1'b0;
        id_q[open_i.handle]       <= open_i.event_id;
        cls_q[open_i.handle]      <= open_i.cls;
        received_q[open_i.handle] <= '0;
      end
    end
  end

  // ----------------------------------------------------------------------
  // ID order per destination
  // ----------------------------------------------------------------------

  logic [NumDests-1:0][NumClasses-1:0] last_valid_q;
  event_id_t [NumDests-1:0][NumClasses-1:0] last_id_q;
  logic [NumDests-1:0] taking;
  logic [NumDests-1:0] order_ok;

  assign taking = event_valid_i & event_ready_i;

  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      order_ok[d] = !taking[d] || event_i[d].copy || !cfg_i.cls[event_i[d].cls].id_ordered ||
          !last_valid_q[d][event_i[d].cls] ||
          id_newer(event_i[d].event_id, last_id_q[d][event_i[d].cls]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_id_q    <= '0;
    end else if (run_start_i) begin
      last_valid_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDests; d++) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          // Forget an ID that the table may have cleared as stale
          if ((hdr_valid_i && hdr_ready_i && id_stale(last_id_q[d][c], hdr_event_id_i)) ||
              (trig_pop_valid_i && trig_pop_ready_i &&
               id_stale(last_id_q[d][c], trig_pop_i.event_id))) begin
            last_valid_q[d][c] <= 1'b0;
          end
        end
        if (taking[d] && !event_i[d].copy && cfg_i.cls[event_i[d].cls].id_ordered) begin
          last_valid_q[d][event_i[d].cls] <= 1'b1;
          last_id_q[d][event_i[d].cls]    <= event_i[d].event_id;
        end
      end
    end
  end

  // ----------------------------------------------------------------------
  // Completion to emission
  // ----------------------------------------------------------------------

  // Note the event ID of each fragment and the age of the last trailer that
  // each port took. The age is 0 in the cycle after the transfer.
  localparam age_t AgeMax = age_t'(EmitBound + 1);

  logic [NumPorts-1:0][1:0] word_q;
  event_id_t [NumPorts-1:0] frag_id_q;
  event_id_t [NumPorts-1:0] trailer_id_q;
  logic [NumPorts-1:0] trailer_seen_q;
  age_t [NumPorts-1:0] trailer_age_q;
  port_mask_t word_taken;

  assign word_taken = frag_tvalid_i & frag_tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q         <= '0;
      frag_id_q      <= '0;
      trailer_id_q   <= '0;
      trailer_seen_q <= '0;
      trailer_age_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (trailer_age_q[p] < AgeMax) begin
          trailer_age_q[p] <= trailer_age_q[p] + 1'b1;
        end
        if (word_taken[p]) begin
          if (frag_tlast_i[p]) begin
            word_q[p]         <= '0;
            trailer_id_q[p]   <= frag_id_q[p];
            trailer_seen_q[p] <= 1'b1;
            trailer_age_q[p]  <= '0;
          end else begin
            if (word_q[p] == 2'd1) begin
              frag_id_q[p] <= frag_tdata_i[p];
            end
            if (word_q[p] != 2'd2) begin
              word_q[p] <= word_q[p] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Follow one completed event whose outputs are idle and ready, from the
  // last trailer of its ID to its first beat. The age counts from the cycle
  // after the trailer, so a beat in the cycle EmitBound after it passes. An
  // event with no trailer of its ID on record counts from the rise of its
  // complete flag.
  logic [NumHandles-1:0] complete_q;
  logic [NumHandles-1:0] rising;
  wait_count_t waiting_q;
  wait_count_t waiting_d;
  logic watch_q;
  logic watch_taken_q;
  handle_t watch_handle_q;
  dest_t watch_dest_q;
  age_t watch_age_q;
  logic arm;
  handle_t arm_handle;
  age_t arm_age;
  logic watch_lost;
  logic watch_take;
  dest_t watch_take_dest;
  logic other_close;

  assign rising = complete_i & ~complete_q;

  always_comb begin
    arm = 1'b0;
    arm_handle = '0;
    for (int h = NumHandles - 1; h >= 0; h--) begin
      if (rising[h] && !cfg_i.cls[cls_q[h]].id_ordered) begin
        arm = 1'b1;
        arm_handle = handle_t'(h);
      end
    end
    arm = arm && !watch_q && (waiting_q == '0) && (egress_idle_i == '1) && (evt_tready_i == '1) &&
        ($countones(rising) == 1);

    // Start from the most recent trailer of the event
    arm_age = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (trailer_seen_q[p] && (trailer_id_q[p] == id_q[arm_handle]) &&
          ((arm_age == '0) || (trailer_age_q[p] + 1'b1 < arm_age))) begin
        arm_age = trailer_age_q[p] + 1'b1;
      end
    end
    if (arm_age > age_t'(EmitBound)) begin
      arm_age = age_t'(EmitBound);
    end
  end

  always_comb begin
    other_close = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s] && (closed_i[s].handle != watch_handle_q)) begin
        other_close = 1'b1;
      end
    end
    watch_take = 1'b0;
    watch_take_dest = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (taking[d] && !event_i[d].copy && (event_i[d].handle == watch_handle_q)) begin
        watch_take = 1'b1;
        watch_take_dest = dest_t'(d);
      end
    end
    watch_lost = (evt_tready_i != '1) || other_close;
  end

  // Count the events that are closed and not yet finished by an output
  always_comb begin
    waiting_d = waiting_q;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (closed_valid_i[s] && !closed_i[s].discard) begin
        waiting_d = waiting_d + 1'b1;
      end
    end
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && !done_i[d].copy && (waiting_d != '0)) begin
        waiting_d = waiting_d - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q     <= '0;
      waiting_q      <= '0;
      watch_q        <= 1'b0;
      watch_taken_q  <= 1'b0;
      watch_handle_q <= '0;
      watch_dest_q   <= '0;
      watch_age_q    <= '0;
    end else begin
      complete_q <= complete_i;
      waiting_q  <= waiting_d;
      if (arm) begin
        watch_q        <= 1'b1;
        watch_taken_q  <= 1'b0;
        watch_handle_q <= arm_handle;
        watch_age_q    <= arm_age;
      end else if (watch_q) begin
        if (watch_lost || (watch_take && evt_tvalid_o[watch_take_dest]) ||
            (watch_taken_q && evt_tvalid_o[watch_dest_q])) begin
          watch_q <= 1'b0;
        end
        if (watch_take) begin
          watch_taken_q <= 1'b1;
          watch_dest_q  <= watch_take_dest;
        end
        if (watch_age_q < age_t'(EmitBound)) begin
          watch_age_q <= watch_age_q + 1'b1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------
  // Environment of a proof
  // ----------------------------------------------------------------------

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  always_comb begin
    if (!started_q) begin
      assume (!port_rst_ni);
    end
  end

  // Hold stream transfers and APB accesses as their protocols require
  port_mask_t frag_tvalid_q;
  port_mask_t frag_tready_q;
  port_mask_t frag_tlast_q;
  word_t [NumPorts-1:0] frag_tdata_q;
  logic trig_tvalid_q;
  logic trig_tready_q;
  logic [TrigW-1:0] trig_tdata_q;
  logic apb_setup_q;
  logic psel_q;
  logic penable_q;
  logic pwrite_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    frag_tvalid_q <= frag_tvalid_i & {NumPorts{port_rst_ni}};
    frag_tready_q <= frag_tready_o;
    frag_tlast_q  <= frag_tlast_i;
    frag_tdata_q  <= frag_tdata_i;
    trig_tvalid_q <= trig_tvalid_i && port_rst_ni;
    trig_tready_q <= trig_tready_o;
    trig_tdata_q  <= trig_tdata_i;
    psel_q        <= psel_i && port_rst_ni;
    penable_q     <= penable_i;
    pwrite_q      <= pwrite_i;
    paddr_q       <= paddr_i;
    pwdata_q      <= pwdata_i;
    pstrb_q       <= pstrb_i;
  end

  always_comb begin
    if (started_q && port_rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (frag_tvalid_q[p] && !frag_tready_q[p]) begin
          assume (frag_tvalid_i[p] && (frag_tlast_i[p] == frag_tlast_q[p]) &&
                  (frag_tdata_i[p] == frag_tdata_q[p]));
        end
      end
      if (trig_tvalid_q && !trig_tready_q) begin
        assume (trig_tvalid_i && (trig_tdata_i == trig_tdata_q));
      end
      if (penable_i) begin
        assume (psel_i && psel_q && (paddr_i == paddr_q) && (pwrite_i == pwrite_q) &&
                (pwdata_i == pwdata_q) && (pstrb_i == pstrb_q));
      end
      if (psel_q && !penable_q) begin
        assume (psel_i && penable_i);
      end
    end
  end

  // Keep the registers untouched, so the configuration stays as it is from
  // reset on and no run start or load happens
  if (Env != 0) begin : gen_no_access
    always_comb begin
      assume (!psel_i);
    end
  end

  // Constrain a configuration that the job cuts to a free constant to the
  // values a load gives: the derived fields follow the shadow fields, and the
  // reservations fit the buffer
  if (Env == 2) begin : gen_free_cfg
    localparam int unsigned WideW = CellCountW + PortCountW + FragCellsW + 2;
    typedef logic [WideW-1:0] wide_t;

    wide_t [NumClasses-1:0] max_event;
    wide_t [NumClasses-1:0] effective;
    wide_t total;
    logic [NumClasses-1:0] class_ok;
    logic [2:0] dest_count;

    always_comb begin
      total = '0;
      dest_count = '0;
      for (int unsigned d = 0; d < NumDests; d++) begin
        dest_count = dest_count + 3'(cfg_i.dest_enable[d]);
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        max_event[c] = wide_t'(cfg_i.cls[c].frag_max_cells) *
            wide_t'($countones(cfg_i.cls[c].expected_enabled));
        effective[c] = wide_t'(cfg_i.cls[c].reserved_cells);
        if (cfg_i.cls[c].lossless && (cfg_i.cls[c].expected_enabled != '0) &&
            (max_event[c] > effective[c])) begin
          effective[c] = max_event[c];
        end
        total = total + effective[c];
        class_ok[c] =
            (cfg_i.cls[c].expected_enabled == (cfg_i.cls[c].expected & cfg_i.port_enable)) &&
            (wide_t'(cfg_i.cls[c].max_event_cells) == max_event[c]) &&
            (wide_t'(cfg_i.cls[c].effective_reserved) == effective[c]) &&
            (cfg_i.cls[c].timeout != '0) && (cfg_i.cls[c].timeout <= timeout_t'(TimeoutMax)) &&
            (cfg_i.cls[c].frag_max_cells != '0) &&
            (cfg_i.cls[c].frag_max_cells <= frag_cells_t'(FragCellsMax));
      end
      assume ((class_ok == '1) && (cfg_i.dest_enable != '0) && (cfg_i.num_dests == dest_count) &&
              !cfg_i.invalid && (total <= wide_t'(NumCells)));
    end
  end
`endif

  // ----------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------

  if (Part == 0 || Part == 1) begin : gen_cells
    `EVB_PROVE(CellTakenOnlyWhenFree, take_ok)
    `EVB_PROVE(CellFreedOnlyWhenHeld, free_ok)
    `EVB_PROVE(CellsHeldMatchAllocated, leak_i || (held_count_t'(allocated_cells_i) == alloc_view_q))
    `EVB_PROVE(LeakCheckWhileIdle, !leak_check_i || alloc_idle_i)
    `EVB_PROVE(CellsTotal, held_count_t'(free_cells_i) + held_count_t'(allocated_cells_i) +
                           held_count_t'(pending_cells_i) == held_count_t'(NumCells))
  end

  if (Part == 0 || Part == 2) begin : gen_fragments
    `EVB_PROVE(FragmentEndsOnce, close_once_ok)
    `EVB_PROVE(FragmentInItsClose, in_close_ok)
    `EVB_PROVE(FragmentSentOnce, sent_once_ok)
    `EVB_PROVE(FragmentRecordedOnce, recorded_once_ok)
    `EVB_PROVE(FragmentsOutBeforeReuse, reuse_ok)
    `EVB_PROVE(FragmentsOutAtDone, out_at_done_ok)
  end

  if (Part == 0 || Part == 3) begin : gen_space
    `EVB_PROVE(NoStallForSpace,
               (cell_valid_i == '0) || (held_count_t'(free_cells_i) +
                                        held_count_t'(pending_cells_i) != '0))
  end

  if (Part == 0 || Part == 4) begin : gen_order
    `EVB_PROVE(IdOrderPerDest, order_ok == '1)
  end

  if (Part == 0 || Part == 5) begin : gen_emit
    `EVB_PROVE(EmitWithinBound, !watch_q || (watch_age_q < age_t'(EmitBound)))
  end

  // Reach the paths that the checks follow
  `EVB_PROVE_COVER(CoverHeaderTaken, hdr_valid_i && hdr_ready_i)
  `EVB_PROVE_COVER(CoverEventOpened, open_valid_i)
  `EVB_PROVE_COVER(CoverFragmentEnded, close_valid_i != '0)
`ifndef EVB_TOP_SHALLOW_COVERS
  `EVB_PROVE_COVER(CoverCellFreed, free_valid_i != '0)
  `EVB_PROVE_COVER(CoverFragmentSent, desc_rd_valid_i != '0)
  `EVB_PROVE_COVER(CoverEventTaken, taking != '0)
  `EVB_PROVE_COVER(CoverWatchTaken, watch_q && watch_taken_q)
`endif

endmodule
