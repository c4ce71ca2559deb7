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

    // RAM wait, compare and decide stages
    input event_id_t fetch_id_i,
    input event_id_t compare_id_i,
    input logic      decide_valid_i,
    input event_id_t decide_id_i,

    // Last row writes, newest first; the newest one is written to the RAM
    input logic     [NumRowWrites-1:0] row_write_valid_i,
    input set_t     [NumRowWrites-1:0] row_write_set_i,
    input tag_row_t [NumRowWrites-1:0] row_write_row_i,

    // Table write of this cycle, and of the cycle before the decide
    input event_id_t  table_write_id_i,
    input set_t       table_write_set_i,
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
  logic fetch_match_q;
  logic write_match_q;
  logic write_set_match_q;

  // Apply a row write that hits the set of the row
  function automatic tag_row_t patch(tag_row_t row, logic hit, tag_row_t write_row);
    if (hit) begin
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
  function automatic lookup_t refresh(lookup_t found, logic id_match, logic set_match,
                                      tag_write_t write);
    lookup_t result;
    result = found;
    if (write.valid && id_match) begin
      result.hit_open = !write.tomb;
      result.hit_tomb = write.tomb;
      result.tomb_reason = CloseDropped;
      result.location = write.location;
      result.entry = write.entry;
    end else if (write.valid && !write.location.in_cam && !found.location.in_cam &&
                 (found.hit_open || found.hit_tomb) && set_match &&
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

  // Compare the sets of the newest row write and the table write a stage
  // early. Their register also drives the write ports of the tag and event
  // RAMs, so synthesis loads it too heavily for a compare at the start of the
  // next stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_match_q <= 1'b0;
      write_match_q <= 1'b0;
      write_set_match_q <= 1'b0;
    end else begin
      fetch_match_q <= table_write_set_i == id_set(fetch_id_i);
      write_match_q <= table_write_id_i == compare_id_i;
      write_set_match_q <= table_write_set_i == compare_set;
    end
  end

  // Patch the row, oldest write first
  always_comb begin
    row_patched = row_raw;
    for (int i = NumRowWrites - 1; i > 0; i--) begin
      row_patched = patch(row_patched, row_write_valid_i[i] && row_write_set_i[i] == compare_set,
                          row_write_row_i[i]);
    end
    row_patched = patch(row_patched, row_write_valid_i[0] && fetch_match_q, row_write_row_i[0]);
  end

  // Compare the patched row
  always_ff @(posedge clk_i) begin
    row_q <= row_patched;
    lookup_q <= lookup(compare_id_i, compare_set, row_patched, way_status_i[compare_set], cam_i);
  end

  // Bring the row and the lookup up to date for the decide
  assign row_o   = patch(row_q, row_write_valid_i[0] && write_set_match_q, row_write_row_i[0]);
  assign found_o = refresh(lookup_q, write_match_q, write_set_match_q, table_write_i);

  `EVB_ASSERT(FoundOneKind, decide_valid_i |-> !(found_o.hit_open && found_o.hit_tomb))

  // Count the ways and entries that hold the decided ID
  logic [$clog2(NumWays+NumCamEntries+1)-1:0] holders;

  always_comb begin
    holders = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (way_status_i[decide_set][w].state != WayFree && row_o[w].event_id == decide_id_i) begin
        holders = holders + 1'b1;
      end
    end
    for (int unsigned e = 0; e < NumCamEntries; e++) begin
      if (cam_i[e].valid && cam_i[e].entry.event_id == decide_id_i) begin
        holders = holders + 1'b1;
      end
    end
  end

  `EVB_ASSERT(OneHolderPerId, decide_valid_i |-> holders <= 1)
  // Check the early compares against the late ones they replace
  logic fetch_set_hit;
  logic write_id_hit;
  logic write_set_hit;
  logic row_set_hit;

  assign fetch_set_hit = row_write_valid_i[0] && row_write_set_i[0] == compare_set;
  assign write_id_hit  = table_write_i.valid && table_write_i.entry.event_id == decide_id_i;
  assign write_set_hit = table_write_i.valid && table_write_i.location.set == decide_set;
  assign row_set_hit   = row_write_valid_i[0] && row_write_set_i[0] == decide_set;

  `EVB_ASSERT(FetchMatchInTime, decide_valid_i |-> $past
                                (fetch_set_hit == (row_write_valid_i[0] && fetch_match_q)))
  `EVB_ASSERT(WriteMatchInTime,
              decide_valid_i |-> write_id_hit == (table_write_i.valid && write_match_q))
  `EVB_ASSERT(WriteSetMatchInTime,
              decide_valid_i |-> write_set_hit == (table_write_i.valid && write_set_match_q))
  `EVB_ASSERT(RowSetMatchInTime,
              decide_valid_i |-> row_set_hit == (row_write_valid_i[0] && write_set_match_q))
  `EVB_COVER(DecideSeesWrite, decide_valid_i && write_id_hit)

endmodule
