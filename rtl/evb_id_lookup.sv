// Event table tag lookup

`include "evb_assert.svh"

module evb_id_lookup
  import evb_pkg::*;
  import evb_table_pkg::*;
#(
    parameter int unsigned NumRowWrites = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag row read
    input logic      read_valid_i,
    input event_id_t read_id_i,

    // Compare and decide stages
    input event_id_t compare_id_i,
    input logic      decide_valid_i,
    input event_id_t decide_id_i,

    // Last row writes, newest first; the newest one is written to the RAM
    input logic     [NumRowWrites-1:0] row_write_valid_i,
    input set_t     [NumRowWrites-1:0] row_write_set_i,
    input tag_row_t [NumRowWrites-1:0] row_write_row_i,

    // Table write of the cycle before the decide
    input tag_write_t table_write_i,

    // Way state and CAM
    input way_row_status_t [      NumSets-1:0] way_status_i,
    input cam_entry_t      [NumCamEntries-1:0] cam_i,

    output tag_row_t row_o,
    output lookup_t  found_o
);

  set_t compare_set;
  set_t decide_set;
  tag_row_t row_raw;
  tag_row_t row_patched;
  tag_row_t row_q;
  lookup_t lookup_q;

  // Apply a row write to a row of the same set
  function automatic tag_row_t patch(tag_row_t row, set_t set, logic write_valid, set_t write_set,
                                     tag_row_t write_row);
    if (write_valid && write_set == set) begin
      return write_row;
    end
    return row;
  endfunction

  // Compare the four ways and the CAM by event ID alone
  function automatic lookup_t lookup(event_id_t id, set_t set, tag_row_t row,
                                     way_row_status_t status, cam_entry_t [NumCamEntries-1:0] cam);
    lookup_t result;
    result = '0;
    result.location.set = set;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (row[w].event_id == id) begin
        if (status[w].state == WayOpen) begin
          result.hit_open = 1'b1;
          result.hit_tomb = 1'b0;
          result.location.way = way_t'(w);
          result.entry = row[w];
        end else if (status[w].state == WayTomb && !result.hit_open) begin
          result.hit_tomb = 1'b1;
          result.tomb_reason = status[w].reason;
          result.location.way = way_t'(w);
          result.entry = row[w];
        end
      end
    end
    for (int unsigned e = 0; e < NumCamEntries; e++) begin
      if (cam[e].valid && cam[e].entry.event_id == id) begin
        result.hit_open = 1'b1;
        result.hit_tomb = 1'b0;
        result.location.in_cam = 1'b1;
        result.location.cam = cam_index_t'(e);
        result.entry = cam[e].entry;
      end
    end
    return result;
  endfunction

  // Correct a lookup with the table write of the cycle before
  function automatic lookup_t refresh(lookup_t found, event_id_t id, tag_write_t write);
    lookup_t result;
    result = found;
    if (write.valid && write.entry.event_id == id) begin
      result.hit_open = !write.tomb;
      result.hit_tomb = write.tomb;
      result.tomb_reason = CloseDropped;
      result.location = write.location;
      result.entry = write.entry;
    end else if (write.valid && !write.location.in_cam && !found.location.in_cam &&
                 (found.hit_open || found.hit_tomb) && write.location.set == found.location.set &&
                 write.location.way == found.location.way) begin
      result.hit_open = 1'b0;
      result.hit_tomb = 1'b0;
    end
    return result;
  endfunction

  assign compare_set = id_set(compare_id_i);
  assign decide_set  = id_set(decide_id_i);

  // Tag RAM copy of this lane
  evb_ram_1r1w #(
      .Depth(TagRowDepth),
      .Width(TagRowW)
  ) u_tags (
      .clk_i  (clk_i),
      .we_i   (row_write_valid_i[0]),
      .waddr_i(row_write_set_i[0]),
      .wdata_i(row_write_row_i[0]),
      .re_i   (read_valid_i),
      .raddr_i(id_set(read_id_i)),
      .rdata_o(row_raw)
  );

  // Patch the row, oldest write first
  always_comb begin
    row_patched = row_raw;
    for (int i = NumRowWrites - 1; i >= 0; i--) begin
      row_patched = patch(row_patched, compare_set, row_write_valid_i[i], row_write_set_i[i],
                          row_write_row_i[i]);
    end
  end

  // Compare the patched row
  always_ff @(posedge clk_i) begin
    row_q <= row_patched;
    lookup_q <= lookup(compare_id_i, compare_set, row_patched, way_status_i[compare_set], cam_i);
  end

  // Bring the row and the lookup up to date for the decide
  assign row_o = patch(
      row_q, decide_set, row_write_valid_i[0], row_write_set_i[0], row_write_row_i[0]
  );
  assign found_o = refresh(lookup_q, decide_id_i, table_write_i);

  `EVB_ASSERT(FoundOneKind, decide_valid_i |-> !(found_o.hit_open && found_o.hit_tomb))
  `EVB_COVER(DecideSeesWrite,
             decide_valid_i && table_write_i.valid && table_write_i.entry.event_id == decide_id_i)

endmodule
