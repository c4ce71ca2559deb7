// Way state and overflow CAM

`include "evb_assert.svh"

module evb_way_state
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_tombs_i,

    // Quarters whose tombstones expire
    input quarter_mask_t expire_quarters_i,

    // Open or drop from the ID lane
    input tag_write_t write_i,
    input way_write_t way_write_i,

    // Retire from the close
    input logic    [NumCommitSlots-1:0] retire_valid_i,
    input retire_t [NumCommitSlots-1:0] retire_i,

    output way_row_status_t [      NumSets-1:0] way_status_o,
    output cam_entry_t      [NumCamEntries-1:0] cam_o,
    output cam_count_t                          cam_used_o,
    output logic            [   NumClasses-1:0] cam_class_used_o
);

  way_row_status_t [NumSets-1:0] way_status_d;
  way_row_status_t [NumSets-1:0] way_status_q;
  cam_entry_t [NumCamEntries-1:0] cam_d;
  cam_entry_t [NumCamEntries-1:0] cam_q;
  logic [NumCamEntries-1:0] cam_valid_q;
  logic tomb_expired;
  tag_entry_t [NumCamEntries-1:0] cam_entry_q;
  way_status_t way_opened;
  way_status_t way_dropped;

  // Way values of an open and a drop
  assign way_opened = '{state: WayOpen, reason: CloseCompleted, quarter: '0};
  assign way_dropped = '{
          state: expire_quarters_i[id_quarter(write_i.entry.event_id)] ? WayFree : WayTomb,
          reason: CloseDropped,
          quarter: id_quarter(write_i.entry.event_id)
      };

  // Next state of every way and entry
  always_comb begin
    way_status_d = way_status_q;
    cam_d = cam_q;
    tomb_expired = 1'b0;

    // Free tombstones on a run start and once the newest ID has left them behind
    for (int unsigned s = 0; s < NumSets; s++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (way_status_q[s][w].state == WayTomb &&
            (clear_tombs_i || expire_quarters_i[way_status_q[s][w].quarter])) begin
          way_status_d[s][w] = '{state: WayFree, reason: CloseCompleted, quarter: '0};
          tomb_expired = tomb_expired || !clear_tombs_i;
        end
      end
    end

    // Retire to a tombstone, or to a free way when the newest ID has already
    // left the event's ID behind. A tombstone written then would see no later
    // step that marks its quarter, and would outlive the wrap.
    for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
      if (retire_valid_i[slot]) begin
        if (retire_i[slot].location.in_cam) begin
          cam_d[retire_i[slot].location.cam].valid = 1'b0;
        end else begin
          way_status_d[retire_i[slot].location.set][retire_i[slot].location.way] = '{
              state: expire_quarters_i[retire_i[slot].quarter] ? WayFree : WayTomb,
              reason: retire_i[slot].reason,
              quarter: retire_i[slot].quarter
          };
        end
      end
    end

    if (write_i.valid && write_i.location.in_cam) begin
      cam_d[write_i.location.cam] = '{valid: 1'b1, entry: write_i.entry};
    end

    // Open the chosen way, or leave a tombstone for a lossy drop
    // A refused lossless event keeps the way as it was.
    for (int unsigned s = 0; s < NumSets; s++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (way_write_i.valid && !write_i.location.in_cam && way_write_i.set_select[s] &&
            write_i.location.way == way_t'(w)) begin
          if (way_write_i.admitted) begin
            way_status_d[s][w] = way_opened;
          end else if (!way_write_i.lossless) begin
            way_status_d[s][w] = way_dropped;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_status_q <= '0;
    end else begin
      way_status_q <= way_status_d;
    end
  end

  // Keep the CAM valid bits under reset and the payload in plain flops
  for (genvar e = 0; e < NumCamEntries; e++) begin : gen_cam
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cam_valid_q[e] <= 1'b0;
      end else begin
        cam_valid_q[e] <= cam_d[e].valid;
      end
    end

    // Load the payload of a free entry before the admission is known
    // The entry is only read while its valid bit is set, which still waits for the admission.
    always_ff @(posedge clk_i) begin
      if (way_write_i.valid && write_i.location.in_cam && write_i.location.cam == cam_index_t'(e) &&
          !cam_valid_q[e]) begin
        cam_entry_q[e] <= write_i.entry;
      end
    end

    assign cam_q[e] = '{valid: cam_valid_q[e], entry: cam_entry_q[e]};
  end

  // Count the CAM entries in use, in all and per class
  always_comb begin
    cam_used_o = '0;
    cam_class_used_o = '0;
    for (int unsigned e = 0; e < NumCamEntries; e++) begin
      if (cam_q[e].valid) begin
        cam_used_o = cam_used_o + 1'b1;
        cam_class_used_o[cam_q[e].entry.cls] = 1'b1;
      end
    end
  end

  assign way_status_o = way_status_q;
  assign cam_o = cam_q;

  // Opens take only a way that is not open and an entry that is free
  `EVB_ASSERT(
      OpenWayNotOpen,
      write_i.valid && !write_i.location.in_cam |-> way_status_q[write_i.location.set][write_i.location.way].state != WayOpen)
  `EVB_ASSERT(
      OpenCamFree,
      write_i.valid && write_i.location.in_cam |-> !write_i.tomb && !cam_q[write_i.location.cam].valid)

  `EVB_ASSERT(WayWriteSet,
              way_write_i.valid |-> way_write_i.set_select == NumSets'(1) << write_i.location.set)

  `EVB_COVER(TombstoneExpires, tomb_expired)

  // Retires hit an open way or a valid entry
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_retire_checks
    `EVB_ASSERT(RetireOpen,
                retire_valid_i[slot]
                |-> (retire_i[slot].location.in_cam ?
                     cam_q[retire_i[slot].location.cam].valid :
                     way_status_q[retire_i[slot].location.set][retire_i[slot].location.way].state
                     == WayOpen))
  end
  `EVB_ASSERT(RetireDistinct,
              &retire_valid_i |-> retire_i[0].location != retire_i[NumCommitSlots-1].location)

endmodule
