// Class ledgers and admission

`include "evb_assert.svh"

module evb_admit
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The unit reads only the class settings, BUSY levels and charge caps
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic reinit_i,

    // Admission
    output logic [NumClasses-1:0] admit_ok_o,
    output logic [NumClasses-1:0] admit_wait_o,

    // Ledger moves from the ID lane
    input logic                             hold_valid_i,
    input class_t                           hold_cls_i,
    input logic                             share_return_valid_i,
    input class_t                           share_return_cls_i,
    input frag_cells_t                      share_return_cells_i,
    input logic        [NumCommitSlots-1:0] unseen_return_valid_i,
    input class_t      [NumCommitSlots-1:0] unseen_return_cls_i,
    input cell_count_t [NumCommitSlots-1:0] unseen_return_cells_i,
    input logic                             table_release_i,

    // Unused grants at fragment close
    input port_mask_t                 close_valid_i,
    input frag_close_t [NumPorts-1:0] close_i,

    // Cell frees
    input logic       [NumFreeSlots-1:0] free_valid_i,
    // Only the class and the held bit of a freed cell matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_free_t [NumFreeSlots-1:0] free_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Monitoring charges and their returns
    output cell_count_t                      mon_room_o,
    input  logic        [NumCommitSlots-1:0] mon_charge_valid_i,
    input  cell_count_t [NumCommitSlots-1:0] mon_charge_cells_i,
    input  logic                             mon_return_valid_i,
    input  cell_count_t                      mon_return_cells_i,
    output cell_count_t                      mon_charged_o,

    // Spy charge and its return
    output cell_count_t spy_room_o,
    input  logic        spy_charge_valid_i,
    input  cell_count_t spy_charge_cells_i,
    input  logic        spy_return_valid_i,
    input  cell_count_t spy_return_cells_i,
    output cell_count_t spy_charged_o,

    // Cells a release walk could not reach, with its returns
    input cell_count_t hold_leak_cells_i,

    // Class credits of fragments read with the keep bit
    input logic          [NumDests-1:0] credit_valid_i,
    input class_credit_t [NumDests-1:0] credit_i,

    // Status
    input  cell_count_t                  allocated_cells_i,
    output wake_count_t                  release_count_o,
    output cell_count_t [NumClasses-1:0] reservable_o
);

  // Signed ledger arithmetic with room for shifted and summed cell counts
  localparam int unsigned AcctW = CellCountW + 6;
  localparam int unsigned GroupPorts = 4;
  localparam int unsigned NumGroups = (NumPorts + GroupPorts - 1) / GroupPorts;
  localparam int unsigned GroupSumW = FragCellsW + 2;
  localparam int unsigned FreeCountW = $clog2(NumFreeSlots + 1);
  localparam int unsigned HoldWindow = 4;
  localparam int unsigned CreditSumW = FragCellsW + 2;
  localparam int unsigned ReleaseDelay = 5;
  localparam int unsigned ReinitGuard = 4;
  localparam int unsigned SettleCycles = 10;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef logic signed [AcctW-1:0] acct_t;
  typedef logic [GroupSumW-1:0] group_sum_t;
  typedef logic [FreeCountW-1:0] free_count_t;
  typedef logic signed [2:0] alpha_log2_t;
  typedef logic [CreditSumW-1:0] credit_sum_t;

  typedef struct packed {
    logic   valid;
    class_t cls;
  } hold_rec_t;

  // Configuration copies
  acct_t       [  NumClasses-1:0]                 reserved_q;
  acct_t       [  NumClasses-1:0]                 reserved_less_event_q;
  acct_t       [  NumClasses-1:0]                 event_cells_q;
  alpha_log2_t [  NumClasses-1:0]                 alpha_log2_q;
  logic        [  NumClasses-1:0]                 alpha_right_q;
  logic        [  NumClasses-1:0][           2:0] alpha_shift_q;
  acct_t                                          reserved_pair_q       [2];
  acct_t                                          shared_pool_q;
  acct_t                                          shared_pool_less_q;
  acct_t                                          cap_q;
  acct_t                                          spy_cap_q;
  acct_t                                          event_pair_max_q      [2];
  acct_t                                          two_events_q;
  logic                                           cfg_valid_q;
  logic                                           cfg_changed;
  logic        [     SettleW-1:0]                 settle_q;
  logic                                           settle_done_q;

  // Return pipeline
  group_sum_t  [  NumClasses-1:0][ NumGroups-1:0] group_sum_q;
  acct_t       [  NumClasses-1:0]                 share_q;
  acct_t       [  NumClasses-1:0]                 unseen_q;
  free_count_t [  NumClasses-1:0]                 free_count_q;
  credit_sum_t [  NumClasses-1:0]                 credit_q;
  acct_t       [  NumClasses-1:0]                 grant_total_q;
  acct_t       [  NumClasses-1:0]                 misc_total_q;
  acct_t       [  NumClasses-1:0]                 return_q;

  // Ledgers
  acct_t       [  NumClasses-1:0]                 used_d;
  acct_t       [  NumClasses-1:0]                 used_q;

  // Admission pipeline
  acct_t       [  NumClasses-1:0]                 over_q;
  acct_t       [  NumClasses-1:0]                 after_q;
  acct_t       [  NumClasses-1:0]                 slack1_q;
  acct_t       [  NumClasses-1:0]                 under_q;
  acct_t       [  NumClasses-1:0]                 shared2_q;
  acct_t       [  NumClasses-1:0]                 shared_after2_q;
  acct_t       [  NumClasses-1:0]                 slack2_q;
  acct_t       [  NumClasses-1:0]                 reserve_left2_q;
  acct_t                                          shared_pair2_q        [2];
  acct_t                                          free_shared3_q;
  acct_t                                          free_shared_less3_q;
  acct_t       [  NumClasses-1:0]                 extra3_q;
  acct_t       [  NumClasses-1:0]                 shared3_q;
  acct_t       [  NumClasses-1:0]                 shared_more3_q;
  acct_t       [  NumClasses-1:0]                 shared_after3_q;
  acct_t       [  NumClasses-1:0]                 slack3_q;
  acct_t       [  NumClasses-1:0]                 reserve_left3_q;
  acct_t                                          free_shared4_q;
  acct_t                                          pool_less4_q;
  acct_t       [  NumClasses-1:0]                 room4_q;
  acct_t       [  NumClasses-1:0]                 slack4_q;
  acct_t       [  NumClasses-1:0]                 slack_less4_q;
  acct_t       [  NumClasses-1:0][NumClasses-1:0] room_less4_q;
  logic        [  NumClasses-1:0]                 below_threshold4_q;
  acct_t       [  NumClasses-1:0]                 threshold_room4_q;
  acct_t       [  NumClasses-1:0]                 reserve_left4_q;
  logic        [  NumClasses-1:0]                 admit_ok_d;
  logic        [  NumClasses-1:0]                 admit_ok_q;
  logic        [  NumClasses-1:0]                 admit_wait_d;
  logic        [  NumClasses-1:0]                 admit_wait_q;

  // Holds not yet seen by the pipeline
  hold_rec_t   [  HoldWindow-1:0]                 hold_history_q;
  acct_t                                          hold_cells_now;
  acct_t                                          hold_cells_out;
  acct_t                                          pending_all_d;
  acct_t                                          pending_all_q;
  acct_t       [  NumClasses-1:0]                 pending_all_plus_q;
  acct_t       [  NumClasses-1:0]                 pending_class_d;
  acct_t       [  NumClasses-1:0]                 pending_class_q;
  acct_t       [  NumClasses-1:0]                 pending_class_plus_q;

  // Charge accounts of both holders
  acct_t                                          charged;
  acct_t                                          leaked;
  logic                                           charge_blackout;
  logic                                           charge_blackout_end;

  // Reservable cells
  acct_t       [  NumClasses-1:0]                 shared_available5_q;
  acct_t       [  NumClasses-1:0]                 reserve_left5_q;
  cell_count_t [  NumClasses-1:0]                 reservable_q;

  // Release counter
  logic        [ReleaseDelay-1:0]                 release_delay_q;
  wake_count_t                                    release_count_q;

  // Shift a cell count by a power of two, either way
  function automatic acct_t scale(acct_t value, logic right, logic [2:0] amount);
    return right ? (value >>> amount) : (value <<< amount);
  endfunction

  function automatic acct_t scale_up(acct_t value, logic [2:0] amount);
    return value <<< amount;
  endfunction

  // Copy the class sizes and the shared pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q            <= '0;
      reserved_less_event_q <= '0;
      event_cells_q         <= '0;
      alpha_log2_q          <= '0;
      alpha_right_q         <= '0;
      alpha_shift_q         <= '0;
      reserved_pair_q       <= '{default: '0};
      shared_pool_q         <= '0;
      shared_pool_less_q    <= '0;
      cap_q                 <= '0;
      spy_cap_q             <= '0;
      event_pair_max_q      <= '{default: '0};
      two_events_q          <= '0;
      cfg_valid_q           <= 1'b0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        reserved_q[c] <= acct_t'(cfg_i.cls[c].effective_reserved);
        reserved_less_event_q[c] <= acct_t'(cfg_i.cls[c].effective_reserved) -
            acct_t'(cfg_i.cls[c].max_event_cells);
        event_cells_q[c] <= acct_t'(cfg_i.cls[c].max_event_cells);
        alpha_log2_q[c] <= cfg_i.cls[c].alpha_log2;
        alpha_right_q[c] <= cfg_i.cls[c].alpha_log2[2];
        alpha_shift_q[c] <= cfg_i.cls[c].alpha_log2[2] ? -cfg_i.cls[c].alpha_log2 :
            cfg_i.cls[c].alpha_log2;
      end
      reserved_pair_q[0] <= reserved_q[0] + reserved_q[1];
      reserved_pair_q[1] <= reserved_q[2] + reserved_q[3];
      shared_pool_q <= acct_t'(NumCells) - reserved_pair_q[0] - reserved_pair_q[1];
      shared_pool_less_q <= acct_t'(NumCells - 1) - reserved_pair_q[0] - reserved_pair_q[1];
      cap_q <= acct_t'(cfg_i.mon_cells);
      spy_cap_q <= acct_t'(cfg_i.spy_cells);
      event_pair_max_q[0] <= (event_cells_q[0] > event_cells_q[1]) ? event_cells_q[0] :
          event_cells_q[1];
      event_pair_max_q[1] <= (event_cells_q[2] > event_cells_q[3]) ? event_cells_q[2] :
          event_cells_q[3];
      two_events_q <= (event_pair_max_q[0] > event_pair_max_q[1]) ? (event_pair_max_q[0] <<< 1) :
          (event_pair_max_q[1] <<< 1);
      cfg_valid_q <= !cfg_i.invalid;
    end
  end

  // Keep admission off until a new configuration has passed the pipeline
  always_comb begin
    cfg_changed = (cfg_valid_q != !cfg_i.invalid) || (cap_q != acct_t'(cfg_i.mon_cells)) ||
        (spy_cap_q != acct_t'(cfg_i.spy_cells));
    for (int c = 0; c < NumClasses; c++) begin
      if ((reserved_q[c] != acct_t'(cfg_i.cls[c].effective_reserved)) ||
          (event_cells_q[c] != acct_t'(cfg_i.cls[c].max_event_cells)) ||
          (alpha_log2_q[c] != cfg_i.cls[c].alpha_log2)) begin
        cfg_changed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleW'(SettleCycles);
    end else if (cfg_changed) begin
      settle_q <= SettleW'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // Sort the returns by class and sum the unused grants in groups of ports
  group_sum_t  [NumClasses-1:0][NumGroups-1:0] group_sum_d;
  acct_t       [NumClasses-1:0]                share_d;
  acct_t       [NumClasses-1:0]                unseen_d;
  free_count_t [NumClasses-1:0]                free_count_d;
  credit_sum_t [NumClasses-1:0]                credit_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_sum_d[c][g] = '0;
        for (int i = 0; i < GroupPorts; i++) begin
          if (g * GroupPorts + i < NumPorts) begin
            if (close_valid_i[g*GroupPorts+i] && (close_i[g*GroupPorts+i].cls == class_t'(c))) begin
              group_sum_d[c][g] = group_sum_d[c][g] +
                  group_sum_t'(close_i[g*GroupPorts+i].unused_grant);
            end
          end
        end
      end
      share_d[c] = (share_return_valid_i && (share_return_cls_i == class_t'(c))) ?
          acct_t'(share_return_cells_i) : '0;
      unseen_d[c] = '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (unseen_return_valid_i[s] && (unseen_return_cls_i[s] == class_t'(c))) begin
          unseen_d[c] = unseen_d[c] + acct_t'(unseen_return_cells_i[s]);
        end
      end
      free_count_d[c] = '0;
      for (int f = 0; f < NumFreeSlots; f++) begin
        if (free_valid_i[f] && !free_i[f].held && (free_i[f].cls == class_t'(c))) begin
          free_count_d[c] = free_count_d[c] + 1'b1;
        end
      end
      credit_d[c] = '0;
      for (int d = 0; d < NumDests; d++) begin
        if (credit_valid_i[d] && (credit_i[d].cls == class_t'(c))) begin
          credit_d[c] = credit_d[c] + credit_sum_t'(credit_i[d].cells);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q  <= '0;
      share_q      <= '0;
      unseen_q     <= '0;
      free_count_q <= '0;
      credit_q     <= '0;
    end else if (reinit_i) begin
      group_sum_q  <= '0;
      share_q      <= '0;
      unseen_q     <= '0;
      free_count_q <= '0;
      credit_q     <= '0;
    end else begin
      group_sum_q  <= group_sum_d;
      share_q      <= share_d;
      unseen_q     <= unseen_d;
      free_count_q <= free_count_d;
      credit_q     <= credit_d;
    end
  end

  // Add the group sums and the other returns, then the two totals
  acct_t [NumClasses-1:0] grant_total_d;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      grant_total_d[c] = '0;
      for (int g = 0; g < NumGroups; g++) begin
        grant_total_d[c] = grant_total_d[c] + acct_t'(group_sum_q[c][g]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_total_q <= '0;
      misc_total_q  <= '0;
      return_q      <= '0;
    end else if (reinit_i) begin
      grant_total_q <= '0;
      misc_total_q  <= '0;
      return_q      <= '0;
    end else begin
      grant_total_q <= grant_total_d;
      for (int c = 0; c < NumClasses; c++) begin
        misc_total_q[c] <= share_q[c] + unseen_q[c] + acct_t'(free_count_q[c]) +
            acct_t'(credit_q[c]);
        return_q[c] <= grant_total_q[c] + misc_total_q[c];
      end
    end
  end

  // Debit holds and credit the returns
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      used_d[c] = used_q[c] - return_q[c];
      if (hold_valid_i && (hold_cls_i == class_t'(c))) begin
        used_d[c] = used_d[c] + event_cells_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (reinit_i) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  // Stage 1: distances to the reserve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q   <= '0;
      after_q  <= '0;
      slack1_q <= '0;
      under_q  <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        over_q[c]   <= used_q[c] - reserved_q[c];
        after_q[c]  <= used_q[c] - reserved_less_event_q[c];
        slack1_q[c] <= reserved_less_event_q[c] - used_q[c];
        under_q[c]  <= reserved_q[c] - used_q[c];
      end
    end
  end

  // Stage 2: shared use now and after one more event, and pair sums
  // The charges of the monitor and the spy join the first pair and the
  // leaked cells the second, so from stage 3 on the free shared cells are net
  // of all of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared2_q       <= '0;
      shared_after2_q <= '0;
      slack2_q        <= '0;
      reserve_left2_q <= '0;
      shared_pair2_q  <= '{default: '0};
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        shared2_q[c]       <= over_q[c][AcctW-1] ? '0 : over_q[c];
        shared_after2_q[c] <= after_q[c][AcctW-1] ? '0 : after_q[c];
        reserve_left2_q[c] <= under_q[c][AcctW-1] ? '0 : under_q[c];
      end
      slack2_q <= slack1_q;
      shared_pair2_q[0] <= (over_q[0][AcctW-1] ? '0 : over_q[0]) +
          (over_q[1][AcctW-1] ? '0 : over_q[1]) + charged;
      shared_pair2_q[1] <= (over_q[2][AcctW-1] ? '0 : over_q[2]) +
          (over_q[3][AcctW-1] ? '0 : over_q[3]) + leaked;
    end
  end

  // Stage 3: free shared cells and the shared cells one event adds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_shared3_q      <= '0;
      free_shared_less3_q <= '0;
      extra3_q            <= '0;
      shared3_q           <= '0;
      shared_more3_q      <= '0;
      shared_after3_q     <= '0;
      slack3_q            <= '0;
      reserve_left3_q     <= '0;
    end else begin
      free_shared3_q      <= shared_pool_q - shared_pair2_q[0] - shared_pair2_q[1];
      free_shared_less3_q <= shared_pool_less_q - shared_pair2_q[0] - shared_pair2_q[1];
      for (int c = 0; c < NumClasses; c++) begin
        extra3_q[c]       <= shared_after2_q[c] - shared2_q[c];
        shared_more3_q[c] <= shared2_q[c] + acct_t'(1);
      end
      shared3_q       <= shared2_q;
      shared_after3_q <= shared_after2_q;
      slack3_q        <= slack2_q;
      reserve_left3_q <= reserve_left2_q;
    end
  end

  // Stage 4: room in the shared pool and the dynamic threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_shared4_q     <= '0;
      pool_less4_q       <= '0;
      room4_q            <= '0;
      room_less4_q       <= '0;
      slack_less4_q      <= '0;
      slack4_q           <= '0;
      below_threshold4_q <= '0;
      threshold_room4_q  <= '0;
      reserve_left4_q    <= '0;
    end else begin
      free_shared4_q <= free_shared3_q;
      pool_less4_q   <= free_shared3_q - two_events_q;
      for (int c = 0; c < NumClasses; c++) begin
        room4_q[c] <= free_shared3_q - extra3_q[c];
        slack_less4_q[c] <= slack3_q[c] - event_cells_q[c];
        for (int k = 0; k < NumClasses; k++) begin
          room_less4_q[c][k] <= free_shared3_q - extra3_q[c] - event_cells_q[k];
        end
        if (alpha_right_q[c]) begin
          below_threshold4_q[c] <= scale_up(shared_after3_q[c], alpha_shift_q[c]) < free_shared3_q;
        end else begin
          below_threshold4_q[c] <= shared_after3_q[c] <
              scale(free_shared3_q, 1'b0, alpha_shift_q[c]);
        end
        // Keep the threshold room one cell below alpha times the free shared
        // cells, because the compare above is strict. For alpha below one the
        // free cells less one, shifted down, give the same bound.
        if (alpha_right_q[c]) begin
          threshold_room4_q[c] <= (free_shared_less3_q >>> alpha_shift_q[c]) - shared3_q[c];
        end else begin
          threshold_room4_q[c] <= (free_shared3_q <<< alpha_shift_q[c]) - shared_more3_q[c];
        end
      end
      slack4_q        <= slack3_q;
      reserve_left4_q <= reserve_left3_q;
    end
  end

  // Track the holds of the last cycles, which stage 4 does not see yet
  always_comb begin
    hold_cells_now = hold_valid_i ? event_cells_q[hold_cls_i] : '0;
    hold_cells_out = hold_history_q[HoldWindow-1].valid ?
        event_cells_q[hold_history_q[HoldWindow-1].cls] : '0;
    pending_all_d = pending_all_q + hold_cells_now - hold_cells_out;
    for (int c = 0; c < NumClasses; c++) begin
      pending_class_d[c] = pending_class_q[c];
      if (hold_valid_i && (hold_cls_i == class_t'(c))) begin
        pending_class_d[c] = pending_class_d[c] + event_cells_q[c];
      end
      if (hold_history_q[HoldWindow-1].valid && (hold_history_q[HoldWindow-1].cls == class_t'(c)))
      begin
        pending_class_d[c] = pending_class_d[c] - event_cells_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_history_q       <= '0;
      pending_all_q        <= '0;
      pending_all_plus_q   <= '0;
      pending_class_q      <= '0;
      pending_class_plus_q <= '0;
    end else begin
      hold_history_q[0].valid <= hold_valid_i;
      hold_history_q[0].cls   <= hold_cls_i;
      for (int i = 1; i < HoldWindow; i++) begin
        hold_history_q[i] <= hold_history_q[i-1];
      end
      pending_all_q   <= pending_all_d;
      pending_class_q <= pending_class_d;
      for (int c = 0; c < NumClasses; c++) begin
        pending_all_plus_q[c]   <= pending_all_d + event_cells_q[c];
        pending_class_plus_q[c] <= pending_class_d[c] + event_cells_q[c];
      end
    end
  end

  // Admit when the event fits the reserve, or the pool and the threshold,
  // after every hold in flight, the hold of this cycle, and the open the
  // table may be deciding in this cycle. While a charge of the monitor or the
  // spy is on its way to stage 4 the pool path is closed, which keeps its
  // unknown size out of this compare. The table registers its hold, so
  // that open can be of any class whose flag is up now, and it is charged
  // to the reserve of its own class and to the pool at the largest such
  // event. The threshold itself is taken from stage 4 without the holds in
  // flight, because it only shares the pool out and does not guard the
  // cell count.
  always_comb begin
    acct_t pending_all_now;
    pending_all_now = hold_valid_i ? pending_all_plus_q[hold_cls_i] : pending_all_q;
    for (int c = 0; c < NumClasses; c++) begin
      acct_t pending_class_now;
      logic  fits_reserve;
      logic  fits_pool;
      pending_class_now = (hold_valid_i && (hold_cls_i == class_t'(c))) ?
          pending_class_plus_q[c] : pending_class_q[c];
      fits_reserve = (pending_class_now <= slack4_q[c]) &&
          (!admit_ok_q[c] || (pending_class_now <= slack_less4_q[c]));
      fits_pool = pending_all_now <= room4_q[c];
      for (int k = 0; k < NumClasses; k++) begin
        if (admit_ok_q[k] && !(pending_all_now <= room_less4_q[c][k])) begin
          fits_pool = 1'b0;
        end
      end
      admit_ok_d[c] = cfg_valid_q && (settle_q == '0) &&
          (fits_reserve || (fits_pool && below_threshold4_q[c] && !charge_blackout));

      // Flag a class that is held off only by the settle time or a charge
      // blackout, so that the table makes a lossy open wait instead of
      // refusing it. The settle term takes the new validity at once, because
      // cfg_valid_q trails a change by one cycle.
      admit_wait_d[c] = !admit_ok_d[c] &&
          ((!cfg_i.invalid && (cfg_changed || (settle_q != '0))) ||
           (cfg_valid_q && charge_blackout && fits_pool && below_threshold4_q[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_ok_q   <= '0;
      admit_wait_q <= '0;
    end else begin
      admit_ok_q   <= admit_ok_d;
      admit_wait_q <= admit_wait_d;
    end
  end

  // Reservable cells for BUSY, two stages after stage 4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_available5_q <= '0;
      reserve_left5_q     <= '0;
      reservable_q        <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        acct_t free_shared;
        acct_t threshold_room;
        free_shared = free_shared4_q[AcctW-1] ? '0 : free_shared4_q;
        threshold_room = threshold_room4_q[c][AcctW-1] ? '0 : threshold_room4_q[c];
        shared_available5_q[c] <= (threshold_room < free_shared) ? threshold_room : free_shared;
      end
      reserve_left5_q <= reserve_left4_q;
      for (int c = 0; c < NumClasses; c++) begin
        acct_t total;
        total = reserve_left5_q[c] + shared_available5_q[c];
        reservable_q[c] <= (total > acct_t'(NumCells)) ? cell_count_t'(NumCells) :
            cell_count_t'(total);
      end
    end
  end

  // Count releases once the admission outputs reflect them
  // The end of the settle time, the end of a charge blackout and a reinit
  // count as releases too, because a port may hold a retry taken while
  // admission was off and nothing else may be freed afterwards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_delay_q <= '0;
      release_count_q <= '0;
      settle_done_q   <= 1'b0;
    end else begin
      release_delay_q <= {release_delay_q[ReleaseDelay-2:0], (return_q != '0) || reinit_i};
      settle_done_q   <= (settle_q == '0);
      if (release_delay_q[ReleaseDelay-1] || table_release_i ||
          ((settle_q == '0) && !settle_done_q) || charge_blackout_end) begin
        release_count_q <= release_count_q + 1'b1;
      end
    end
  end

  // Charge and leak accounts and the rooms for charges
  evb_admit_room #(
      .AcctW(AcctW)
  ) u_room (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .reinit_i          (reinit_i),
      .cfg_valid_i       (cfg_valid_q),
      .cfg_changed_i     (cfg_changed),
      .settling_i        (settle_q != '0),
      .cap_i             (cap_q),
      .spy_cap_i         (spy_cap_q),
      .pool_free_i       (pool_less4_q),
      .pending_holds_i   (pending_all_q),
      .hold_cells_i      (hold_cells_now),
      .reservable_i      (reservable_q),
      .mon_charge_valid_i(mon_charge_valid_i),
      .mon_charge_cells_i(mon_charge_cells_i),
      .mon_return_valid_i(mon_return_valid_i),
      .mon_return_cells_i(mon_return_cells_i),
      .spy_charge_valid_i(spy_charge_valid_i),
      .spy_charge_cells_i(spy_charge_cells_i),
      .spy_return_valid_i(spy_return_valid_i),
      .spy_return_cells_i(spy_return_cells_i),
      .hold_leak_cells_i (hold_leak_cells_i),
      .charged_o         (charged),
      .leaked_o          (leaked),
      .mon_charged_o     (mon_charged_o),
      .spy_charged_o     (spy_charged_o),
      .blackout_o        (charge_blackout),
      .blackout_end_o    (charge_blackout_end),
      .mon_room_o        (mon_room_o),
      .spy_room_o        (spy_room_o)
  );

  assign admit_ok_o      = admit_ok_q;
  assign admit_wait_o    = admit_wait_q;
  assign release_count_o = release_count_q;
  assign reservable_o    = reservable_q;

`ifndef SYNTHESIS
  // The table decides an open on the flags of one cycle and holds in the next
  logic [ NumClasses-1:0] admit_ok_last_q;
  logic [ReinitGuard-1:0] reinit_recent_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_ok_last_q <= '0;
      reinit_recent_q <= '0;
    end else begin
      admit_ok_last_q <= admit_ok_q;
      reinit_recent_q <= {reinit_recent_q[ReinitGuard-2:0], reinit_i};
    end
  end

  acct_t ledger_total;
  always_comb begin
    ledger_total = '0;
    for (int c = 0; c < NumClasses; c++) begin
      ledger_total = ledger_total + used_q[c];
    end
  end

  // Charges leave the count as soon as a release walk ends, which can be a
  // few cycles before the allocator counts the last of its frees
  localparam int unsigned ChargeLag = 6;
  acct_t account_total;
  acct_t [ChargeLag-1:0] account_delay_q;
  acct_t account_covering;
  assign account_total = charged + leaked;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      account_delay_q <= '0;
    end else begin
      account_delay_q <= {account_delay_q[ChargeLag-2:0], account_total};
    end
  end
  logic allocated_covered;
  always_comb begin
    account_covering = account_total;
    for (int i = 0; i < ChargeLag; i++) begin
      if (account_delay_q[i] > account_covering) account_covering = account_delay_q[i];
    end
    allocated_covered = acct_t'(allocated_cells_i) <= ledger_total + account_covering;
  end

  logic [NumClasses-1:0] used_negative;
  acct_t history_total;
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      used_negative[c] = used_q[c][AcctW-1];
    end
    history_total = '0;
    for (int i = 0; i < HoldWindow; i++) begin
      if (hold_history_q[i].valid) begin
        history_total = history_total + event_cells_q[hold_history_q[i].cls];
      end
    end
  end
`endif

  // Check the ledgers and the moves
  `EVB_ASSERT(LedgersNeverUnderflow, used_negative == '0)
  `EVB_ASSERT(LedgersWithinBuffer, cfg_valid_q |-> ledger_total <= acct_t'(NumCells))
  `EVB_ASSERT(AllocatedCellsCovered, (reinit_recent_q == '0) && !reinit_i |-> allocated_covered)
  `EVB_ASSERT(HoldOnlyWhenAdmitted, hold_valid_i |-> admit_ok_last_q[hold_cls_i])
  `EVB_ASSERT(PendingMatchesHistory, pending_all_q == history_total)
  `EVB_ASSERT_KNOWN(OutputsKnown, {admit_ok_o, admit_wait_o, release_count_o, reservable_o,
                                   mon_room_o, mon_charged_o, spy_room_o, spy_charged_o})
  `EVB_ASSERT(AdmitOrWait, (admit_ok_q & admit_wait_q) == '0)

  // Check the blackout
  `EVB_COVER(AdmitAfterBlackout, charge_blackout_end && (admit_ok_d != '0))
  `EVB_ASSERT_KNOWN(HoldKnown, hold_valid_i ? hold_cls_i : '0)
  `EVB_COVER(BackToBackHolds, hold_valid_i && hold_history_q[0].valid)
  `EVB_COVER(AdmitThroughPool, admit_ok_q != '0 && below_threshold4_q != '0)
  `EVB_COVER(WaitWhileSettling, (admit_wait_q != '0) && (settle_q != '0))
  `EVB_COVER(WaitThroughBlackout, (admit_wait_q != '0) && (settle_q == '0) && charge_blackout)
  `EVB_ASSERT_INIT(FourClasses, NumClasses == 4)

endmodule
