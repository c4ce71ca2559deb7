// Hold, freeze, release walk and charge return checks

`include "evb_formal.svh"

module evb_sched_hold_check
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Ports of the hold unit
    input logic         [NumCommitSlots-1:0] copy_valid_i,
    input handle_t      [NumCommitSlots-1:0] copy_handle_i,
    input class_t       [NumCommitSlots-1:0] copy_cls_i,
    input logic                              wait_valid_i,
    input handle_t                           wait_handle_i,
    input logic                              wait_copy_i,
    input logic                              keep_o,
    input logic                              freeze_valid_i,
    input handle_t                           freeze_handle_i,
    input class_t                            freeze_cls_i,
    input logic                              unfreeze_i,
    input logic                              frozen_o,
    input logic         [      NumDests-1:0] done_valid_i,
    input egress_done_t [      NumDests-1:0] done_i,
    input logic         [      NumDests-1:0] done_release_o,
    input logic                              walk_release_valid_o,
    input handle_t                           walk_release_handle_o,
    input logic                              release_walk_valid_o,
    input walk_job_t                         release_walk_o,
    input logic                              release_walk_ready_i,
    input logic                              walk_done_valid_i,
    input walk_done_t                        walk_done_i,
    input logic                              mon_return_valid_o,
    input cell_count_t                       mon_return_cells_o,
    input logic                              spy_return_valid_o,
    input cell_count_t                       spy_return_cells_o,
    input cell_count_t                       leak_cells_o,

    // Walks picked and still on their way to the walker
    input logic    [1:0] read_path_valid_i,
    input handle_t [1:0] read_path_handle_i,
    input class_t  [1:0] read_path_cls_i,

    // Hold state, which the induction compares with the reference
    input logic   [NumHandles-1:0] unit_holder_i,
    input logic   [NumHandles-1:0] unit_kept_i,
    input logic   [NumHandles-1:0] unit_mon_kept_i,
    input logic   [NumHandles-1:0] unit_spy_kept_i,
    input handle_t                 unit_frozen_handle_i,
    input logic   [NumHandles-1:0] unit_primary_done_i,
    input logic   [NumHandles-1:0] unit_walk_owed_i,
    input logic   [NumHandles-1:0] unit_walk_wait_i,
    input class_t [NumHandles-1:0] unit_cls_i,
    input logic                    unit_judged_i,
    input handle_t                 unit_judged_handle_i
);

  localparam int unsigned SumW = CellCountW + 1;
  // Room for the copy's and the spy's charge of every handle and two new charges
  localparam int unsigned TotalW = CellCountW + $clog2(2 * NumHandles + NumCommitSlots);

  typedef logic [SumW-1:0] sum_t;

  // Per-handle reference state
  logic [NumHandles-1:0] holder_q;
  logic [NumHandles-1:0] copy_sent_q;
  logic [NumHandles-1:0] copy_taken_q;
  logic [NumHandles-1:0] copy_finished_q;
  logic [NumHandles-1:0] primary_sent_q;
  logic [NumHandles-1:0] primary_finished_q;
  logic [NumHandles-1:0] kept_q;
  logic [NumHandles-1:0] walked_q;
  logic [NumHandles-1:0] walk_out_q;
  logic [NumHandles-1:0] charged_q;
  class_t [NumHandles-1:0] cls_q;
  cell_count_t [NumHandles-1:0] charge_q;
  cfg_t cfg_q;

  // Spy holds: the copy's charge kept for a walk, the spy's charge, and the frozen event
  logic [NumHandles-1:0] mon_kept_q;
  logic [NumHandles-1:0] spy_charged_q;
  cell_count_t [NumHandles-1:0] spy_charge;
  logic frozen_q;
  handle_t frozen_handle_q;
  logic read_valid_q;
  handle_t read_handle_q;
  logic unfreeze;

  // Copy done of the cycle and the one judged a cycle later
  logic copy_done;
  logic [2:0] copy_done_count;
  handle_t copy_done_handle;
  logic judged_q;
  handle_t judged_handle_q;
  logic keep_judged;
  logic whole_return;
  logic walk_issue;
  handle_t walk_handle;

  // Cells charged to the holds, with the charges of this cycle
  logic [TotalW-1:0] charged_total;

  // Returns owed in the next cycle
  logic owed_valid_q;
  sum_t owed_cells_q;
  logic spy_owed_valid_q;
  cell_count_t spy_owed_cells_q;
  cell_count_t owed_leak_q;

  always_comb begin
    copy_done        = 1'b0;
    copy_done_handle = '0;
    copy_done_count  = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d] && done_i[d].copy) begin
        copy_done_count  = copy_done_count + 1'b1;
        copy_done        = 1'b1;
        copy_done_handle = done_i[d].handle;
      end
    end
  end

  always_comb begin
    charged_total = '0;
    for (int unsigned h = 0; h < NumHandles; h++) begin
      if (charged_q[h]) begin
        charged_total = charged_total + TotalW'(charge_q[h]);
      end
      if (spy_charged_q[h]) begin
        charged_total = charged_total + TotalW'(spy_charge[h]);
      end
    end
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (copy_valid_i[s]) begin
        charged_total = charged_total + TotalW'(cfg_i.cls[copy_cls_i[s]].max_event_cells);
      end
    end
  end

  // Decide the whole return as the specification orders a copy done and a take
  assign keep_judged = mon_kept_q[judged_handle_q] ||
      (keep_o && (wait_handle_i == judged_handle_q));
  assign unfreeze = unfreeze_i && frozen_q;

  // Look the spy's charge up from the class of the hold, since the configuration is held
  always_comb begin
    for (int unsigned h = 0; h < NumHandles; h++) begin
      spy_charge[h] = cfg_i.cls[cls_q[h]].max_event_cells;
    end
  end
  assign whole_return = judged_q && !keep_judged;
  assign walk_issue = release_walk_valid_o && release_walk_ready_i;
  assign walk_handle = release_walk_o.handle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judged_q        <= 1'b0;
      judged_handle_q <= '0;
    end else begin
      judged_q        <= copy_done;
      judged_handle_q <= copy_done_handle;
    end
  end

  // Follow the primary taken a cycle ago into its record read, where the spy can freeze it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_handle_q <= '0;
    end else begin
      read_valid_q  <= wait_valid_i && !wait_copy_i;
      read_handle_q <= wait_handle_i;
    end
  end

  // Keep the configuration of the last cycle, through reset as well
  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  // Follow each hold from the copy to the return of its charge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q           <= '0;
      copy_sent_q        <= '0;
      copy_taken_q       <= '0;
      copy_finished_q    <= '0;
      primary_sent_q     <= '0;
      primary_finished_q <= '0;
      kept_q             <= '0;
      walked_q           <= '0;
      walk_out_q         <= '0;
      charged_q          <= '0;
      cls_q              <= '0;
      charge_q           <= '0;
      mon_kept_q         <= '0;
      spy_charged_q      <= '0;
      frozen_q           <= 1'b0;
      frozen_handle_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (copy_valid_i[s]) begin
          holder_q[copy_handle_i[s]]        <= 1'b1;
          copy_taken_q[copy_handle_i[s]]    <= 1'b0;
          primary_finished_q[copy_handle_i[s]] <= 1'b0;
          copy_finished_q[copy_handle_i[s]] <= 1'b0;
          charged_q[copy_handle_i[s]]       <= 1'b1;
          cls_q[copy_handle_i[s]]           <= copy_cls_i[s];
          charge_q[copy_handle_i[s]]        <= cfg_i.cls[copy_cls_i[s]].max_event_cells;
        end
      end

      if (wait_valid_i && wait_copy_i) begin
        copy_sent_q[wait_handle_i]  <= 1'b1;
        copy_taken_q[wait_handle_i] <= 1'b1;
      end
      if (wait_valid_i && !wait_copy_i) begin
        primary_sent_q[wait_handle_i]     <= 1'b1;
        primary_finished_q[wait_handle_i] <= 1'b0;
      end
      if (keep_o) begin
        kept_q[wait_handle_i]     <= 1'b1;
        mon_kept_q[wait_handle_i] <= 1'b1;
        walked_q[wait_handle_i]   <= 1'b0;
      end
      if (unfreeze) begin
        frozen_q <= 1'b0;
      end
      if (freeze_valid_i) begin
        kept_q[freeze_handle_i]        <= 1'b1;
        walked_q[freeze_handle_i]      <= 1'b0;
        spy_charged_q[freeze_handle_i] <= 1'b1;
        cls_q[freeze_handle_i]         <= freeze_cls_i;
        frozen_q                       <= 1'b1;
        frozen_handle_q                <= freeze_handle_i;
      end

      for (int unsigned d = 0; d < NumDests; d++) begin
        if (done_valid_i[d] && done_i[d].copy) begin
          copy_sent_q[done_i[d].handle]     <= 1'b0;
          copy_finished_q[done_i[d].handle] <= 1'b1;
        end
        if (done_valid_i[d] && !done_i[d].copy) begin
          primary_sent_q[done_i[d].handle]     <= 1'b0;
          primary_finished_q[done_i[d].handle] <= 1'b1;
        end
      end

      if (judged_q) begin
        holder_q[judged_handle_q] <= 1'b0;
        if (whole_return) begin
          charged_q[judged_handle_q] <= 1'b0;
        end
      end

      if (walk_issue) begin
        walk_out_q[walk_handle] <= 1'b1;
        walked_q[walk_handle]   <= 1'b1;
      end
      if (walk_release_valid_o) begin
        walk_out_q[walk_release_handle_o]    <= 1'b0;
        kept_q[walk_release_handle_o]        <= 1'b0;
        mon_kept_q[walk_release_handle_o]    <= 1'b0;
        spy_charged_q[walk_release_handle_o] <= 1'b0;
        if (mon_kept_q[walk_release_handle_o]) begin
          charged_q[walk_release_handle_o] <= 1'b0;
        end
      end
    end
  end

  // Owe the charge of each hold back once, whole or after its walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_valid_q     <= 1'b0;
      owed_cells_q     <= '0;
      spy_owed_valid_q <= 1'b0;
      spy_owed_cells_q <= '0;
      owed_leak_q      <= '0;
    end else begin
      owed_valid_q <= whole_return || (walk_release_valid_o && mon_kept_q[walk_release_handle_o]);
      owed_cells_q <= (whole_return ? sum_t'(charge_q[judged_handle_q]) : '0) +
          ((walk_release_valid_o && mon_kept_q[walk_release_handle_o]) ?
           sum_t'(charge_q[walk_release_handle_o]) : '0);
      spy_owed_valid_q <= walk_release_valid_o && spy_charged_q[walk_release_handle_o];
      spy_owed_cells_q <= spy_charge[walk_release_handle_o];
      owed_leak_q <= walk_release_valid_o ? walk_done_i.unreached : '0;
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

  // Constrain the scheduler and the destinations around the hold unit
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_copy_env
    `EVB_PROVE_ASSUME(CopyOfFreeHandle,
                      !copy_valid_i[s] ||
                      (!holder_q[copy_handle_i[s]] && !kept_q[copy_handle_i[s]] &&
                       !charged_q[copy_handle_i[s]] && !walk_out_q[copy_handle_i[s]] &&
                       !primary_sent_q[copy_handle_i[s]] && !copy_sent_q[copy_handle_i[s]] &&
                       !spy_charged_q[copy_handle_i[s]] &&
                       !(frozen_q && (frozen_handle_q == copy_handle_i[s])) &&
                       !(read_valid_q && (read_handle_q == copy_handle_i[s])) &&
                       !(wait_valid_i && (wait_handle_i == copy_handle_i[s])) &&
                       !(judged_q && (judged_handle_q == copy_handle_i[s]))))
  end
  `EVB_PROVE_ASSUME(CopiesOfTwoHandles,
                    !(copy_valid_i[0] && copy_valid_i[1] && (copy_handle_i[0] == copy_handle_i[1])))
  `EVB_PROVE_ASSUME(CopyTakenOnce,
                    !(wait_valid_i && wait_copy_i) ||
                    (holder_q[wait_handle_i] && !copy_taken_q[wait_handle_i]))
  `EVB_PROVE_ASSUME(PrimaryTakenOnce,
                    !(wait_valid_i && !wait_copy_i) ||
                    (!primary_sent_q[wait_handle_i] && !kept_q[wait_handle_i] &&
                     !walk_out_q[wait_handle_i] && !spy_charged_q[wait_handle_i] &&
                     !(read_valid_q && (read_handle_q == wait_handle_i))))
  // The spy freezes a primary in its record read, the cycle after its take, and only while no
  // event is frozen. A primary is done no earlier than the cycle after its record is offered.
  `EVB_PROVE_ASSUME(FreezeInRead,
                    !freeze_valid_i ||
                    (read_valid_q && (freeze_handle_i == read_handle_q) && !frozen_q &&
                     !spy_charged_q[freeze_handle_i]))
  `EVB_PROVE_ASSUME(FreezeOfCopiedClass,
                    !(freeze_valid_i && charged_q[freeze_handle_i]) ||
                    (freeze_cls_i == cls_q[freeze_handle_i]))
  `EVB_PROVE_ASSUME(OneCopyDone, copy_done_count <= 3'd1)
  for (genvar d = 0; d < NumDests; d++) begin : gen_done_env
    `EVB_PROVE_ASSUME(DoneOfSent,
                      !done_valid_i[d] ||
                      (done_i[d].copy ? copy_sent_q[done_i[d].handle] :
                                        (primary_sent_q[done_i[d].handle] &&
                                         !(read_valid_q && (read_handle_q == done_i[d].handle)))))
    for (genvar e = d + 1; e < NumDests; e++) begin : gen_pair
      `EVB_PROVE_ASSUME(DonesOfOneSend,
                        !(done_valid_i[d] && done_valid_i[e] && (done_i[d].copy == done_i[e].copy) &&
                          (done_i[d].handle == done_i[e].handle)))
    end
  end
  // A walk counts as waiting in the hold while its mask is read, before it is offered. The walker
  // reports only jobs it took, so no done names such a handle, nor the one on offer.
  `EVB_PROVE_ASSUME(NoDoneOnOffer,
                    !(walk_done_valid_i && release_walk_valid_o &&
                      (release_walk_o.handle == walk_done_i.handle)))
  for (genvar i = 0; i < 2; i++) begin : gen_path_env
    `EVB_PROVE_ASSUME(NoDoneInReadPath,
                      !(walk_done_valid_i && read_path_valid_i[i] &&
                        (read_path_handle_i[i] == walk_done_i.handle)))
  end
  for (genvar d = 0; d < NumDests; d++) begin : gen_class_env
    `EVB_PROVE_ASSUME(CopyDoneOfClass,
                      !(done_valid_i[d] && done_i[d].copy) || (done_i[d].cls == cls_q[done_i[d].handle]))
  end
  `EVB_PROVE_ASSUME(UnreachedWithinEvent,
                    !(walk_done_valid_i && walk_out_q[walk_done_i.handle]) ||
                    ((!charged_q[walk_done_i.handle] ||
                      (walk_done_i.unreached <= charge_q[walk_done_i.handle])) &&
                     (!spy_charged_q[walk_done_i.handle] ||
                      (walk_done_i.unreached <= spy_charge[walk_done_i.handle]))))
  `EVB_PROVE_ASSUME(ChargesWithinBuffer, charged_total <= TotalW'(NumCells))
  `EVB_PROVE_ASSUME(ConfigHeld, !started_q || (cfg_i == cfg_q))

  // Check the keep bit
  `EVB_PROVE(KeepOnlyForHolder,
             !keep_o || (wait_valid_i && !wait_copy_i && holder_q[wait_handle_i]))
  `EVB_PROVE(KeepForEveryHolder,
             !(wait_valid_i && !wait_copy_i && holder_q[wait_handle_i]) || keep_o)

  // Check the freeze
  `EVB_PROVE(FrozenMatches,
             (frozen_o == frozen_q) && (!frozen_q || (unit_frozen_handle_i == frozen_handle_q)))

  // Check the release walks, which follow the last of the primary, the copy and the spy
  `EVB_PROVE(WalkAfterLastHolder,
             !walk_issue ||
             (kept_q[walk_handle] && primary_finished_q[walk_handle] && !holder_q[walk_handle] &&
              (!mon_kept_q[walk_handle] || copy_finished_q[walk_handle]) &&
              !(frozen_q && (frozen_handle_q == walk_handle))))
  `EVB_PROVE(WalkOncePerKeep, !walk_issue || !walked_q[walk_handle])
  `EVB_PROVE(WalkJobOfHold,
             !release_walk_valid_o ||
             (release_walk_o.held && (release_walk_o.cls == cls_q[release_walk_o.handle])))

  // Check the releases
  for (genvar d = 0; d < NumDests; d++) begin : gen_release
    `EVB_PROVE(ReleaseAfterLastReader,
               !done_release_o[d] ||
               (done_valid_i[d] && !done_i[d].copy && !holder_q[done_i[d].handle] &&
                !copy_sent_q[done_i[d].handle] && !kept_q[done_i[d].handle] &&
                !(frozen_q && (frozen_handle_q == done_i[d].handle))))
  end
  `EVB_PROVE(WalkReleaseAfterWalk,
             !walk_release_valid_o ||
             (walk_out_q[walk_release_handle_o] && primary_finished_q[walk_release_handle_o] &&
              (!mon_kept_q[walk_release_handle_o] || copy_finished_q[walk_release_handle_o]) &&
              !(frozen_q && (frozen_handle_q == walk_release_handle_o))))
  `EVB_PROVE(WalkDoneOnlyOutstanding,
             walk_release_valid_o == (walk_done_valid_i && walk_out_q[walk_done_i.handle]))
  `EVB_PROVE(WalkReleaseNamesDone, !walk_release_valid_o ||
             (walk_release_handle_o == walk_done_i.handle))

  // Check the returns against the charges of each hold
  `EVB_PROVE(ReturnOfCharge, !whole_return || charged_q[judged_handle_q])
  `EVB_PROVE(WalkReturnOfCharge,
             !walk_release_valid_o ||
             (mon_kept_q[walk_release_handle_o] ? charged_q[walk_release_handle_o] :
                                                  spy_charged_q[walk_release_handle_o]))
  `EVB_PROVE(ReturnWhenOwed, mon_return_valid_o == owed_valid_q)
  `EVB_PROVE(ReturnEqualsCharge, !owed_valid_q ||
             (sum_t'(mon_return_cells_o) == owed_cells_q))
  `EVB_PROVE(SpyReturnWhenOwed, spy_return_valid_o == spy_owed_valid_q)
  `EVB_PROVE(SpyReturnEqualsCharge, !spy_owed_valid_q || (spy_return_cells_o == spy_owed_cells_q))
  `EVB_PROVE(LeakOfWalk, leak_cells_o == owed_leak_q)
  `EVB_PROVE(KeptHoldsCharge, (kept_q & ~(mon_kept_q | spy_charged_q)) == '0)
  `EVB_PROVE(MonKeptHoldsCharge, (mon_kept_q & ~charged_q) == '0)
  `EVB_PROVE(SpyChargeKept, (spy_charged_q & ~kept_q) == '0)

  // Reach both kinds of return
  `EVB_PROVE_COVER(CoverWholeReturn, whole_return)
  `EVB_PROVE_COVER(CoverWalkReturn, walk_release_valid_o && (walk_done_i.unreached != '0))
  `EVB_PROVE_COVER(CoverDoneDropped, walk_done_valid_i && !walk_release_valid_o)
  `EVB_PROVE_COVER(CoverSpyReturn, spy_return_valid_o)
  `EVB_PROVE_COVER(CoverBothReturns, spy_return_valid_o && mon_return_valid_o)
  `EVB_PROVE_COVER(CoverUnfreezeWithDone,
                   unfreeze && (done_valid_i != '0) && (done_i[0].handle == frozen_handle_q) &&
                   !done_i[0].copy)

  // Check the unit's state against the reference, which the induction needs
  `EVB_PROVE(MatchHolder, unit_holder_i == holder_q)
  `EVB_PROVE(MatchKept, unit_kept_i == kept_q)
  `EVB_PROVE(MatchMonKept, unit_mon_kept_i == mon_kept_q)
  `EVB_PROVE(MatchSpyKept, unit_spy_kept_i == spy_charged_q)
  `EVB_PROVE(FrozenCharged, !frozen_q || (spy_charged_q[frozen_handle_q] && !walked_q[frozen_handle_q]))
  `EVB_PROVE(MatchJudged,
             (unit_judged_i == judged_q) && (!judged_q || (unit_judged_handle_i == judged_handle_q)))
  `EVB_PROVE(OneWalkInPath,
             (2'(read_path_valid_i[0]) + 2'(read_path_valid_i[1]) + 2'(release_walk_valid_o)) <= 2'd1)
  for (genvar i = 0; i < 2; i++) begin : gen_path
    `EVB_PROVE(PathClass,
               !read_path_valid_i[i] || (read_path_cls_i[i] == cls_q[read_path_handle_i[i]]))
  end
  for (genvar h = 0; h < NumHandles; h++) begin : gen_handle
    logic in_path;
    logic frozen_here;
    logic both_done;
    assign in_path = (read_path_valid_i[0] && (read_path_handle_i[0] == handle_t'(h))) ||
        (read_path_valid_i[1] && (read_path_handle_i[1] == handle_t'(h))) ||
        (release_walk_valid_o && (release_walk_o.handle == handle_t'(h)));
    assign frozen_here = frozen_q && (frozen_handle_q == handle_t'(h));
    assign both_done = primary_finished_q[h] && !holder_q[h] && !frozen_here &&
        (!mon_kept_q[h] || copy_finished_q[h]);

    `EVB_PROVE(MatchWaiting, unit_walk_wait_i[h] == (walk_out_q[h] || in_path))
    `EVB_PROVE(MatchOwed,
               unit_walk_owed_i[h] == (kept_q[h] && !walked_q[h] && both_done && !in_path))
    `EVB_PROVE(MatchPrimaryDone,
               unit_primary_done_i[h] ==
               (kept_q[h] && primary_finished_q[h] && (holder_q[h] || frozen_here)))
    `EVB_PROVE(WaitingOnlyKept, !unit_walk_wait_i[h] || (kept_q[h] && both_done))
    `EVB_PROVE(PathNotHanded,
               !in_path || (kept_q[h] && !walked_q[h] && !walk_out_q[h] && both_done))
    `EVB_PROVE(KeptCopyFinished, !mon_kept_q[h] || holder_q[h] || copy_finished_q[h])
    `EVB_PROVE(PendingCopyKept, !(holder_q[h] && kept_q[h]) || mon_kept_q[h])
    `EVB_PROVE(WalkedWaiting, !(kept_q[h] && walked_q[h]) || unit_walk_wait_i[h])
    `EVB_PROVE(HandedOnlyWalked, !walk_out_q[h] || (kept_q[h] && walked_q[h]))
    `EVB_PROVE(MatchClass, !(charged_q[h] || spy_charged_q[h]) || (unit_cls_i[h] == cls_q[h]))
    `EVB_PROVE(ChargeOfClass,
               !charged_q[h] || (charge_q[h] == cfg_i.cls[cls_q[h]].max_event_cells))
    `EVB_PROVE(ChargedWhileHeld, !(holder_q[h] || mon_kept_q[h]) || charged_q[h])
    `EVB_PROVE(HeldWhileCharged, !charged_q[h] || holder_q[h] || mon_kept_q[h])
    `EVB_PROVE(FrozenPrimarySent,
               !frozen_here || primary_sent_q[h] || primary_finished_q[h])
    `EVB_PROVE(ReadOfSentPrimary,
               !(read_valid_q && (read_handle_q == handle_t'(h))) ||
               (primary_sent_q[h] && !primary_finished_q[h] && !spy_charged_q[h] &&
                !walk_out_q[h] && (kept_q[h] == mon_kept_q[h])))
    `EVB_PROVE(CopyInFlightHeld, !copy_sent_q[h] || holder_q[h])
    `EVB_PROVE(CopyTakenBeforeDone,
               !(copy_sent_q[h] || copy_finished_q[h]) || (copy_taken_q[h] && !(copy_sent_q[h] && copy_finished_q[h])))
    `EVB_PROVE(CopyFinishedJudged,
               !(holder_q[h] && copy_finished_q[h]) ||
               (judged_q && (judged_handle_q == handle_t'(h))))
    `EVB_PROVE(PrimaryAfterChoice,
               !(holder_q[h] && !kept_q[h]) || (!primary_sent_q[h] && !primary_finished_q[h]))
    `EVB_PROVE(KeptPrimarySent,
               !kept_q[h] || (primary_sent_q[h] != primary_finished_q[h]))
    `EVB_PROVE(JudgedCopyFinished,
               !(judged_q && (judged_handle_q == handle_t'(h))) ||
               (holder_q[h] && copy_finished_q[h] && !copy_sent_q[h]))
  end

endmodule
