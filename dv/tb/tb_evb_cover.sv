// Top-level cover points

`include "evb_assert.svh"

module tb_evb_cover
  import evb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input word_t      [NumPorts-1:0] frag_tdata_i,
    input port_mask_t                frag_tvalid_i,
    input port_mask_t                frag_tlast_i,
    input port_mask_t                frag_tready_i,
    input logic                      trig_tvalid_i,
    input logic                      trig_tready_i,
    input beat_t      [NumDests-1:0] evt_tdata_i,
    input logic       [NumDests-1:0] evt_tlast_i,
    input logic       [NumDests-1:0] evt_tvalid_i,
    input logic       [NumDests-1:0] evt_tready_i,
    input busy_mask_t                busy_cause_i,
    input logic       [ApbAddrW-1:0] paddr_i,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic       [ApbDataW-1:0] pwdata_i,
    input logic       [ApbDataW-1:0] prdata_i,
    input logic                      pready_i,
    input logic                      pslverr_i,
    input longint                    timeout_checked_i,
    input longint                    spy_frozen_resets_i,
    input longint                    spy_armed_resets_i
);

  // A port counts as held once it has offered a word for this many cycles
  // without a transfer. Trailer holds and staging stalls end far sooner.
  localparam int unsigned HoldCycles = 128;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  localparam logic [ApbAddrW-1:0] RegErrRecordsLost = RegGlobalStatBase + 12'h010;
  localparam logic [ApbAddrW-1:0] RegOutOfOrderOpens = RegGlobalStatBase + 12'h020;
  localparam logic [ApbAddrW-1:0] RegOutOfOrderFull = RegGlobalStatBase + 12'h024;
  localparam logic [ApbAddrW-1:0] ClassStatRefused = 12'h00C;

  // Record types and the reach of a confirmed jump
  localparam logic [3:0] RecordOrphanType = 4'd4;
  localparam logic [3:0] RecordWindowType = 4'(evb_tb_pkg::OutOfWindowRecord);
  localparam event_id_t JumpReach = evb_tb_pkg::IdWindowLargest;

  // A held first header counts as agreed when another port took its word 2
  // at most this many cycles before the hold ended
  localparam int unsigned AgreeCycles = 64;
  localparam int unsigned WaitW = 16;
  localparam int unsigned WordW = 14;
  localparam int unsigned OrphanSlots = 8;
  localparam int unsigned SlotW = $clog2(OrphanSlots);

  logic read_done;
  logic [NumPorts-1:0] port_held;
  logic all_ports_held;
  logic [HoldW-1:0] all_held_cycles_q;
  logic [NumPorts-1:0][HoldW-1:0] port_held_cycles_q;
  logic [NumPorts-1:0] port_long_held;
  logic long_hold_seen_q;
  logic error_queue_full_seen_q;
  logic [NumDests-1:0] in_event_q;
  logic [NumClasses-1:0] class_sent_q;
  logic refused_read_sent;
  logic first_event_seen_q;
  logic far_event_seen_q;
  event_id_t first_event_id_q;
  event_id_t header_id;
  logic [NumDests-1:0] header_beat;
  logic first_id_again;

  // Records read at ERR_HEAD0 and ERR_HEAD1
  logic head0_read;
  logic head1_read;
  logic [3:0] head_kind_q;
  logic jump_seen_q;
  event_id_t jump_id_q;
  logic sent_seen_q;
  event_id_t newest_sent_q;
  logic [OrphanSlots-1:0] orphan_valid_q;
  event_id_t [OrphanSlots-1:0] orphan_id_q;
  logic [SlotW-1:0] orphan_slot_q;
  logic orphan_record_read;
  logic orphan_timeout_read;
  logic orphan_event_sent;
  logic jump_event_sent;
  logic jump_record_after_sent;

  // First fragment of each port in a run
  logic run_start;
  logic accept_in_run_q;
  logic [NumPorts-1:0] first_done_q;
  logic [NumPorts-1:0][WordW-1:0] word_q;
  logic [NumPorts-1:0][WaitW-1:0] wait_q;
  logic [NumPorts-1:0][WaitW-1:0] header_age_q;
  event_id_t [NumPorts-1:0] frag_id_q;
  logic [NumPorts-1:0] first_hold_end;
  logic [NumPorts-1:0] other_header_recent;
  logic [NumPorts-1:0] other_header_during;
  logic agree_valid_q;
  event_id_t agree_id_q;
  logic lone_valid_q;
  event_id_t lone_id_q;
  logic [NumPorts-1:0] lone_port_q;
  logic agreed_event_sent;
  logic lone_event_sent;

  // Monitoring copies seen at the outputs
  localparam int unsigned MonSkipsQueue = 4;
  localparam int unsigned MonSkipsCharge = 8;
  event_id_t [NumDests-1:0] out_id_q;
  logic [NumDests-1:0] out_copy_q;
  event_id_t [NumDests-1:0] beat_id;
  logic [NumDests-1:0] beat_copy;
  logic [NumDests-1:0] copy_end;
  logic [NumDests-1:0] primary_end;
  logic [NumDests-1:0] primary_start;
  logic [NumDests-1:0] monitored_start;
  logic copy_sent;
  logic copy_meets_primary_end;
  logic copy_meets_primary_start;
  logic copy_done_q;
  event_id_t copy_done_id_q;
  logic copy_before_primary;
  logic copy_data_error;
  logic [15:0] mon_cells_q;
  logic mon_cells_write;
  logic skip_queue_read;
  logic skip_charge_read;
  logic charged_at_cap;

  // Spy, as its registers show it
  localparam int unsigned LongWaitCycles = 64;
  localparam int unsigned WaitCountW = $clog2(SpyWaitLimit + 1);
  logic write_done;
  logic spy_ctrl_write;
  logic arm_write;
  logic release_write;
  logic status_read;
  logic spy_wait_address;
  logic spy_read_refused;
  logic spy_frozen_q;
  logic [1:0] arm_mode_q;
  logic frozen_id_valid_q;
  event_id_t frozen_id_q;
  logic frozen_primary_done_q;
  logic [WaitCountW-1:0] spy_wait_q;
  logic frozen_primary_end;
  logic frozen_copy_end;

  assign read_done = psel_i && penable_i && pready_i && !pwrite_i;
  assign port_held = frag_tvalid_i & ~frag_tready_i;
  assign all_ports_held = &port_held;

  // Count the cycles each port is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_held_cycles_q <= '0;
      all_held_cycles_q  <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!port_held[p]) port_held_cycles_q[p] <= '0;
        else if (!port_long_held[p]) port_held_cycles_q[p] <= port_held_cycles_q[p] + 1'b1;
      end
      if (!all_ports_held) all_held_cycles_q <= '0;
      else if (all_held_cycles_q != HoldW'(HoldCycles))
        all_held_cycles_q <= all_held_cycles_q + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_long_held[p] = port_held_cycles_q[p] == HoldW'(HoldCycles);
    end
  end

  // Remember what the run has shown so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_hold_seen_q <= 1'b0;
      error_queue_full_seen_q <= 1'b0;
      in_event_q <= '0;
      class_sent_q <= '0;
    end else begin
      if (|port_long_held) long_hold_seen_q <= 1'b1;
      if (busy_cause_i[BusyErrorQueue]) error_queue_full_seen_q <= 1'b1;
      for (int d = 0; d < NumDests; d++) begin
        if (evt_tvalid_i[d] && evt_tready_i[d]) begin
          if (!in_event_q[d]) class_sent_q[class_t'(evt_tdata_i[d])] <= 1'b1;
          in_event_q[d] <= !evt_tlast_i[d];
        end
      end
    end
  end

  // Remember the first event ID since reset and whether an ID 2^31 or more
  // past it has left, so that the first ID leaving again has come round
  // after the wrap
  always_comb begin
    header_id = '0;
    first_id_again = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      header_beat[d] = evt_tvalid_i[d] && evt_tready_i[d] && !in_event_q[d];
      if (header_beat[d]) begin
        header_id = evt_tdata_i[d][63:32];
        if (first_event_seen_q && far_event_seen_q && header_id == first_event_id_q) begin
          first_id_again = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_event_seen_q <= 1'b0;
      far_event_seen_q   <= 1'b0;
      first_event_id_q   <= '0;
    end else if (|header_beat) begin
      if (!first_event_seen_q) begin
        first_event_seen_q <= 1'b1;
        first_event_id_q   <= header_id;
      end else if (header_id - first_event_id_q >= 32'h8000_0000) begin
        far_event_seen_q <= 1'b1;
      end
    end
  end

  // Find a read of EVENTS_REFUSED that is not zero for a class with events sent
  always_comb begin
    refused_read_sent = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (read_done && paddr_i == RegClassStatBase + ApbAddrW'(ClassStatStride * c) +
          ClassStatRefused && prdata_i != '0 && class_sent_q[c]) begin
        refused_read_sent = 1'b1;
      end
    end
  end

  // Pair the two words of each record read
  assign head0_read = read_done && paddr_i == RegErrHead;
  assign head1_read = read_done && paddr_i == RegErrHead + ApbAddrW'(4);
  assign orphan_record_read = head1_read && head_kind_q == RecordOrphanType;

  always_comb begin
    orphan_timeout_read = 1'b0;
    orphan_event_sent   = 1'b0;
    for (int s = 0; s < OrphanSlots; s++) begin
      if (orphan_valid_q[s] && head1_read && prdata_i == orphan_id_q[s] &&
          (head_kind_q == 4'(ErrTimeoutDiscarded) || head_kind_q == 4'(ErrTimeoutForwarded))) begin
        orphan_timeout_read = 1'b1;
      end
      if (orphan_valid_q[s] && |header_beat && header_id == orphan_id_q[s]) begin
        orphan_event_sent = 1'b1;
      end
    end
  end

  // An event at or up to the reach past the out-of-window ID has left
  assign jump_event_sent = jump_seen_q && |header_beat && header_id - jump_id_q <= JumpReach;
  assign jump_record_after_sent = head1_read && head_kind_q == RecordWindowType && sent_seen_q &&
      newest_sent_q - prdata_i <= JumpReach;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_kind_q <= '0;
      jump_seen_q <= 1'b0;
      jump_id_q <= '0;
      sent_seen_q <= 1'b0;
      newest_sent_q <= '0;
      orphan_valid_q <= '0;
      orphan_id_q <= '0;
      orphan_slot_q <= '0;
    end else begin
      if (head0_read) head_kind_q <= prdata_i[3:0];
      if (head1_read && head_kind_q == RecordWindowType) begin
        jump_seen_q <= 1'b1;
        jump_id_q   <= prdata_i;
      end
      if (orphan_record_read) begin
        orphan_valid_q[orphan_slot_q] <= 1'b1;
        orphan_id_q[orphan_slot_q] <= prdata_i;
        orphan_slot_q <= orphan_slot_q + 1'b1;
      end
      if (|header_beat && (!sent_seen_q || (header_id - newest_sent_q != '0 &&
                                              header_id - newest_sent_q < 32'h8000_0000))) begin
        sent_seen_q   <= 1'b1;
        newest_sent_q <= header_id;
      end
    end
  end

  // Start a run at reset and at an accepted RUN_START
  assign run_start = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i &&
      paddr_i == RegCtrl && pwdata_i[CtrlRunStart];

  // Find the end of a long hold of each port's first fragment in a run, and
  // whether another port took a header in the last cycles or during the hold
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      first_hold_end[p] = frag_tvalid_i[p] && frag_tready_i[p] && !first_done_q[p] &&
          wait_q[p] >= WaitW'(HoldCycles);
      other_header_recent[p] = 1'b0;
      other_header_during[p] = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        if (q != p && header_age_q[q] <= WaitW'(AgreeCycles)) other_header_recent[p] = 1'b1;
        if (q != p && header_age_q[q] <= wait_q[p]) other_header_during[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_in_run_q <= 1'b0;
      first_done_q <= '0;
      word_q <= '0;
      wait_q <= '0;
      header_age_q <= '1;
      frag_id_q <= '0;
      agree_valid_q <= 1'b0;
      agree_id_q <= '0;
      lone_valid_q <= 1'b0;
      lone_id_q <= '0;
      lone_port_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (header_age_q[p] != '1) header_age_q[p] <= header_age_q[p] + 1'b1;
        if (frag_tvalid_i[p] && !frag_tready_i[p]) begin
          if (wait_q[p] != '1) wait_q[p] <= wait_q[p] + 1'b1;
        end else begin
          wait_q[p] <= '0;
        end
        if (frag_tvalid_i[p] && frag_tready_i[p]) begin
          if (word_q[p] == WordW'(1)) frag_id_q[p] <= frag_tdata_i[p];
          if (word_q[p] == WordW'(2)) header_age_q[p] <= '0;
          if (frag_tlast_i[p]) begin
            word_q[p] <= '0;
            first_done_q[p] <= 1'b1;
          end else if (word_q[p] != '1) begin
            word_q[p] <= word_q[p] + 1'b1;
          end
        end
        if (first_hold_end[p] && !accept_in_run_q) begin
          if (other_header_recent[p]) begin
            agree_valid_q <= 1'b1;
            agree_id_q <= frag_id_q[p];
          end else if (!other_header_during[p]) begin
            lone_valid_q <= 1'b1;
            lone_id_q <= frag_id_q[p];
            lone_port_q <= NumPorts'(1) << p;
          end
        end
      end
      if (trig_tvalid_i && trig_tready_i) accept_in_run_q <= 1'b1;
      if (run_start) begin
        accept_in_run_q <= 1'b0;
        first_done_q <= '0;
        agree_valid_q <= 1'b0;
        lone_valid_q <= 1'b0;
      end
    end
  end

  // Check the first event that leaves with the held fragment's ID
  always_comb begin
    agreed_event_sent = 1'b0;
    lone_event_sent   = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      if (header_beat[d] && agree_valid_q && evt_tdata_i[d][63:32] == agree_id_q && $countones(
              evt_tdata_i[d][111:96]
          ) >= 2) begin
        agreed_event_sent = 1'b1;
      end
      if (header_beat[d] && lone_valid_q && evt_tdata_i[d][63:32] == lone_id_q &&
          |(evt_tdata_i[d][96+:NumPorts] & lone_port_q)) begin
        lone_event_sent = 1'b1;
      end
    end
  end

  // Follow the event of each output beat, and its copy bit
  always_comb begin
    for (int d = 0; d < NumDests; d++) begin
      beat_id[d] = header_beat[d] ? evt_tdata_i[d][63:32] : out_id_q[d];
      beat_copy[d] = header_beat[d] ? evt_tdata_i[d][4] : out_copy_q[d];
      copy_end[d] = evt_tvalid_i[d] && evt_tready_i[d] && evt_tlast_i[d] && beat_copy[d];
      primary_end[d] = evt_tvalid_i[d] && evt_tready_i[d] && evt_tlast_i[d] && !beat_copy[d];
      primary_start[d] = header_beat[d] && !evt_tdata_i[d][4];
      monitored_start[d] = primary_start[d] && evt_tdata_i[d][5];
    end
  end

  // Pair a copy's last beat with its primary's first or last beat
  always_comb begin
    copy_sent = 1'b0;
    copy_meets_primary_end = 1'b0;
    copy_meets_primary_start = 1'b0;
    copy_before_primary = 1'b0;
    copy_data_error = 1'b0;
    for (int a = 0; a < NumDests; a++) begin
      if (header_beat[a] && evt_tdata_i[a][4]) copy_sent = 1'b1;
      if (copy_end[a] && evt_tdata_i[a][32]) copy_data_error = 1'b1;
      if (primary_start[a] && copy_done_q && evt_tdata_i[a][63:32] == copy_done_id_q) begin
        copy_before_primary = 1'b1;
      end
      for (int b = 0; b < NumDests; b++) begin
        if (a != b && copy_end[a] && beat_id[a] == beat_id[b]) begin
          if (primary_end[b]) copy_meets_primary_end = 1'b1;
          if (primary_start[b]) copy_meets_primary_start = 1'b1;
        end
      end
    end
  end

  // Watch the monitoring registers on the register port
  assign mon_cells_write = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i &&
      paddr_i == RegMonCells;
  assign charged_at_cap = read_done && paddr_i == RegMonCharged && prdata_i != '0 &&
      prdata_i[15:0] == mon_cells_q;

  always_comb begin
    skip_queue_read  = 1'b0;
    skip_charge_read = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (read_done && prdata_i != '0) begin
        if (paddr_i == RegMonStatBase + ApbAddrW'(MonStatStride * c + MonSkipsQueue))
          skip_queue_read = 1'b1;
        if (paddr_i == RegMonStatBase + ApbAddrW'(MonStatStride * c + MonSkipsCharge))
          skip_charge_read = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_id_q <= '0;
      out_copy_q <= '0;
      copy_done_q <= 1'b0;
      copy_done_id_q <= '0;
      mon_cells_q <= 16'(MonCellsReset);
    end else begin
      for (int d = 0; d < NumDests; d++) begin
        if (header_beat[d]) begin
          out_id_q[d]   <= evt_tdata_i[d][63:32];
          out_copy_q[d] <= evt_tdata_i[d][4];
        end
        if (copy_end[d]) begin
          copy_done_q <= 1'b1;
          copy_done_id_q <= beat_id[d];
        end
      end
      if (mon_cells_write) mon_cells_q <= pwdata_i[15:0];
    end
  end

  // Follow the arming, the freeze and the frozen event from the register port
  assign write_done = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i;
  assign spy_ctrl_write = write_done && paddr_i == RegSpyCtrl;
  assign arm_write = spy_ctrl_write && pwdata_i[SpyCtrlArm] && !pwdata_i[SpyCtrlDisarm];
  assign release_write = spy_ctrl_write && pwdata_i[SpyCtrlRelease];
  assign status_read = read_done && paddr_i == RegSpyStatus && !pslverr_i;
  assign spy_wait_address = paddr_i == RegSpyFragLen || paddr_i == RegSpyFragInfo ||
      paddr_i == RegSpyData;
  assign spy_read_refused = read_done && spy_wait_address && pslverr_i;

  always_comb begin
    frozen_primary_end = 1'b0;
    frozen_copy_end = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      if (frozen_id_valid_q && beat_id[d] == frozen_id_q) begin
        if (primary_end[d]) frozen_primary_end = 1'b1;
        if (copy_end[d]) frozen_copy_end = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_frozen_q <= 1'b0;
      arm_mode_q <= '0;
      frozen_id_valid_q <= 1'b0;
      frozen_id_q <= '0;
      frozen_primary_done_q <= 1'b0;
      spy_wait_q <= '0;
    end else begin
      if (arm_write) arm_mode_q <= pwdata_i[SpyCtrlModeLow+:2];
      if (status_read) spy_frozen_q <= prdata_i[SpyStatusFrozen];
      if (release_write) begin
        spy_frozen_q <= 1'b0;
        frozen_id_valid_q <= 1'b0;
      end
      if (read_done && paddr_i == RegSpyEventId && spy_frozen_q && !frozen_id_valid_q) begin
        frozen_id_valid_q <= 1'b1;
        frozen_id_q <= prdata_i;
        frozen_primary_done_q <= 1'b0;
      end
      if (frozen_primary_end) frozen_primary_done_q <= 1'b1;
      if (psel_i && penable_i && !pready_i) spy_wait_q <= spy_wait_q + 1'b1;
      else spy_wait_q <= '0;
    end
  end

  // Cover points of the test plan
  `EVB_COVER(table_pressure, busy_cause_i[BusyTablePressure])
  `EVB_COVER(trigger_fifo_full, busy_cause_i[BusyTrigFifoFull])
  `EVB_COVER(handles_low, busy_cause_i[BusyHandlesLow])
  `EVB_COVER(error_records_lost,
             error_queue_full_seen_q && read_done && paddr_i == RegErrRecordsLost && prdata_i != '0)
  `EVB_COVER(lossy_refused_class_sent, refused_read_sent)
  `EVB_COVER(every_port_held, all_held_cycles_q == HoldW'(HoldCycles) && all_ports_held)
  `EVB_COVER(buffer_full_outputs_stalled,
             busy_cause_i[BusyBufferSpace] && evt_tready_i == '0 && |port_long_held)
  // Compare sampled values only, because the testbench counts a checked
  // record in a task that runs at the clock edge.
  `EVB_COVER(timeout_record_checked, timeout_checked_i != $past(timeout_checked_i))
  `EVB_COVER(out_of_order_open, read_done && paddr_i == RegOutOfOrderOpens && prdata_i != '0)
  `EVB_COVER(event_id_wrapped, first_id_again)
  `EVB_COVER(out_of_order_retry_held,
             long_hold_seen_q && read_done && paddr_i == RegOutOfOrderFull && prdata_i != '0)
  `EVB_COVER(out_of_window_record, head0_read && prdata_i[3:0] == RecordWindowType)
  `EVB_COVER(jump_confirmed_built, jump_event_sent || jump_record_after_sent)
  `EVB_COVER(run_start_agreement, agreed_event_sent)
  `EVB_COVER(one_port_start, lone_event_sent)
  `EVB_COVER(orphan_accept_later, orphan_timeout_read || orphan_event_sent)
  `EVB_COVER(mon_copy_sent, copy_sent)
  `EVB_COVER(mon_monitored_primary, |monitored_start)
  `EVB_COVER(mon_copy_before_primary, copy_before_primary)
  `EVB_COVER(mon_copy_meets_primary_end, copy_meets_primary_end)
  `EVB_COVER(mon_copy_meets_primary_start, copy_meets_primary_start)
  `EVB_COVER(mon_skip_queue, skip_queue_read)
  `EVB_COVER(mon_skip_charge, skip_charge_read)
  `EVB_COVER(mon_charged_at_cap, charged_at_cap)
  `EVB_COVER(mon_copy_data_error, copy_data_error)
  `EVB_COVER(mon_copy_ends_space_busy, |copy_end && busy_cause_i[BusyBufferSpace])
  `EVB_COVER(
      spy_freeze_id,
      status_read && prdata_i[SpyStatusFrozen] && !spy_frozen_q && arm_mode_q == 2'(SpyMatchId))
  `EVB_COVER(
      spy_freeze_class,
      status_read && prdata_i[SpyStatusFrozen] && !spy_frozen_q && arm_mode_q == 2'(SpyMatchClass))
  `EVB_COVER(
      spy_freeze_dest,
      status_read && prdata_i[SpyStatusFrozen] && !spy_frozen_q && arm_mode_q == 2'(SpyMatchDest))
  `EVB_COVER(spy_miss, read_done && paddr_i == evb_tb_pkg::SpyMissesStatistic && prdata_i != '0)
  `EVB_COVER(spy_release_before_done, release_write && frozen_id_valid_q && !frozen_primary_done_q)
  `EVB_COVER(spy_release_after_done, release_write && frozen_id_valid_q && frozen_primary_done_q)
  `EVB_COVER(spy_release_meets_end, release_write && frozen_primary_end)
  `EVB_COVER(spy_frozen_copied, frozen_copy_end)
  `EVB_COVER(spy_wait_state, psel_i && penable_i && !pready_i && spy_wait_address)
  `EVB_COVER(spy_long_wait,
             read_done && spy_wait_address && spy_wait_q >= WaitCountW'(LongWaitCycles))
  `EVB_COVER(spy_data_error, status_read && prdata_i[SpyStatusDataError])
  `EVB_COVER(spy_link_error, status_read && prdata_i[SpyStatusLinkError])
  `EVB_COVER(spy_read_refused_frozen, spy_read_refused && spy_frozen_q)
  `EVB_COVER(spy_read_refused_idle, spy_read_refused && !spy_frozen_q)
  `EVB_COVER(spy_reset_frozen, spy_frozen_resets_i != $past(spy_frozen_resets_i))
  `EVB_COVER(spy_reset_armed, spy_armed_resets_i != $past(spy_armed_resets_i))

endmodule

bind tb_evb_top tb_evb_cover u_cover (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .frag_tdata_i       (frag_tdata),
    .frag_tvalid_i      (frag_tvalid),
    .frag_tlast_i       (frag_tlast),
    .frag_tready_i      (frag_tready),
    .trig_tvalid_i      (trig_tvalid),
    .trig_tready_i      (trig_tready),
    .evt_tdata_i        (evt_tdata),
    .evt_tlast_i        (evt_tlast),
    .evt_tvalid_i       (evt_tvalid),
    .evt_tready_i       (evt_tready),
    .busy_cause_i       (busy_cause),
    .paddr_i            (paddr),
    .psel_i             (psel),
    .penable_i          (penable),
    .pwrite_i           (pwrite),
    .pwdata_i           (pwdata),
    .prdata_i           (prdata),
    .pready_i           (pready),
    .pslverr_i          (pslverr),
    .timeout_checked_i  (timeout_checked),
    .spy_frozen_resets_i(spy_frozen_resets),
    .spy_armed_resets_i (spy_armed_resets)
);
