// Free list checks of one bank

`include "evb_formal.svh"

module evb_alloc_bank_check
  import evb_pkg::*;
#(
    parameter int unsigned PrefetchDepth = 4,
    parameter int unsigned PushDepth = 8,
    parameter bit LegalFrees = 1'b0,
    parameter bit RowsProven = 1'b0,
    localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth),
    localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1),
    localparam int unsigned PushPtrW = $clog2(PushDepth),
    localparam int unsigned PushCountW = $clog2(PushDepth + 1),
    localparam int unsigned AllocCountW = RowW + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the bank
    input logic                    avail_o,
    input row_t                    row_o,
    input logic                    take_i,
    input logic [NumFreeSlots-1:0] free_valid_i,
    input row_t [NumFreeSlots-1:0] free_row_i,
    input logic                    reinit_i,
    input logic                    double_free_o,

    // Prefetch queue and never-used rows
    input row_t        [PrefetchDepth-1:0] prefetch_q,
    input logic        [ PrefetchPtrW-1:0] prefetch_rd_q,
    input logic        [PrefetchCountW-1:0] prefetch_count_q,
    input bank_count_t                     lazy_next_q,

    // Free-list RAM
    input row_t        list_head_q,
    input row_t        list_tail_q,
    input bank_count_t list_count_q,
    input logic        list_write,
    input logic        list_read,
    input logic        read_issued_q,
    input logic        read_arrive_q,
    input row_t        list_rdata,

    // Allocation state and the check stage
    input logic [CellsPerBank-1:0] allocated_q,
    input logic                    set_valid_q,
    input row_t                    set_row_q,
    input logic                    check_valid_q,
    input logic                    check_ok_q,
    input row_t                    check_row_q,

    // Counts
    input bank_count_t                   free_count_q,
    input logic        [AllocCountW-1:0] alloc_count_q,
    input logic        [ PushCountW-1:0] push_count_q,
    input logic        [ PushCountW-1:0] push_in_count,
    input logic        [ PushCountW-1:0] pending_o,

    // Push buffer
    input row_t [PushDepth-1:0] push_q,
    input logic [ PushPtrW-1:0] push_rd_q,
    input logic [ PushPtrW-1:0] push_wr_q
);

  localparam bank_count_t RowsPerBank = bank_count_t'(CellsPerBank);
  localparam int unsigned PlaceCountW = 4;
  localparam int unsigned RowCheckMax = 16;

  typedef logic [PlaceCountW-1:0] place_count_t;

  // Shadow of the free-list RAM and the rows of the reads in flight
  row_t [CellsPerBank-1:0] list_shadow_q;
  row_t issued_row_q;
  row_t arrive_row_q;

  // Rows that the user holds
  logic [CellsPerBank-1:0] owned_q;
  logic [CellsPerBank-1:0] owned_d;
  logic free_legal;

  // Places that hold each row
  place_count_t [CellsPerBank-1:0] places;
  logic [CellsPerBank-1:0] row_once;

  // Copy every list write and capture each read at its address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_shadow_q <= '0;
      issued_row_q  <= '0;
      arrive_row_q  <= '0;
    end else begin
      if (list_write) begin
        list_shadow_q[list_tail_q] <= check_row_q;
      end
      if (list_read) begin
        issued_row_q <= list_shadow_q[list_head_q];
      end
      arrive_row_q <= issued_row_q;
    end
  end

  // Count the places of each row. The count grows with the square of the
  // bank size, so larger builds leave it out and keep the count checks.
  if (CellsPerBank <= RowCheckMax) begin : gen_places
    always_comb begin
      for (int unsigned r = 0; r < CellsPerBank; r++) begin
        places[r] = '0;

        // Count the valid prefetch entries
        for (int unsigned i = 0; i < PrefetchDepth; i++) begin
          if ((PrefetchCountW'(PrefetchPtrW'(i - prefetch_rd_q)) < prefetch_count_q) &&
              (prefetch_q[i] == row_t'(r))) begin
            places[r] = places[r] + 1'b1;
          end
        end

        // Count the never-used range
        if (bank_count_t'(r) >= lazy_next_q) begin
          places[r] = places[r] + 1'b1;
        end

        // Count the list entries between head and tail
        for (int unsigned j = 0; j < CellsPerBank; j++) begin
          if ((bank_count_t'(row_t'(j - list_head_q)) < list_count_q) &&
              (list_shadow_q[j] == row_t'(r))) begin
            places[r] = places[r] + 1'b1;
          end
        end

        // Count the reads in flight and a good free on its way to the list
        if (read_issued_q && (issued_row_q == row_t'(r))) begin
          places[r] = places[r] + 1'b1;
        end
        if (read_arrive_q && (arrive_row_q == row_t'(r))) begin
          places[r] = places[r] + 1'b1;
        end
        if (check_valid_q && check_ok_q && (check_row_q == row_t'(r))) begin
          places[r] = places[r] + 1'b1;
        end

        // Count the allocation state and a set still in flight
        if (allocated_q[r]) begin
          places[r] = places[r] + 1'b1;
        end
        if (set_valid_q && (set_row_q == row_t'(r))) begin
          places[r] = places[r] + 1'b1;
        end

        row_once[r] = (places[r] == place_count_t'(1));
      end
    end
  end else begin : gen_no_places
    assign places   = '0;
    assign row_once = '1;
  end

  // Track the rows held by the user, who frees each one exactly once
  always_comb begin
    owned_d    = owned_q;
    free_legal = 1'b1;
    for (int unsigned s = 0; s < NumFreeSlots; s++) begin
      if (free_valid_i[s]) begin
        free_legal = free_legal && owned_d[free_row_i[s]];
        owned_d[free_row_i[s]] = 1'b0;
      end
    end
    if (take_i) begin
      owned_d[row_o] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (reinit_i) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_d;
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

  // Constrain the inputs as the cell allocator drives them
  `EVB_PROVE_ASSUME(TakeWhenAvailable, !take_i || avail_o)
  if (!LegalFrees) begin : gen_push_room
    `EVB_PROVE_ASSUME(PushBufferRoom, (push_count_q + push_in_count) <= PushCountW'(PushDepth))
  end
  `EVB_PROVE_ASSUME(ReinitWhenIdle, !reinit_i || (!take_i && (free_valid_i == '0) &&
                                                  (push_count_q == '0) && !check_valid_q))

  if (LegalFrees) begin : gen_legal
    `EVB_PROVE_ASSUME(FreeOnlyHeldRows, free_legal)
  end

  // Check that every row is in exactly one place and the counts match.
  // The user view below assumes these, since they hold for any frees.
  if (!LegalFrees && !RowsProven) begin : gen_rows
    `EVB_PROVE(RowInOnePlace, row_once == '1)
    `EVB_PROVE(FreeCountInRange, free_count_q <= RowsPerBank)
    `EVB_PROVE(ListReadReturnsRow, !read_arrive_q || (list_rdata == arrive_row_q))
    `EVB_PROVE(FreeCountMatchesPlaces,
               free_count_q == (RowsPerBank - lazy_next_q) + list_count_q +
                   bank_count_t'(prefetch_count_q) + bank_count_t'(read_issued_q) +
                   bank_count_t'(read_arrive_q))
    `EVB_PROVE(CountsTotalRows,
               (AllocCountW'(free_count_q) + alloc_count_q + AllocCountW'(pending_o)) ==
                   AllocCountW'(CellsPerBank))
  end else if (LegalFrees) begin : gen_rows_known
    `EVB_PROVE_ASSUME(RowInOnePlace, row_once == '1)
    `EVB_PROVE_ASSUME(ListReadReturnsRow, !read_arrive_q || (list_rdata == arrive_row_q))
  end else begin : gen_counts_known
    `EVB_PROVE_ASSUME(FreeCountInRange, free_count_q <= RowsPerBank)
    `EVB_PROVE_ASSUME(PushCountInRange, push_count_q <= PushCountW'(PushDepth))
    `EVB_PROVE_ASSUME(CountsTotalRows,
                      (AllocCountW'(free_count_q) + alloc_count_q + AllocCountW'(pending_o)) ==
                          AllocCountW'(CellsPerBank))
  end

  // Check the count contract that the allocator totals rely on, and take it
  // as known in the user view
  evb_alloc_bank_contract #(
      .PushCountW (PushCountW),
      .AllocCountW(AllocCountW),
      .Assume     (LegalFrees)
  ) u_contract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (take_i),
      .free_valid_i (free_valid_i),
      .reinit_i     (reinit_i),
      .free_count_o (free_count_q),
      .alloc_count_o(alloc_count_q),
      .pending_o    (pending_o),
      .freed_o      (check_valid_q && check_ok_q),
      .double_free_o(double_free_o)
  );

  // Check the push buffer pointers against its count
  if (!RowsProven) begin : gen_push
    `EVB_PROVE(PushCountInRange, push_count_q <= PushCountW'(PushDepth))
    `EVB_PROVE(PushPointersMatchCount, push_wr_q == PushPtrW'(push_rd_q + push_count_q))
  end

  // Mark the rows in the push buffer and the check stage
  logic [CellsPerBank-1:0] pushed_rows;
  logic [CellsPerBank-1:0] checked_rows;
  logic pushed_distinct;

  always_comb begin
    pushed_rows     = '0;
    pushed_distinct = 1'b1;
    for (int unsigned k = 0; k < PushDepth; k++) begin
      if (PushCountW'(k) < push_count_q) begin
        pushed_distinct = pushed_distinct && !pushed_rows[push_q[PushPtrW'(push_rd_q + k)]];
        pushed_rows[push_q[PushPtrW'(push_rd_q + k)]] = 1'b1;
      end
    end
    checked_rows = '0;
    if (check_valid_q) begin
      pushed_distinct = pushed_distinct && !pushed_rows[check_row_q];
      checked_rows[check_row_q] = 1'b1;
    end
  end

  // Check the user view with legal frees
  if (LegalFrees) begin : gen_user
    logic [CellsPerBank-1:0] set_rows;

    always_comb begin
      set_rows = '0;
      if (set_valid_q) begin
        set_rows[set_row_q] = 1'b1;
      end
    end

    `EVB_PROVE(HeldRowsAllocated, (owned_q & ~(allocated_q | set_rows)) == '0)
    `EVB_PROVE(FreedRowsNotHeld, ((pushed_rows | checked_rows) & owned_q) == '0)
    `EVB_PROVE(FreedRowsAllocated, (pushed_rows & ~(allocated_q | set_rows)) == '0)
    `EVB_PROVE(CheckedRowsNotAllocated, (checked_rows & (allocated_q | set_rows)) == '0)
    `EVB_PROVE(FreedRowsDistinct, pushed_distinct)
    `EVB_PROVE(NeverHandOutHeldRow, !(avail_o && owned_q[row_o]))
    `EVB_PROVE(LegalFreeNeverDouble, !double_free_o)

    // Legal frees in flight never outnumber the rows of the bank. This
    // bounds the push buffer only where a bank has no more rows than it has
    // places, as in the formal build.
    `EVB_PROVE(PushBufferRoom, (push_count_q + push_in_count) <= PushCountW'(PushDepth))
  end

  `EVB_PROVE_COVER(LazyRowTaken, take_i && (lazy_next_q == RowsPerBank) && (list_count_q != '0))
  `EVB_PROVE_COVER(DoubleFreeSeen, double_free_o)

endmodule
