// Class ledger and cell total checks

`include "evb_formal.svh"

module evb_admit_check
  import evb_pkg::*;
#(
    parameter int unsigned AcctW = CellCountW + 6,
    // Properties checked in a proof: every one (0), the ledgers (1), the category total (2) or the
    // pool term (3)
    parameter int unsigned Part = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic reinit_i,

    // Ledger moves at the ports of admission
    input logic                             hold_valid_i,
    input class_t                           hold_cls_i,
    input logic                             share_return_valid_i,
    input class_t                           share_return_cls_i,
    input frag_cells_t                      share_return_cells_i,
    input logic        [NumCommitSlots-1:0] unseen_return_valid_i,
    input class_t      [NumCommitSlots-1:0] unseen_return_cls_i,
    input cell_count_t [NumCommitSlots-1:0] unseen_return_cells_i,
    input port_mask_t                       close_valid_i,
    input frag_close_t [      NumPorts-1:0] close_i,
    input logic          [NumFreeSlots-1:0] free_valid_i,
    input cell_free_t    [NumFreeSlots-1:0] free_i,
    input logic          [    NumDests-1:0] credit_valid_i,
    input class_credit_t [    NumDests-1:0] credit_i,

    // Ledgers, the settled pipeline terms, the charges of both holders and the leaked cells
    input logic signed [NumClasses-1:0][AcctW-1:0] used_i,
    input logic signed [NumClasses-1:0][AcctW-1:0] reserve_left_i,
    input logic signed [AcctW-1:0]                 free_shared_i,
    input logic signed [AcctW-1:0]                 pool_free_i,
    input logic signed [AcctW-1:0]                 charged_i,
    input logic signed [AcctW-1:0]                 leaked_i,

    // Pipeline terms between the ledgers and the pool, which the induction bounds
    input logic signed [NumClasses-1:0][AcctW-1:0] reserved_i,
    input logic signed [NumClasses-1:0][AcctW-1:0] over_i,
    input logic signed [1:0][AcctW-1:0]            reserved_pair_i,
    input logic signed [AcctW-1:0]                 shared_pool_i,
    input logic signed [1:0][AcctW-1:0]            shared_pair_i,
    input logic signed [AcctW-1:0]                 two_events_i,

    // Return adders, one stage after another
    input logic [NumClasses-1:0][(NumPorts+3)/4-1:0][FragCellsW+1:0] group_sum_i,
    input logic signed [NumClasses-1:0][AcctW-1:0]                   share_i,
    input logic signed [NumClasses-1:0][AcctW-1:0]                   unseen_i,
    input logic [NumClasses-1:0][$clog2(NumFreeSlots+1)-1:0]         free_count_i,
    input logic [NumClasses-1:0][FragCellsW+1:0]                     credit_sum_i,
    input logic signed [NumClasses-1:0][AcctW-1:0]                   grant_total_i,
    input logic signed [NumClasses-1:0][AcctW-1:0]                   misc_total_i,
    input logic signed [NumClasses-1:0][AcctW-1:0]                   return_i
);

  localparam bit CheckLedgers = (Part == 0) || (Part == 1);
  localparam bit CheckCategories = (Part == 0) || (Part == 2);
  localparam bit CheckPool = (Part == 0) || (Part == 3);

  // Cycles from a move at the ports to the ledger, less the cycle of the ledger update
  localparam int unsigned ReturnDelay = 3;
  // Cycles from the ledgers and accounts to the free shared cells of stage 3
  localparam int unsigned LedgerDelay = 3;
  localparam int unsigned AccountDelay = 2;

  typedef logic signed [AcctW-1:0] acct_t;
  typedef logic signed [AcctW+3:0] wide_t;

  wide_t [NumClasses-1:0] returned_wide;
  acct_t [NumClasses-1:0] returned;
  acct_t [NumClasses-1:0] debit;
  cell_count_t [NumClasses-1:0] event_cells_q;
  acct_t [ReturnDelay-1:0][NumClasses-1:0] returned_q;
  acct_t [NumClasses-1:0] ledger_q;
  acct_t [LedgerDelay-1:0] ledger_total_q;
  acct_t [AccountDelay-1:0] account_total_q;
  acct_t [LedgerDelay-1:0] account_pool_q;
  wide_t ledger_total;
  wide_t reserve_total;
  wide_t category_total;

  // Sum the returns of each class as they arrive
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      returned_wide[c] = '0;
      debit[c]    = '0;
      if (share_return_valid_i && (share_return_cls_i == class_t'(c))) begin
        returned_wide[c] = returned_wide[c] + wide_t'(share_return_cells_i);
      end
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (unseen_return_valid_i[s] && (unseen_return_cls_i[s] == class_t'(c))) begin
          returned_wide[c] = returned_wide[c] + wide_t'(unseen_return_cells_i[s]);
        end
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (close_valid_i[p] && (close_i[p].cls == class_t'(c))) begin
          returned_wide[c] = returned_wide[c] + wide_t'(close_i[p].unused_grant);
        end
      end
      for (int unsigned f = 0; f < NumFreeSlots; f++) begin
        if (free_valid_i[f] && !free_i[f].held && (free_i[f].cls == class_t'(c))) begin
          returned_wide[c] = returned_wide[c] + wide_t'(1);
        end
      end
      for (int unsigned d = 0; d < NumDests; d++) begin
        if (credit_valid_i[d] && (credit_i[d].cls == class_t'(c))) begin
          returned_wide[c] = returned_wide[c] + wide_t'(credit_i[d].cells);
        end
      end
      if (hold_valid_i && (hold_cls_i == class_t'(c))) begin
        debit[c] = acct_t'(event_cells_q[c]);
      end
      returned[c] = acct_t'(returned_wide[c]);
    end
  end

  // Keep a ledger per class from the moves, with the delay of the return adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_cells_q <= '0;
      returned_q    <= '0;
      ledger_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        event_cells_q[c] <= cfg_i.cls[c].max_event_cells;
      end
      if (reinit_i) begin
        returned_q <= '0;
        ledger_q   <= '0;
      end else begin
        returned_q <= {returned_q[ReturnDelay-2:0], returned};
        for (int unsigned c = 0; c < NumClasses; c++) begin
          ledger_q[c] <= ledger_q[c] + debit[c] - returned_q[ReturnDelay-1][c];
        end
      end
    end
  end

  // Follow the totals that stage 3 of admission is computed from
  always_comb begin
    ledger_total  = '0;
    reserve_total = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      ledger_total  = ledger_total + wide_t'(acct_t'(ledger_q[c]));
      reserve_total = reserve_total + wide_t'(acct_t'(reserve_left_i[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ledger_total_q  <= '0;
      account_total_q <= '0;
      account_pool_q  <= '0;
    end else begin
      ledger_total_q  <= {ledger_total_q[LedgerDelay-2:0], acct_t'(ledger_total)};
      account_total_q <= {account_total_q[AccountDelay-2:0], charged_i + leaked_i};
      account_pool_q  <= {account_pool_q[LedgerDelay-2:0], charged_i + leaked_i};
    end
  end

  // Count the cycles the configuration has been held, up to the depth of the pipeline
  localparam int unsigned SteadyCycles = 5;
  cfg_t cfg_last_q;
  logic [2:0] steady_q;

  always_ff @(posedge clk_i) begin
    cfg_last_q <= cfg_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q <= '0;
    end else if (cfg_i != cfg_last_q) begin
      steady_q <= '0;
    end else if (steady_q != 3'(SteadyCycles)) begin
      steady_q <= steady_q + 1'b1;
    end
  end

  // Count every cell of the buffer in exactly one category
  assign category_total = wide_t'(free_shared_i) + reserve_total +
      wide_t'(ledger_total_q[LedgerDelay-1]) + wide_t'(account_total_q[AccountDelay-1]);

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

  // Hold the configuration in the proof of the totals, which is loaded only while drained
  if (Part >= 2) begin : gen_config_env
    `EVB_PROVE_ASSUME(ConfigHeld, !started_q || (cfg_i == cfg_last_q))
  end

  // Keep the moves within what the ledgers debited and the buffer holds
  for (genvar c = 0; c < NumClasses; c++) begin : gen_class_env
    `EVB_PROVE_ASSUME(ReturnsWithinDebits,
                      wide_t'(ledger_q[c]) - wide_t'(returned_q[0][c]) - wide_t'(returned_q[1][c]) -
                      wide_t'(returned_q[2][c]) - returned_wide[c] >= 0)
  end
  `EVB_PROVE_ASSUME(LedgersWithinBuffer,
                    ledger_total + wide_t'(debit[0]) + wide_t'(debit[1]) + wide_t'(debit[2]) +
                    wide_t'(debit[3]) <= wide_t'(NumCells))
  `EVB_PROVE_ASSUME(AccountsWithinBuffer,
                    !charged_i[AcctW-1] && !leaked_i[AcctW-1] &&
                    (wide_t'(charged_i) + wide_t'(leaked_i) <= wide_t'(NumCells)))
  `EVB_PROVE_ASSUME(ReservationsWithinBuffer,
                    wide_t'(cfg_i.cls[0].effective_reserved) + wide_t'(cfg_i.cls[1].effective_reserved) +
                    wide_t'(cfg_i.cls[2].effective_reserved) + wide_t'(cfg_i.cls[3].effective_reserved) <=
                    wide_t'(NumCells))
  `EVB_PROVE_ASSUME(EventsWithinBuffer,
                    (cfg_i.cls[0].max_event_cells <= cell_count_t'(NumCells)) &&
                    (cfg_i.cls[1].max_event_cells <= cell_count_t'(NumCells)) &&
                    (cfg_i.cls[2].max_event_cells <= cell_count_t'(NumCells)) &&
                    (cfg_i.cls[3].max_event_cells <= cell_count_t'(NumCells)))
`endif

  // Check the ledgers against the moves, stage by stage
  if (CheckLedgers) begin : gen_ledgers
    for (genvar c = 0; c < NumClasses; c++) begin : gen_class
      acct_t stage_one;
      always_comb begin
        stage_one = share_i[c] + unseen_i[c] + acct_t'(free_count_i[c]) + acct_t'(credit_sum_i[c]);
        for (int unsigned g = 0; g < (NumPorts + 3) / 4; g++) begin
          stage_one = stage_one + acct_t'(group_sum_i[c][g]);
        end
      end

      `EVB_PROVE(LedgerFollowsMoves, acct_t'(used_i[c]) == ledger_q[c])
      `EVB_PROVE(ReturnsSummed, stage_one == returned_q[0][c])
      `EVB_PROVE(ReturnsAdded, acct_t'(grant_total_i[c]) + acct_t'(misc_total_i[c]) == returned_q[1][c])
      `EVB_PROVE(ReturnsReady, acct_t'(return_i[c]) == returned_q[2][c])
    end
  end else begin : gen_ledgers_known
    for (genvar c = 0; c < NumClasses; c++) begin : gen_class
      `EVB_PROVE_ASSUME(LedgerFollowsMoves, acct_t'(used_i[c]) == ledger_q[c])
    end
  end

  // Check the categories against the buffer once the configuration has passed the pipeline, and
  // the pool term that the charge room is computed from
  if (CheckCategories) begin : gen_categories
    `EVB_PROVE(CategoriesTotalBuffer,
               (steady_q != 3'(SteadyCycles)) || (category_total == wide_t'(NumCells)))
  end
  if (CheckPool) begin : gen_pool
    `EVB_PROVE(PoolNetOfCharges,
               wide_t'(pool_free_i) + wide_t'(account_pool_q[LedgerDelay-1]) <= wide_t'(NumCells))
  end

  // Bound the terms between the ledgers and the pool, which the induction needs
  localparam int unsigned FieldMax = (1 << CellCountW) - 1;

  if (CheckPool || CheckCategories) begin : gen_bounds
    for (genvar c = 0; c < NumClasses; c++) begin : gen_terms
      `EVB_PROVE(LedgerInRange, (ledger_q[c] >= 0) && (ledger_q[c] <= acct_t'(NumCells)))
      `EVB_PROVE(ReturnsNotNegative,
                 (returned_q[0][c] >= 0) && (returned_q[1][c] >= 0) && (returned_q[2][c] >= 0))
      `EVB_PROVE(ReservedInRange,
                 (acct_t'(reserved_i[c]) >= 0) && (acct_t'(reserved_i[c]) <= acct_t'(FieldMax)))
      `EVB_PROVE(OverInRange,
                 (acct_t'(over_i[c]) >= -acct_t'(FieldMax)) && (acct_t'(over_i[c]) <= acct_t'(NumCells)))
    end
    `EVB_PROVE(PairsInRange,
               (acct_t'(reserved_pair_i[0]) >= 0) && (acct_t'(reserved_pair_i[0]) <= acct_t'(2 * FieldMax)) &&
               (acct_t'(reserved_pair_i[1]) >= 0) && (acct_t'(reserved_pair_i[1]) <= acct_t'(2 * FieldMax)))
    `EVB_PROVE(SharedPoolInRange,
               (shared_pool_i <= acct_t'(NumCells)) &&
               (shared_pool_i >= acct_t'(NumCells) - acct_t'(4 * FieldMax)))
    `EVB_PROVE(SharedPairsCoverAccounts,
               (wide_t'(acct_t'(shared_pair_i[0])) + wide_t'(acct_t'(shared_pair_i[1])) >=
                wide_t'(account_total_q[0])) &&
               (acct_t'(shared_pair_i[0]) <= acct_t'(3 * NumCells)) &&
               (acct_t'(shared_pair_i[1]) <= acct_t'(3 * NumCells)))
    `EVB_PROVE(FreeSharedNetOfAccounts,
               wide_t'(free_shared_i) + wide_t'(account_total_q[1]) <= wide_t'(NumCells))
    `EVB_PROVE(TwoEventsInRange, (two_events_i >= 0) && (two_events_i <= acct_t'(2 * FieldMax)))
  end

endmodule
