// Scheduler spy arming and match

`include "evb_assert.svh"

module evb_sched_spy
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The spy reads the maximum event size of each class
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Arming from the registers, and the room for a charge. The hold takes the release pulse.
    /* verilator lint_off UNUSEDSIGNAL */
    input spy_ctrl_t   ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cell_count_t room_i,

    // Charges of the copies decided in this cycle, from the monitor's registered choices, and
    // those of the next cycle
    input logic [CellCountW:0] pending_cells_i,
    input logic [CellCountW:0] pending_cells_next_i,

    // An event is frozen in the hold
    input logic frozen_i,

    // Primary whose record is read and offered in this cycle
    input logic      read_valid_i,
    input event_id_t read_event_id_i,
    input class_t    read_cls_i,
    input dest_t     read_dest_i,

    // Keep bit of the offered record, and the freeze
    output logic keep_o,
    output logic freeze_o,

    // Charge of a freeze, and a match whose charge did not fit
    output logic        charge_valid_o,
    output cell_count_t charge_cells_o,
    output logic        miss_o,

    // Status
    output logic armed_o
);

  localparam int unsigned SumW = CellCountW + 2;

  typedef logic [SumW-1:0] sum_t;

  logic armed_q;
  logic hit_id;
  logic hit_cls;
  logic hit_dest;
  logic hit;
  logic match;
  logic room_open;
  sum_t [NumClasses-1:0] need_q;
  logic [NumClasses-1:0] fits_cls;
  logic fits;

  // Compare the record with the arming. The ID and the room are compared in parallel, from
  // registers only.
  assign hit_id   = read_event_id_i == ctrl_i.match;
  assign hit_cls  = read_cls_i == ctrl_i.match[ClassW-1:0];
  assign hit_dest = read_dest_i == ctrl_i.match[DestW-1:0];

  always_comb begin
    case (ctrl_i.mode)
      SpyMatchId:    hit = hit_id;
      SpyMatchClass: hit = hit_cls;
      SpyMatchDest:  hit = hit_dest;
      default:       hit = 1'b0;
    endcase
  end

  assign match = read_valid_i && armed_q && !frozen_i && hit;

  // Add the charge of every class to the copies of the next cycle a cycle ahead, so the fit
  // is one compare with the room, then pick the record's class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        need_q[c] <= sum_t'(cfg_i.cls[c].max_event_cells) + sum_t'(pending_cells_next_i);
      end
    end
  end

  assign room_open = room_i != '0;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      fits_cls[c] = need_q[c] <= sum_t'(room_i);
    end
  end

  assign fits           = room_open && fits_cls[read_cls_i];

  assign freeze_o       = match && fits;
  assign keep_o         = freeze_o;
  assign charge_valid_o = freeze_o;
  assign charge_cells_o = cfg_i.cls[read_cls_i].max_event_cells;
  assign miss_o         = match && !fits;

  // Arm and disarm; a freeze disarms, unless an arm pulse meets it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      if (ctrl_i.disarm) begin
        armed_q <= 1'b0;
      end else if (ctrl_i.arm) begin
        armed_q <= 1'b1;
      end else if (freeze_o) begin
        armed_q <= 1'b0;
      end
    end
  end

  assign armed_o = armed_q;

  // Check the match and the arming
  `EVB_ASSERT(FreezeOnlyArmed, freeze_o |-> armed_q && !frozen_i && read_valid_i)
  `EVB_ASSERT(MissOnlyArmed, miss_o |-> armed_q && !frozen_i && read_valid_i)
  `EVB_ASSERT(FreezeOrMiss, !(freeze_o && miss_o))
  `EVB_ASSERT(NoMatchInModeNone, ctrl_i.mode == SpyMatchNone |-> !freeze_o && !miss_o)
  for (genvar c = 0; c < NumClasses; c++) begin : gen_need_checks
    `EVB_ASSERT(NeedOfClass,
                $past(
                    rst_ni
                ) && $stable(
                    cfg_i.cls[c].max_event_cells
                ) |-> need_q[c] == sum_t'(cfg_i.cls[c].max_event_cells) + sum_t'(pending_cells_i))
  end
  `EVB_ASSERT(FreezeWithinRoom,
              freeze_o |-> (sum_t'(charge_cells_o) + sum_t'(pending_cells_i)) <= sum_t'(room_i))
  `EVB_ASSERT(FreezeDisarms, freeze_o && !ctrl_i.arm |=> !armed_q)
  `EVB_ASSERT(MissStaysArmed, miss_o && !ctrl_i.disarm |=> armed_q)
  `EVB_ASSERT(DisarmWins, ctrl_i.disarm |=> !armed_q)
  `EVB_ASSERT_KNOWN(ControlKnown, {armed_q, freeze_o, miss_o})
  `EVB_COVER(MatchMisses, miss_o)
  `EVB_COVER(MatchFreezes, freeze_o)
  `EVB_COVER(ArmMeetsMatch, ctrl_i.arm && (freeze_o || miss_o))
  `EVB_COVER(DisarmMeetsMatch, ctrl_i.disarm && (freeze_o || miss_o))
  `EVB_COVER(MatchWithCopyCharge, freeze_o && (pending_cells_i != '0))
  `EVB_COVER(MatchWhileFrozen, read_valid_i && armed_q && frozen_i && hit)

endmodule
