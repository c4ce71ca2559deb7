// Registers, statistics and error records

`include "evb_assert.svh"

module evb_csr
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    // Protection attributes carry no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // Configuration and commands
    output cfg_t cfg_o,
    output logic run_start_o,
    output logic busy_force_o,
    output logic stats_clear_o,

    // Drained check
    input  handle_count_t                free_handles_i,
    input  port_mask_t                   in_fragment_i,
    input  logic                         trig_fifo_empty_i,
    input  logic          [NumDests-1:0] egress_idle_i,
    input  logic                         walker_idle_i,
    input  logic                         alloc_idle_i,
    input  logic                         sched_idle_i,
    output logic                         drained_o,
    output logic                         leak_check_o,
    input  logic                         leak_i,
    input  cell_count_t                  leak_cells_i,

    // Status
    input cell_count_t                     free_cells_i,
    input cam_count_t                      cam_used_i,
    input cell_count_t                     mon_charged_i,
    input cell_count_t                     spy_charged_i,
    input logic                            busy_i,
    input busy_mask_t                      busy_cause_i,
    input stat_t       [NumBusyCauses-1:0] busy_time_i,

    // Statistics events
    input ingress_stat_t [NumPorts-1:0] ingress_stat_i,
    input table_stat_t                  table_stat_i,
    input ecc_stat_t                    buffer_ecc_i,
    input ecc_stat_t                    link_ecc_i,
    input logic          [         2:0] double_free_i,
    input egress_stat_t  [NumDests-1:0] egress_stat_i,
    input mon_stat_t                    mon_stat_i,

    // Error records
    input  logic       [NumErrorSlots-1:0] err_valid_i,
    input  error_rec_t [NumErrorSlots-1:0] err_i,
    output logic                           error_queue_full_o,

    // Spy control, state and register reads
    output spy_ctrl_t  spy_ctrl_o,
    input  logic       spy_armed_i,
    input  logic       spy_frozen_i,
    input  logic       spy_freeze_i,
    input  logic       spy_miss_i,
    // Only the fields that the record registers show are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_rec_t spy_record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spy_flags_t spy_flags_i,
    output logic       spy_req_valid_o,
    output spy_req_t   spy_req_o,
    input  logic       spy_rsp_valid_i,
    input  spy_rsp_t   spy_rsp_i
);

  localparam int unsigned PortStats = 4;
  localparam int unsigned ClassStats = 8;
  localparam int unsigned GlobalStats = 12;
  localparam int unsigned MonStats = 3;
  localparam int unsigned BusyTimeWords = 8;
  localparam int unsigned LiveWords = 16;
  localparam int unsigned SpyWords = 12;
  localparam int unsigned GlobalWords = 17;
  localparam int unsigned ClassWords = 8;
  localparam int unsigned QueueCountW = $clog2(ErrorQueueDepth + 1);
  localparam int unsigned LostW = $clog2(NumErrorSlots + 1);

  typedef logic [ApbDataW-1:0] apb_word_t;

  // Address map regions, by paddr[11:8]
  localparam logic [3:0] RegionLive = 4'h0;
  localparam logic [3:0] RegionGlobalCfg = 4'h1;
  localparam logic [3:0] RegionClassCfg = 4'h2;
  localparam logic [3:0] RegionPortStat = 4'h4;
  localparam logic [3:0] RegionClassStat = 4'h5;
  localparam logic [3:0] RegionBusyTime = 4'h6;

  localparam logic [NumIrqCauses-1:0] StickyCauses = ~(NumIrqCauses'(1) << IrqErrRecord);

  // APB state
  logic ready_q;
  logic [ApbAddrW-1:0] addr_q;
  logic [ApbDataW-1:0] rdata_q;
  logic pslverr_q;
  logic mapped_q;
  logic guarded_q;
  logic reject_q;
  logic [ApbDataW-1:0] read_value;
  logic read_mapped;
  logic read_guarded;
  logic setup_reject;
  logic setup;
  logic access;
  logic write_commit;
  logic write_reject;
  logic run_start_request;
  logic spy_read;
  logic spy_read_setup;
  logic spy_answer;
  logic spy_wait_q;
  logic spy_data_q;
  apb_word_t merged;
  stat_t [BusyTimeWords-1:0] busy_time;

  // Configuration
  cfg_t cfg;
  apb_word_t [GlobalWords-1:0] global_word;
  apb_word_t [NumClasses-1:0][ClassWords-1:0] class_word;

  // Live registers
  logic busy_force_q;
  logic run_start_q;
  logic stats_clear_q;
  logic [NumIrqCauses-1:0] irq_status_q;
  logic [NumIrqCauses-1:0] irq_status_d;
  logic [NumIrqCauses-1:0] irq_set;
  logic [NumIrqCauses-1:0] irq_clear;
  logic [NumIrqCauses-1:0] irq_enable_q;
  logic [NumIrqCauses-1:0] irq_status_view;
  logic err_pop;

  // Spy registers
  logic spy_arm_q;
  logic spy_disarm_q;
  logic spy_unfreeze_q;
  logic spy_frozen_view;
  logic spy_frozen_setup_q;
  spy_mode_e spy_mode_q;
  event_id_t spy_match_q;
  logic [SpySelectW-1:0] spy_select_q;
  logic [SpyWordW-1:0] spy_word_q;
  logic spy_word_step;

  // Drained state
  logic drained_now;
  logic drained_q;
  logic leak_check_q;

  // Error queue and statistics
  logic [ErrorRecordWords-1:0][ApbDataW-1:0] err_head;
  logic [QueueCountW-1:0] err_count;
  logic err_full;
  logic [LostW-1:0] err_lost;
  stat_t [NumPorts-1:0][PortStats-1:0] port_stat;
  stat_t [NumClasses-1:0][ClassStats-1:0] class_stat;
  stat_t [GlobalStats-1:0] global_stat;
  stat_t [NumClasses-1:0][MonStats-1:0] mon_stat;

  // Pad the busy times to a power of two for the read index
  always_comb begin
    busy_time = '0;
    busy_time[NumBusyCauses-1:0] = busy_time_i;
  end

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // Decode and read in the setup phase
  // Every word is gated by its own decoded select and the words are ORed, so
  // an address bit drives a few decoders rather than the select of every mux.
  always_comb begin
    logic [3:0] region;
    logic aligned;
    logic live_hit;
    logic spy_hit;
    logic global_hit;
    logic class_hit;
    logic port_stat_hit;
    logic class_stat_hit;
    logic global_stat_hit;
    logic mon_charged_hit;
    logic mon_stat_hit;
    logic busy_time_hit;
    apb_word_t [LiveWords-1:0] live_word;
    apb_word_t [SpyWords-1:0] spy_word;

    region = paddr_i[11:8];
    aligned = (paddr_i[1:0] == 2'b00);

    // Live registers
    live_word = '0;
    live_word[RegId[5:2]] = BlockId;
    live_word[RegCtrl[5:2]][CtrlBusyForce] = busy_force_q;
    live_word[RegStatus[5:2]][StatusDrained] = drained_q;
    live_word[RegStatus[5:2]][StatusCfgInvalid] = cfg.invalid;
    live_word[RegStatus[5:2]][StatusBusy] = busy_i;
    live_word[RegIrqStatus[5:2]][NumIrqCauses-1:0] = irq_status_view;
    live_word[RegIrqEnable[5:2]][NumIrqCauses-1:0] = irq_enable_q;
    live_word[RegBusyStatus[5:2]][NumBusyCauses-1:0] = busy_cause_i;
    live_word[RegFreeCells[5:2]] = ApbDataW'(free_cells_i);
    live_word[RegFreeHandles[5:2]] = ApbDataW'(free_handles_i);
    live_word[RegCamUsed[5:2]] = ApbDataW'(cam_used_i);
    live_word[RegErrCount[5:2]] = ApbDataW'(err_count);
    for (int unsigned w = 0; w < ErrorRecordWords; w++) begin
      live_word[RegErrHead[5:2]+4'(w)] = err_head[w];
    end

    // Spy registers; the descriptor and data words come from the spy itself
    spy_word = '0;
    spy_word[RegSpyCtrl[5:2]][SpyCtrlModeLow+:2] = spy_mode_q;
    spy_word[RegSpyMatch[5:2]] = spy_match_q;
    spy_word[RegSpyStatus[5:2]][SpyStatusArmed] = spy_armed_i;
    spy_word[RegSpyStatus[5:2]][SpyStatusFrozen] = spy_frozen_view;
    spy_word[RegSpyStatus[5:2]][SpyStatusDataError] = spy_flags_i.data_error;
    spy_word[RegSpyStatus[5:2]][SpyStatusLinkError] = spy_flags_i.link_error;
    spy_word[RegSpyStatus[5:2]][SpyStatusTimeout] = spy_flags_i.timeout;
    spy_word[RegSpyCharged[5:2]] = ApbDataW'(spy_charged_i);
    spy_word[RegSpyEventId[5:2]] = spy_record_i.event_id;
    spy_word[RegSpyEventInfo[5:2]][BcidW-1:0] = spy_record_i.bcid;
    spy_word[RegSpyEventInfo[5:2]][16+:ClassW] = spy_record_i.cls;
    spy_word[RegSpyEventInfo[5:2]][20+:DestW] = spy_record_i.dest;
    spy_word[RegSpyEventInfo[5:2]][24+:$bits(event_status_t)] = spy_record_i.status;
    spy_word[RegSpyPorts[5:2]][NumPorts-1:0] = spy_record_i.received;
    spy_word[RegSpyPorts[5:2]][16+:NumPorts] = spy_record_i.expected;
    spy_word[RegSpySelect[5:2]][SpySelectW-1:0] = spy_select_q;
    spy_word[RegSpyWord[5:2]][SpyWordW-1:0] = spy_word_q;

    // Decode the groups; the statistics of ports the build lacks read zero
    live_hit = aligned && (region == RegionLive) && (paddr_i[7:6] == 2'b00) &&
        (paddr_i[5:2] != RegErrPop[5:2] + 4'd1);
    mon_charged_hit = aligned && (paddr_i == RegMonCharged);
    spy_hit = aligned && (region == RegionLive) && (paddr_i[7:6] == RegSpyCtrl[7:6]) &&
        (paddr_i[5:2] <= RegSpyData[5:2]);
    global_hit = aligned && (region == RegionGlobalCfg) &&
        ((paddr_i[7:6] == 2'b00) || (paddr_i[7:2] == RegSpyCells[7:2]));
    class_hit = aligned && (region == RegionClassCfg) && !paddr_i[7] &&
        (paddr_i[4:2] <= ClassMonPrescale[4:2]);
    port_stat_hit = aligned && (region == RegionPortStat);
    class_stat_hit = aligned && (region == RegionClassStat) && !paddr_i[7];
    global_stat_hit = aligned && (region == RegionClassStat) && (paddr_i[7:6] == 2'b10) &&
        (32'(paddr_i[5:2]) < GlobalStats);
    mon_stat_hit = aligned && (region == RegionClassStat) && (paddr_i[7:6] == 2'b11) &&
        (32'(paddr_i[3:2]) < MonStats);
    busy_time_hit = aligned && (region == RegionBusyTime) && (paddr_i[7:5] == 3'b000) &&
        (32'(paddr_i[4:2]) < NumBusyCauses);

    read_mapped = live_hit || mon_charged_hit || spy_hit || global_hit || class_hit ||
        port_stat_hit || class_stat_hit || global_stat_hit || mon_stat_hit || busy_time_hit;
    read_guarded = global_hit || class_hit;
    spy_read = spy_hit && ((paddr_i[5:2] == RegSpyFragLen[5:2]) ||
        (paddr_i[5:2] == RegSpyFragInfo[5:2]) || (paddr_i[5:2] == RegSpyData[5:2]));

    // OR the selected words together
    read_value = mon_charged_hit ? ApbDataW'(mon_charged_i) : '0;
    for (int unsigned w = 0; w < LiveWords; w++) begin
      if (live_hit && (paddr_i[5:2] == 4'(w))) begin
        read_value = read_value | live_word[w];
      end
    end
    for (int unsigned w = 0; w < SpyWords; w++) begin
      if (spy_hit && (paddr_i[5:2] == 4'(w))) begin
        read_value = read_value | spy_word[w];
      end
    end
    for (int unsigned w = 0; w < GlobalWords; w++) begin
      if (global_hit && (paddr_i[6:2] == 5'(w))) begin
        read_value = read_value | global_word[w];
      end
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned k = 0; k < ClassWords; k++) begin
        if (class_hit && (paddr_i[6:5] == 2'(c)) && (paddr_i[4:2] == 3'(k))) begin
          read_value = read_value | class_word[c][k];
        end
        if (class_stat_hit && (paddr_i[6:5] == 2'(c)) && (paddr_i[4:2] == 3'(k))) begin
          read_value = read_value | class_stat[c][k];
        end
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned k = 0; k < PortStats; k++) begin
        if (port_stat_hit && (paddr_i[7:4] == 4'(p)) && (paddr_i[3:2] == 2'(k))) begin
          read_value = read_value | port_stat[p][k];
        end
      end
    end
    for (int unsigned k = 0; k < GlobalStats; k++) begin
      if (global_stat_hit && (paddr_i[5:2] == 4'(k))) begin
        read_value = read_value | global_stat[k];
      end
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned k = 0; k < MonStats; k++) begin
        if (mon_stat_hit && (paddr_i[5:4] == 2'(c)) && (paddr_i[3:2] == 2'(k))) begin
          read_value = read_value | mon_stat[c][k];
        end
      end
    end
    for (int unsigned k = 0; k < BusyTimeWords; k++) begin
      if (busy_time_hit && (paddr_i[4:2] == 3'(k))) begin
        read_value = read_value | busy_time[k];
      end
    end
  end

  // Decide a reject in the setup phase from the drained state of that cycle,
  // which is the state the access phase would see registered
  assign run_start_request = (paddr_i == RegCtrl) && pstrb_i[0] && pwdata_i[CtrlRunStart];
  assign setup_reject = pwrite_i && read_mapped && (read_guarded || run_start_request) &&
      !drained_now;

  // Ask the spy for a descriptor or data word in the setup phase. It answers
  // at most SpyWaitLimit - 1 cycles later and the answer is registered, so
  // the access phase stays within SpyWaitLimit cycles.
  assign spy_read_setup = setup && !pwrite_i && spy_read;
  assign spy_answer = spy_wait_q && spy_rsp_valid_i;

  always_comb begin
    spy_req_o.port = spy_select_q;
    spy_req_o.word = spy_word_q;
    if (paddr_i[5:2] == RegSpyFragLen[5:2]) begin
      spy_req_o.op = SpyOpLength;
    end else if (paddr_i[5:2] == RegSpyFragInfo[5:2]) begin
      spy_req_o.op = SpyOpInfo;
    end else begin
      spy_req_o.op = SpyOpData;
    end
  end

  assign spy_req_valid_o = spy_read_setup;

  // Register the response in the setup phase for the access phase, or hold
  // the wait states of a spy read until its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      addr_q     <= '0;
      rdata_q    <= '0;
      pslverr_q  <= 1'b0;
      mapped_q   <= 1'b0;
      guarded_q  <= 1'b0;
      reject_q   <= 1'b0;
      spy_wait_q <= 1'b0;
      spy_data_q <= 1'b0;
    end else begin
      if (spy_wait_q) begin
        ready_q    <= spy_rsp_valid_i;
        rdata_q    <= (spy_answer && !spy_rsp_i.error) ? spy_rsp_i.data : '0;
        pslverr_q  <= spy_answer && spy_rsp_i.error;
        spy_wait_q <= !spy_rsp_valid_i;
      end else begin
        ready_q    <= !spy_read_setup;
        rdata_q    <= (setup && !pwrite_i) ? read_value : '0;
        pslverr_q  <= setup && (!read_mapped || setup_reject);
        spy_wait_q <= spy_read_setup;
      end
      if (setup) begin
        addr_q    <= paddr_i;
        mapped_q  <= read_mapped;
        guarded_q <= read_guarded;
        reject_q  <= setup_reject;
      end
      if (spy_read_setup) begin
        spy_data_q <= (spy_req_o.op == SpyOpData);
      end
    end
  end

  assign write_reject = access && pwrite_i && reject_q;
  assign write_commit = access && pwrite_i && ready_q && mapped_q && !reject_q;

  assign pready_o = ready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = rdata_q;

  // Merge the written bytes into the live register being written
  always_comb begin
    apb_word_t old_value;
    old_value = '0;
    case (addr_q)
      RegIrqEnable: old_value[NumIrqCauses-1:0] = irq_enable_q;
      RegSpyMatch: old_value = spy_match_q;
      RegSpySelect: old_value[SpySelectW-1:0] = spy_select_q;
      RegSpyWord: old_value[SpyWordW-1:0] = spy_word_q;
      default: ;
    endcase
    for (int unsigned b = 0; b < ApbDataW / 8; b++) begin
      merged[8*b+:8] = pstrb_i[b] ? pwdata_i[8*b+:8] : old_value[8*b+:8];
    end
  end

  // Update the interrupt causes. A cause raised in the cycle of its clear
  // stays set, so the set is applied after the clear.
  always_comb begin
    irq_set = '0;
    irq_set[IrqCfgReject] = write_reject;
    irq_set[IrqEccUncorrectable] = (buffer_ecc_i.uncorrectable != '0) ||
        (link_ecc_i.uncorrectable != '0);
    irq_set[IrqDoubleFree] = (double_free_i != '0);
    irq_set[IrqLeak] = leak_i;
    irq_set[IrqErrRecordLost] = (err_lost != '0);
    irq_set[IrqEccCorrected] = (buffer_ecc_i.corrected != '0) || (link_ecc_i.corrected != '0);
    irq_set[IrqSpyFrozen] = spy_freeze_i;
    irq_clear = '0;
    if (write_commit && (addr_q == RegIrqStatus)) begin
      irq_clear = merged[NumIrqCauses-1:0];
    end
    irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & StickyCauses;
  end

  assign err_pop = write_commit && (addr_q == RegErrPop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_force_q  <= 1'b0;
      run_start_q   <= 1'b0;
      stats_clear_q <= 1'b0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
    end else begin
      irq_status_q  <= irq_status_d;
      run_start_q   <= 1'b0;
      stats_clear_q <= 1'b0;
      if (write_commit && (addr_q == RegCtrl) && pstrb_i[0]) begin
        run_start_q   <= pwdata_i[CtrlRunStart];
        busy_force_q  <= pwdata_i[CtrlBusyForce];
        stats_clear_q <= pwdata_i[CtrlStatsClear];
      end
      if (write_commit && (addr_q == RegIrqEnable)) begin
        irq_enable_q <= merged[NumIrqCauses-1:0];
      end
    end
  end

  // Show FROZEN clear while the release pulse is out. The freeze ends at the
  // end of that cycle, and a freeze that follows could otherwise be released
  // by a second release set up in it.
  assign spy_frozen_view = spy_frozen_i && !spy_unfreeze_q;

  // Judge a release on FROZEN as a read in its place would show it, from the
  // setup phase. A release written just before the freeze shows up would
  // otherwise end a freeze that software has not seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_frozen_setup_q <= 1'b0;
    end else if (setup) begin
      spy_frozen_setup_q <= spy_frozen_view;
    end
  end

  // Take the spy writes. The commands pulse in the cycle after the access,
  // and DISARM wins over ARM in one write.
  assign spy_word_step = spy_answer && !spy_rsp_i.error && spy_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spy_arm_q      <= 1'b0;
      spy_disarm_q   <= 1'b0;
      spy_unfreeze_q <= 1'b0;
      spy_mode_q     <= SpyMatchId;
      spy_match_q    <= '0;
      spy_select_q   <= '0;
      spy_word_q     <= '0;
    end else begin
      spy_arm_q      <= 1'b0;
      spy_disarm_q   <= 1'b0;
      spy_unfreeze_q <= 1'b0;
      if (write_commit && (addr_q == RegSpyCtrl) && pstrb_i[0]) begin
        spy_arm_q      <= pwdata_i[SpyCtrlArm] && !pwdata_i[SpyCtrlDisarm];
        spy_disarm_q   <= pwdata_i[SpyCtrlDisarm];
        spy_unfreeze_q <= pwdata_i[SpyCtrlRelease] && spy_frozen_setup_q;
        if (pwdata_i[SpyCtrlArm]) begin
          spy_mode_q <= spy_mode_e'(pwdata_i[SpyCtrlModeLow+:2]);
        end
      end
      if (write_commit && (addr_q == RegSpyMatch)) begin
        spy_match_q <= merged;
      end
      if (write_commit && (addr_q == RegSpySelect)) begin
        spy_select_q <= merged[SpySelectW-1:0];
      end
      if (write_commit && (addr_q == RegSpyWord)) begin
        spy_word_q <= merged[SpyWordW-1:0];
      end else if (spy_word_step) begin
        spy_word_q <= spy_word_q + 1'b1;
      end
    end
  end

  always_comb begin
    spy_ctrl_o.arm      = spy_arm_q;
    spy_ctrl_o.disarm   = spy_disarm_q;
    spy_ctrl_o.unfreeze = spy_unfreeze_q;
    spy_ctrl_o.mode     = spy_mode_q;
    spy_ctrl_o.match    = spy_match_q;
  end

  always_comb begin
    irq_status_view = irq_status_q;
    irq_status_view[IrqErrRecord] = (err_count != '0);
  end

  assign irq_o = |(irq_status_view & irq_enable_q);

  // Track the drained condition and pulse the leak check on each entry
  assign drained_now = (free_handles_i == handle_count_t'(NumHandles)) && (in_fragment_i == '0) &&
      trig_fifo_empty_i && (&egress_idle_i) && walker_idle_i && alloc_idle_i && sched_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q    <= 1'b1;
      leak_check_q <= 1'b0;
    end else begin
      drained_q    <= drained_now;
      leak_check_q <= drained_now && !drained_q;
    end
  end

  // Shadowed and active configuration
  evb_csr_cfg u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .setup_write_i(setup && pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .write_i      (write_commit && guarded_q),
      .write_addr_i (addr_q),
      .global_word_o(global_word),
      .class_word_o (class_word),
      .load_i       (drained_now),
      .cfg_o        (cfg)
  );

  // Error records
  evb_error_queue u_error_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_valid_i(err_valid_i),
      .err_i      (err_i),
      .pop_i      (err_pop),
      .head_o     (err_head),
      .count_o    (err_count),
      .full_o     (err_full),
      .lost_o     (err_lost)
  );

  // Statistics
  evb_csr_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stats_clear_q),
      .ingress_stat_i(ingress_stat_i),
      .table_stat_i  (table_stat_i),
      .buffer_ecc_i  (buffer_ecc_i),
      .link_ecc_i    (link_ecc_i),
      .double_free_i (double_free_i),
      .leak_i        (leak_i),
      .leak_cells_i  (leak_cells_i),
      .egress_stat_i (egress_stat_i),
      .mon_stat_i    (mon_stat_i),
      .records_lost_i(err_lost),
      .cfg_reject_i  (write_reject),
      .spy_miss_i    (spy_miss_i),
      .port_stat_o   (port_stat),
      .class_stat_o  (class_stat),
      .global_stat_o (global_stat),
      .mon_stat_o    (mon_stat)
  );

  assign cfg_o              = cfg;
  assign run_start_o        = run_start_q;
  assign busy_force_o       = busy_force_q;
  assign stats_clear_o      = stats_clear_q;
  assign drained_o          = drained_q;
  assign leak_check_o       = leak_check_q;
  assign error_queue_full_o = err_full;

  // Check the APB port
  `EVB_ASSERT(AccessFollowsSetup, access && ready_q |-> $past(psel_i))
  `EVB_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)
  `EVB_ASSERT(NoWaitExceptSpyReads, access && !spy_wait_q |-> pready_o)
  `EVB_ASSERT(ReadyLowOnlyInSpyRead, !pready_o && $past(rst_ni) |-> access && spy_wait_q)
  `EVB_ASSERT(SpyWaitOnlyInRead, spy_wait_q |-> access && !pwrite_i)
  `EVB_ASSERT_KNOWN(ApbKnown, {pready_o, pslverr_o, irq_o})
  `EVB_ASSERT_KNOWN(ReadDataKnown, (access && !pwrite_i) ? prdata_o : '0)

  // Check the spy reads
  `EVB_ASSERT(SpyRequestOnlyInSetup, spy_req_valid_o |-> setup && !pwrite_i && spy_read)
  `EVB_ASSERT(SpyRequestWaits, spy_req_valid_o |=> spy_wait_q && !spy_req_valid_o)
  `EVB_ASSERT(SpyOneRequestPerRead, spy_wait_q |-> !spy_req_valid_o)
  `EVB_ASSERT(SpyAnswerOnlyWaiting, spy_rsp_valid_i |-> spy_wait_q)
  `EVB_ASSERT(SpyAnswerEndsAccess, spy_answer |=> access && pready_o && !spy_wait_q)
  `EVB_ASSERT(SpyErrorReadsZero, spy_answer && spy_rsp_i.error |=> prdata_o == '0)
  `EVB_ASSERT_KNOWN(SpyRequestKnown, {spy_req_valid_o, spy_wait_q})
  `EVB_COVER(SpyReadWaited, spy_wait_q && $past(spy_wait_q) && !spy_rsp_valid_i)
  `EVB_COVER(SpyReadError, spy_answer && spy_rsp_i.error)
  `EVB_COVER(SpyWordStepped, spy_word_step)

`ifndef SYNTHESIS
  // Count the wait states of each spy read
  localparam int unsigned WaitCountW = $clog2(SpyWaitLimit + 1);
  logic [WaitCountW-1:0] wait_count_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (spy_wait_q && !spy_rsp_valid_i) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else begin
      wait_count_q <= '0;
    end
  end
  `EVB_ASSERT(SpyAccessWithinLimit, spy_wait_q |-> 32'(wait_count_q) < SpyWaitLimit - 1)
`endif

  // Check the commands and the active copy
  `EVB_ASSERT(RunStartOnlyDrained, run_start_o |-> $past(drained_q))
  `EVB_ASSERT(RunStartPulse, run_start_o |=> !run_start_o)
  `EVB_ASSERT(ClearPulse, stats_clear_o |=> !stats_clear_o)
  `EVB_ASSERT(ActiveChangesOnlyDrained, (cfg != $past(cfg)) |-> $past(drained_now))
  `EVB_ASSERT(LeakCheckOnlyDrained, leak_check_o |-> drained_q)
  `EVB_ASSERT(RejectNotCommitted, !(write_reject && write_commit))
  `EVB_ASSERT(RaisedCauseKept, (irq_set & StickyCauses) != '0 |=> (irq_status_q & $past
                               (irq_set & StickyCauses)) == $past(irq_set & StickyCauses))
  `EVB_ASSERT(ErrRecordLevel, irq_status_view[IrqErrRecord] == (err_count != '0))
  `EVB_ASSERT_INIT(ClassesFitMap, NumClasses == 4 && NumPorts <= 16)
  `EVB_ASSERT_INIT(GlobalWordsFilled, RegSpyCells[6:2] == 5'(GlobalWords - 1))
  `EVB_ASSERT_INIT(SpyWordsFilled, RegSpyData[5:2] == 4'(SpyWords - 1))

endmodule
