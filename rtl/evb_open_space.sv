// Event table open space and out-of-order places

`include "evb_assert.svh"

module evb_open_space
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The unit reads only a few fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event of the opening lane
    input class_t          open_cls_i,
    input way_row_status_t open_status_i,

    // Space held elsewhere
    input logic          [   NumClasses-1:0] admit_ok_i,
    input cam_entry_t    [NumCamEntries-1:0] cam_i,
    input cam_count_t                        cam_used_i,
    input logic          [   NumClasses-1:0] cam_class_used_i,
    input logic                              pool_head_valid_i,
    input handle_count_t                     free_handles_i,
    input logic          [   NumClasses-1:0] class_used_i,

    // Out-of-order places taken and freed
    input logic                         out_of_order_open_i,
    input side_count_t [NumClasses-1:0] out_of_order_freed_i,

    output logic       way_available_o,
    output way_t       way_chosen_o,
    output cam_index_t cam_free_o,
    output logic       admissible_o,
    output logic       place_available_o
);

  logic way_free_found;
  logic way_tomb_found;
  way_t way_free;
  way_t way_tomb;
  logic cam_free_found;
  logic [ClassW:0] handle_reserve;
  logic [ClassW:0] cam_reserve;
  logic [ClassW:0] place_reserve;
  side_count_t places_free_q;
  side_count_t [NumClasses-1:0] places_held_q;
  logic places_conserved;

  // Pick the first free way, else the first tombstone, and the first free CAM entry
  always_comb begin
    way_free_found = 1'b0;
    way_tomb_found = 1'b0;
    way_free = '0;
    way_tomb = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (open_status_i[w].state == WayFree) begin
        way_free_found = 1'b1;
        way_free = way_t'(w);
      end
      if (open_status_i[w].state == WayTomb) begin
        way_tomb_found = 1'b1;
        way_tomb = way_t'(w);
      end
    end
    cam_free_found = 1'b0;
    cam_free_o = '0;
    for (int e = NumCamEntries - 1; e >= 0; e--) begin
      if (!cam_i[e].valid) begin
        cam_free_found = 1'b1;
        cam_free_o = cam_index_t'(e);
      end
    end
  end

  assign way_available_o = way_free_found || way_tomb_found;
  assign way_chosen_o = way_free_found ? way_free : way_tomb;

  // Keep one handle, CAM entry and place for each enabled lossless class
  always_comb begin
    handle_reserve = '0;
    cam_reserve = '0;
    place_reserve = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (class_t'(c) != open_cls_i && cfg_i.cls[c].lossless &&
          cfg_i.cls[c].expected_enabled != '0) begin
        if (!class_used_i[c]) begin
          handle_reserve = handle_reserve + 1'b1;
        end
        if (!cam_class_used_i[c]) begin
          cam_reserve = cam_reserve + 1'b1;
        end
        if (places_held_q[c] == '0) begin
          place_reserve = place_reserve + 1'b1;
        end
      end
    end
  end

  assign place_available_o = places_free_q > side_count_t'(place_reserve);

  assign admissible_o = admit_ok_i[open_cls_i] && !cfg_i.invalid && pool_head_valid_i &&
      (free_handles_i > handle_count_t'(handle_reserve)) &&
      (way_available_o ||
       (cam_free_found &&
        (cam_count_t'(NumCamEntries) - cam_used_i > cam_count_t'(cam_reserve))));

  // Take a place at each out-of-order open and get it back when the scheduler frees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      places_free_q <= side_count_t'(NumSideEntries);
      places_held_q <= '0;
    end else begin
      logic [SideCountW+ClassW-1:0] freed_total;
      freed_total = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        freed_total = freed_total + (SideCountW + ClassW)'(out_of_order_freed_i[c]);
        places_held_q[c] <= places_held_q[c] - out_of_order_freed_i[c] +
            side_count_t'(out_of_order_open_i && open_cls_i == class_t'(c));
      end
      places_free_q <= places_free_q + side_count_t'(freed_total) -
          side_count_t'(out_of_order_open_i);
    end
  end

  // Check that every place is free or held by one class
  always_comb begin
    logic [SideCountW+ClassW-1:0] places_total;
    places_total = (SideCountW + ClassW)'(places_free_q);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      places_total = places_total + (SideCountW + ClassW)'(places_held_q[c]);
    end
    places_conserved = places_total == (SideCountW + ClassW)'(NumSideEntries);
  end

  `EVB_ASSERT(PlacesBound, places_free_q <= side_count_t'(NumSideEntries))
  `EVB_ASSERT(PlacesConserved, places_conserved)
  `EVB_ASSERT(PlaceTakenWhenFree, out_of_order_open_i |-> place_available_o)
  for (genvar c = 0; c < NumClasses; c++) begin : gen_place_checks
    `EVB_ASSERT(FreedHeld, out_of_order_freed_i[c] <= places_held_q[c])
  end

endmodule
