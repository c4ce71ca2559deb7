// Scheduler monitoring choice and monitor queue

`include "evb_assert.svh"

module evb_sched_monitor
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The monitor reads the prescales, event sizes and monitoring destination
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic run_start_i,

    // Closes arriving at the scheduler, with the class and destination of their records
    input  logic       [NumCommitSlots-1:0] closed_valid_i,
    input  close_rec_t [NumCommitSlots-1:0] closed_i,
    input  class_t     [NumCommitSlots-1:0] arrive_cls_i,
    input  dest_t      [NumCommitSlots-1:0] arrive_dest_i,
    output logic       [NumCommitSlots-1:0] chosen_o,

    // Charges against the room admission reports
    input  cell_count_t                      mon_room_i,
    output logic        [NumCommitSlots-1:0] mon_charge_valid_o,
    output cell_count_t [NumCommitSlots-1:0] mon_charge_cells_o,
    output mon_stat_t                        mon_stat_o,

    // Charges of the choices that want a copy, decided in this cycle
    output logic [CellCountW:0] pending_cells_o,
    output logic [CellCountW:0] pending_cells_next_o,

    // Copies made and chosen events sent to the monitoring destination itself
    output logic    [NumCommitSlots-1:0] copy_valid_o,
    output handle_t [NumCommitSlots-1:0] copy_handle_o,
    output class_t  [NumCommitSlots-1:0] copy_cls_o,
    output logic    [NumCommitSlots-1:0] monitored_valid_o,
    output handle_t [NumCommitSlots-1:0] monitored_handle_o,

    // Head of the monitor queue, taken by the select
    output logic    head_valid_o,
    output handle_t head_handle_o,
    output class_t  head_cls_o,
    output dest_t   head_dest_o,
    input  logic    pop_i,

    // Status
    output logic busy_o
);

  localparam int unsigned PlaceW = $clog2(MonQueueDepth);
  localparam int unsigned PlaceCountW = $clog2(MonQueueDepth + 1);
  localparam int unsigned CountW = PrescaleW + 1;
  localparam int unsigned MaxStep = NumCommitSlots + 2;
  localparam int unsigned StepW = $clog2(MaxStep + 1);
  localparam int unsigned SmallPrescale = 3;

  typedef logic [PlaceW-1:0] place_t;
  typedef logic [PlaceCountW-1:0] place_count_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [StepW-1:0] step_t;

  typedef struct packed {
    logic        valid;
    handle_t     handle;
    class_t      cls;
    dest_t       dest;
    cell_count_t charge;
  } choice_t;

  typedef struct packed {
    handle_t handle;
    class_t  cls;
    dest_t   dest;
  } entry_t;

  logic [PrescaleW-1:0] count_q[NumClasses];
  logic [PrescaleW-1:0] count_d[NumClasses];
  logic [NumClasses-1:0] hit_first;
  logic [NumClasses-1:0] hit_second;
  logic [NumClasses-1:0] hit_first_d;
  logic [NumClasses-1:0] hit_second_d;
  logic [NumClasses-1:0] hit_first_q;
  logic [NumClasses-1:0] hit_second_q;
  logic [NumClasses-1:0] prescaled_q;
  logic [NumClasses-1:0][SmallPrescale:1] prescale_within_q;
  logic [NumClasses-1:0] restart;
  step_t [NumClasses-1:0] step;
  logic [NumClasses-1:0][MaxStep:1] reach;
  logic [NumCommitSlots-1:0] counted;
  logic [NumCommitSlots-1:0] chosen;
  logic same_class;
  choice_t [NumCommitSlots-1:0] choice_q;

  logic [NumCommitSlots-1:0] to_mon_dest;
  logic [NumCommitSlots-1:0] wants_copy;
  cell_count_t [NumCommitSlots-1:0] charge;
  cell_count_t [NumCommitSlots-1:0] arrive_charge;
  logic [CellCountW:0] charge_pair_d;
  logic [CellCountW:0] charge_pair_q;
  logic [NumCommitSlots-1:0] pending_d;
  logic [CellCountW:0] pending_cells_d;
  logic [CellCountW:0] pending_cells_q;
  logic [NumCommitSlots-1:0] has_place;
  logic [NumCommitSlots-1:0] fits;
  logic [NumCommitSlots-1:0] copy;
  logic [NumCommitSlots-1:0] skip_queue;
  logic [NumCommitSlots-1:0] skip_charge;
  mon_stat_t stat_q;

  entry_t entries_q[MonQueueDepth];
  place_t write_q;
  place_t read_q;
  place_count_t used_q;
  place_count_t free_places;

  // Register the prescale flags of each class
  // The configuration changes only while the block is drained, so the flags
  // are current by the first close that reads them. The hits of the next count
  // are compared a cycle ahead, so the choice reads flags and not a sum and a
  // compare of the prescale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescaled_q       <= '0;
      prescale_within_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        prescaled_q[c] <= cfg_i.cls[c].mon_prescale != '0;
        for (int unsigned k = 1; k <= SmallPrescale; k++) begin
          prescale_within_q[c][k] <= (cfg_i.cls[c].mon_prescale != '0) &&
              (cfg_i.cls[c].mon_prescale <= PrescaleW'(k));
        end
      end
    end
  end

  assign hit_first  = hit_first_q;
  assign hit_second = hit_second_q;

  // Judge slot 0 first. A second close of the same class counts on from the first, and after a
  // choice it restarts at zero, so it is chosen only with a prescale of one.
  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      counted[s] = closed_valid_i[s] && !closed_i[s].discard && prescaled_q[arrive_cls_i[s]];
    end
    same_class = counted[0] && (arrive_cls_i[0] == arrive_cls_i[1]);
    chosen[0]  = counted[0] && hit_first[arrive_cls_i[0]];
    if (same_class) begin
      chosen[1] = counted[1] && (chosen[0] ? prescale_within_q[arrive_cls_i[1]][1] :
          hit_second[arrive_cls_i[1]]);
    end else begin
      chosen[1] = counted[1] && hit_first[arrive_cls_i[1]];
    end
  end

  // Step the counts, noting for each class whether it restarts and how many closes follow
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      count_d[c] = count_q[c];
      restart[c] = 1'b0;
      step[c]    = '0;
    end
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (counted[s]) begin
        count_d[arrive_cls_i[s]] = chosen[s] ? '0 : count_d[arrive_cls_i[s]] + 1'b1;
        if (chosen[s]) begin
          restart[arrive_cls_i[s]] = 1'b1;
          step[arrive_cls_i[s]]    = '0;
        end else begin
          step[arrive_cls_i[s]] = step[arrive_cls_i[s]] + 1'b1;
        end
      end
    end
  end

  // Compare the present counts a few steps ahead, then pick the hits of the next count. A count
  // that restarts is at most one, so the small prescale flags give its hits.
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned j = 1; j <= MaxStep; j++) begin
        reach[c][j] = (cfg_i.cls[c].mon_prescale != '0) &&
            (count_t'(count_q[c]) + count_t'(j) >= count_t'(cfg_i.cls[c].mon_prescale));
      end
      if (run_start_i || (restart[c] && (step[c] == '0))) begin
        hit_first_d[c]  = prescale_within_q[c][1];
        hit_second_d[c] = prescale_within_q[c][2];
      end else if (restart[c]) begin
        hit_first_d[c]  = prescale_within_q[c][2];
        hit_second_d[c] = prescale_within_q[c][3];
      end else begin
        case (step[c])
          StepW'(0): begin
            hit_first_d[c]  = reach[c][1];
            hit_second_d[c] = reach[c][2];
          end
          StepW'(1): begin
            hit_first_d[c]  = reach[c][2];
            hit_second_d[c] = reach[c][3];
          end
          default: begin
            hit_first_d[c]  = reach[c][3];
            hit_second_d[c] = reach[c][4];
          end
        endcase
      end
    end
  end

  // Look up the charges of the arriving closes, and sum those that will want a copy. The sums
  // are built ahead of the choice, which only selects among them.
  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      arrive_charge[s] = cfg_i.cls[arrive_cls_i[s]].max_event_cells;
      pending_d[s] = chosen[s] && (arrive_dest_i[s] != cfg_i.mon_dest);
    end
    charge_pair_d = {1'b0, arrive_charge[0]} + {1'b0, arrive_charge[1]};
    case (pending_d)
      2'b11:   pending_cells_d = charge_pair_d;
      2'b01:   pending_cells_d = {1'b0, arrive_charge[0]};
      2'b10:   pending_cells_d = {1'b0, arrive_charge[1]};
      default: pending_cells_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        count_q[c] <= '0;
      end
      hit_first_q     <= '0;
      hit_second_q    <= '0;
      choice_q        <= '0;
      charge_pair_q   <= '0;
      pending_cells_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        count_q[c] <= run_start_i ? '0 : count_d[c];
      end
      hit_first_q  <= hit_first_d;
      hit_second_q <= hit_second_d;
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        choice_q[s].valid <= chosen[s];
        if (chosen[s]) begin
          choice_q[s].handle <= closed_i[s].handle;
          choice_q[s].cls    <= arrive_cls_i[s];
          choice_q[s].dest   <= arrive_dest_i[s];
          choice_q[s].charge <= arrive_charge[s];
        end
      end
      charge_pair_q   <= charge_pair_d;
      pending_cells_q <= pending_cells_d;
    end
  end

  assign chosen_o = chosen;

  // Judge each choice a cycle later against the places and the room, slot 0 first. The charges
  // and their sum are looked up as the choice is registered, so the judgement starts from flops.
  assign free_places = place_count_t'(MonQueueDepth) - used_q;

  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      to_mon_dest[s] = choice_q[s].dest == cfg_i.mon_dest;
      wants_copy[s] = choice_q[s].valid && !to_mon_dest[s];
      charge[s] = choice_q[s].charge;
    end

    has_place[0] = free_places != '0;
    fits[0] = charge[0] <= mon_room_i;
    copy[0] = wants_copy[0] && has_place[0] && fits[0];

    has_place[1] = copy[0] ? (free_places > place_count_t'(1)) : (free_places != '0);
    fits[1] = copy[0] ? (charge_pair_q <= {1'b0, mon_room_i}) : (charge[1] <= mon_room_i);
    copy[1] = wants_copy[1] && has_place[1] && fits[1];

    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      skip_queue[s]  = wants_copy[s] && !has_place[s];
      skip_charge[s] = wants_copy[s] && has_place[s] && !fits[s];
    end
  end

  // Report the outcome per slot a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.copied      <= copy;
      stat_q.skip_queue  <= skip_queue;
      stat_q.skip_charge <= skip_charge;
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        stat_q.cls[s] <= choice_q[s].cls;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      mon_charge_valid_o[s] = copy[s];
      mon_charge_cells_o[s] = charge[s];
      copy_valid_o[s]       = copy[s];
      copy_handle_o[s]      = choice_q[s].handle;
      copy_cls_o[s]         = choice_q[s].cls;
      monitored_valid_o[s]  = choice_q[s].valid && to_mon_dest[s];
      monitored_handle_o[s] = choice_q[s].handle;
    end
  end

  assign mon_stat_o = stat_q;
  assign pending_cells_o = pending_cells_q;
  assign pending_cells_next_o = pending_cells_d;

  // Keep the copies waiting for the monitoring destination in choice order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      used_q  <= '0;
    end else begin
      write_q <= write_q + place_t'(copy[0]) + place_t'(copy[1]);
      read_q  <= read_q + place_t'(pop_i);
      used_q  <= used_q + place_count_t'(copy[0]) + place_count_t'(copy[1]) - place_count_t'(pop_i);
    end
  end

  // Write the entries, slot 1 behind slot 0 when both are copied
  always_ff @(posedge clk_i) begin
    if (copy[0]) begin
      entries_q[write_q] <= '{
          handle: choice_q[0].handle,
          cls: choice_q[0].cls,
          dest: choice_q[0].dest
      };
    end
    if (copy[1]) begin
      entries_q[write_q+place_t'(copy[0])] <= '{
          handle: choice_q[1].handle,
          cls: choice_q[1].cls,
          dest: choice_q[1].dest
      };
    end
  end

  assign head_valid_o  = used_q != '0;
  assign head_handle_o = entries_q[read_q].handle;
  assign head_cls_o    = entries_q[read_q].cls;
  assign head_dest_o   = entries_q[read_q].dest;

  assign busy_o = (used_q != '0) || (choice_q[0].valid || choice_q[1].valid);

  // Check the choices and the queue
  `EVB_ASSERT(PopOfHead, pop_i |-> head_valid_o)
  `EVB_ASSERT(QueueNeverOverflows, used_q <= place_count_t'(MonQueueDepth))
  `EVB_ASSERT(
      ChargesWithinRoom,
      ({1'b0, copy[0] ? mon_charge_cells_o[0] : '0} + {1'b0, copy[1] ? mon_charge_cells_o[1] : '0}) <= {1'b0, mon_room_i})
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_slot_checks
    `EVB_ASSERT(CopyOnlyOfChoice,
                copy_valid_o[s] |-> choice_q[s].valid && choice_q[s].dest != cfg_i.mon_dest)
    `EVB_ASSERT(ChoiceNeverDiscard, chosen_o[s] |-> closed_valid_i[s] && !closed_i[s].discard)
    `EVB_ASSERT(OneOutcome, $onehot0({copy[s], skip_queue[s], skip_charge[s]}))
    `EVB_COVER(SkipForQueue, skip_queue[s])
    `EVB_COVER(SkipForCharge, skip_charge[s])
  end
  `EVB_ASSERT(
      ChargePairOfChoices,
      choice_q[0].valid && choice_q[1].valid |-> charge_pair_q == {1'b0, charge[0]} + {1'b0, charge[1]})
  `EVB_ASSERT(
      PendingOfChoices,
      pending_cells_q == ({1'b0, wants_copy[0] ? charge[0] : '0} + {1'b0, wants_copy[1] ? charge[1] : '0}))
  `EVB_ASSERT(
      ChargesWithinPending,
      ({1'b0, copy[0] ? charge[0] : '0} + {1'b0, copy[1] ? charge[1] : '0}) <= pending_cells_q)
  for (genvar c = 0; c < NumClasses; c++) begin : gen_class_checks
    `EVB_ASSERT(PrescaleFlagsCurrent,
                (closed_valid_i != '0) |->
                (prescaled_q[c] == (cfg_i.cls[c].mon_prescale != '0)) &&
                (prescale_within_q[c][1] == (cfg_i.cls[c].mon_prescale == PrescaleW'(1))))
    `EVB_ASSERT(HitsMatchCount,
                (closed_valid_i != '0) |->
                (hit_first_q[c] == ((cfg_i.cls[c].mon_prescale != '0) &&
                 (count_t'(count_q[c]) + count_t'(1) >= count_t'(cfg_i.cls[c].mon_prescale)))) &&
                (hit_second_q[c] == ((cfg_i.cls[c].mon_prescale != '0) &&
                 (count_t'(count_q[c]) + count_t'(2) >= count_t'(cfg_i.cls[c].mon_prescale)))))
  end
  `EVB_COVER(TwoChoicesInOneCycle, chosen_o == '1)
  `EVB_COVER(TwoCopiesInOneCycle, copy == '1)
  `EVB_ASSERT_INIT(TwoCommitSlots, NumCommitSlots == 2)
  `EVB_ASSERT_INIT(DepthPowerOfTwo, MonQueueDepth == (1 << PlaceW))

endmodule
