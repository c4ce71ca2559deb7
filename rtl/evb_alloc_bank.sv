// Free list of one buffer bank

`include "evb_assert.svh"

module evb_alloc_bank
  import evb_pkg::*;
#(
    parameter int unsigned PrefetchDepth = 4,
    parameter int unsigned PushDepth = 8,
    localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth),
    localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1),
    localparam int unsigned PushPtrW = $clog2(PushDepth),
    localparam int unsigned PushCountW = $clog2(PushDepth + 1),
    localparam int unsigned AllocCountW = RowW + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Prefetched free row
    output logic avail_o,
    output row_t row_o,
    input  logic take_i,

    // Frees of this bank from the registered free slots
    input logic [NumFreeSlots-1:0] free_valid_i,
    input row_t [NumFreeSlots-1:0] free_row_i,

    // Make every row free again
    input logic reinit_i,

    // Counts and events
    output bank_count_t                   free_count_o,
    output logic        [AllocCountW-1:0] alloc_count_o,
    output logic        [ PushCountW-1:0] pending_o,
    output logic                          freed_o,
    output logic                          double_free_o,
    output logic                          idle_o
);

  localparam logic [PrefetchCountW-1:0] PrefetchFull = PrefetchCountW'(PrefetchDepth);
  localparam bank_count_t RowsPerBank = bank_count_t'(CellsPerBank);

  // Push buffer
  row_t [PushDepth-1:0] push_q;
  logic [PushPtrW-1:0] push_wr_q;
  logic [PushPtrW-1:0] push_rd_q;
  logic [PushCountW-1:0] push_count_q;
  logic [PushCountW-1:0] push_count_d;
  logic [PushCountW-1:0] push_in_count;
  logic [NumFreeSlots-1:0][PushPtrW-1:0] push_slot;
  logic push_pop;
  row_t push_head;

  // Allocation state and the pending set of the last take
  logic [CellsPerBank-1:0] allocated_q;
  logic set_valid_q;
  row_t set_row_q;
  logic head_allocated;

  // Check result
  logic check_valid_q;
  logic check_ok_q;
  row_t check_row_q;
  logic free_ok;

  // Prefetch queue
  row_t [PrefetchDepth-1:0] prefetch_q;
  logic [PrefetchPtrW-1:0] prefetch_wr_q;
  logic [PrefetchPtrW-1:0] prefetch_rd_q;
  logic [PrefetchCountW-1:0] prefetch_count_q;
  logic [PrefetchCountW:0] reserved;
  logic bypass;
  logic refill_room;
  logic refill_valid;
  row_t refill_row;
  logic [PrefetchPtrW-1:0] refill_slot;

  // Never-used rows and the free-list RAM
  bank_count_t lazy_next_q;
  logic lazy_left;
  logic lazy_push;
  row_t list_head_q;
  row_t list_tail_q;
  bank_count_t list_count_q;
  logic list_write;
  logic list_read;
  bank_count_t list_count_up;
  bank_count_t list_count_down;
  logic read_issued_q;
  logic read_arrive_q;
  row_t list_rdata;

  // Counts
  bank_count_t free_count_q;
  bank_count_t free_count_kept;
  bank_count_t free_count_taken;
  logic [AllocCountW-1:0] alloc_count_q;
  logic [AllocCountW-1:0] alloc_count_kept;
  logic [AllocCountW-1:0] alloc_count_taken;
  logic [PrefetchCountW-1:0] prefetch_count_kept;
  logic [PrefetchCountW-1:0] prefetch_count_taken;

  // Place each incoming free after the ones in lower slots
  always_comb begin
    push_in_count = '0;
    for (int unsigned slot = 0; slot < NumFreeSlots; slot++) begin
      push_slot[slot] = push_wr_q + PushPtrW'(push_in_count);
      push_in_count   = push_in_count + PushCountW'(free_valid_i[slot]);
    end
  end

  // Check one free per cycle from the head of the push buffer
  assign push_pop = (push_count_q != '0);
  assign push_head = push_q[push_rd_q];
  assign push_count_d = push_count_q + push_in_count - PushCountW'(push_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q       <= '0;
      push_wr_q    <= '0;
      push_rd_q    <= '0;
      push_count_q <= '0;
    end else if (reinit_i) begin
      push_wr_q    <= '0;
      push_rd_q    <= '0;
      push_count_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFreeSlots; slot++) begin
        if (free_valid_i[slot]) begin
          push_q[push_slot[slot]] <= free_row_i[slot];
        end
      end
      push_wr_q    <= push_wr_q + PushPtrW'(push_in_count);
      push_rd_q    <= push_rd_q + PushPtrW'(push_pop);
      push_count_q <= push_count_d;
    end
  end

  // Read the allocation bit without forwarding the pending set. A free is
  // checked at least two cycles after it arrives, so every take up to its
  // arrival has landed, and a pending set belongs to a later take.
  assign head_allocated = allocated_q[push_head];

  // Let a set win over a clear of the same row, because that take came
  // after the free, which is then a double free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else if (reinit_i) begin
      allocated_q <= '0;
    end else begin
      if (push_pop) begin
        allocated_q[push_head] <= 1'b0;
      end
      if (set_valid_q) begin
        allocated_q[set_row_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q   <= 1'b0;
      set_row_q     <= '0;
      check_valid_q <= 1'b0;
      check_ok_q    <= 1'b0;
      check_row_q   <= '0;
    end else if (reinit_i) begin
      set_valid_q   <= 1'b0;
      check_valid_q <= 1'b0;
      check_ok_q    <= 1'b0;
    end else begin
      set_valid_q   <= take_i;
      set_row_q     <= row_o;
      check_valid_q <= push_pop;
      check_ok_q    <= head_allocated;
      check_row_q   <= push_head;
    end
  end

  assign free_ok = check_valid_q && check_ok_q;

  // Send a good free to the prefetch queue if it has room, else to the RAM
  assign reserved = {1'b0, prefetch_count_q} + (PrefetchCountW + 1)'(read_issued_q) +
      (PrefetchCountW + 1)'(read_arrive_q);
  assign bypass = free_ok && (reserved < (PrefetchCountW + 1)'(PrefetchDepth));
  assign list_write = free_ok && !bypass;
  assign refill_room = bypass ? (reserved < (PrefetchCountW + 1)'(PrefetchDepth - 1)) :
      (reserved < (PrefetchCountW + 1)'(PrefetchDepth));

  // Refill from never-used rows first, then from the RAM
  assign lazy_left = (lazy_next_q != RowsPerBank);
  assign lazy_push = lazy_left && refill_room;
  assign list_read = !lazy_left && (list_count_q != '0) && refill_room && !list_write;
  assign refill_valid = lazy_push || read_arrive_q;
  assign refill_row = read_arrive_q ? list_rdata : lazy_next_q[RowW-1:0];
  assign refill_slot = prefetch_wr_q + PrefetchPtrW'(bypass);

  assign prefetch_count_kept = prefetch_count_q + PrefetchCountW'(bypass) +
      PrefetchCountW'(refill_valid);
  assign prefetch_count_taken = prefetch_count_kept - 1'b1;

  // Prefetch queue, which starts full of the first rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < PrefetchDepth; i++) begin
        prefetch_q[i] <= row_t'(i);
      end
      prefetch_wr_q    <= '0;
      prefetch_rd_q    <= '0;
      prefetch_count_q <= PrefetchFull;
    end else if (reinit_i) begin
      for (int unsigned i = 0; i < PrefetchDepth; i++) begin
        prefetch_q[i] <= row_t'(i);
      end
      prefetch_wr_q    <= '0;
      prefetch_rd_q    <= '0;
      prefetch_count_q <= PrefetchFull;
    end else begin
      if (bypass) begin
        prefetch_q[prefetch_wr_q] <= check_row_q;
      end
      if (refill_valid) begin
        prefetch_q[refill_slot] <= refill_row;
      end
      prefetch_wr_q <= prefetch_wr_q + PrefetchPtrW'(bypass) + PrefetchPtrW'(refill_valid);
      prefetch_rd_q <= prefetch_rd_q + PrefetchPtrW'(take_i);
      prefetch_count_q <= take_i ? prefetch_count_taken : prefetch_count_kept;
    end
  end

  // Hide the prefetched row in the reinit cycle so nothing is taken then
  assign avail_o = (prefetch_count_q != '0) && !reinit_i;
  assign row_o = prefetch_q[prefetch_rd_q];

  // Form the list count for a write and for a read, so the late decision
  // only selects. A write and a read never share a cycle.
  assign list_count_up = list_count_q + 1'b1;
  assign list_count_down = list_count_q - 1'b1;

  // Lazy counter and free-list pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lazy_next_q   <= bank_count_t'(PrefetchDepth);
      list_head_q   <= '0;
      list_tail_q   <= '0;
      list_count_q  <= '0;
      read_issued_q <= 1'b0;
      read_arrive_q <= 1'b0;
    end else if (reinit_i) begin
      lazy_next_q   <= bank_count_t'(PrefetchDepth);
      list_head_q   <= '0;
      list_tail_q   <= '0;
      list_count_q  <= '0;
      read_issued_q <= 1'b0;
      read_arrive_q <= 1'b0;
    end else begin
      lazy_next_q <= lazy_next_q + bank_count_t'(lazy_push);
      if (list_write) begin
        list_tail_q  <= list_tail_q + 1'b1;
        list_count_q <= list_count_up;
      end else if (list_read) begin
        list_head_q  <= list_head_q + 1'b1;
        list_count_q <= list_count_down;
      end
      read_issued_q <= list_read;
      read_arrive_q <= read_issued_q;
    end
  end

  evb_ram_1rw #(
      .Depth         (CellsPerBank),
      .Width         (RowW),
      .RegisterOutput(1'b0)
  ) u_list_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (list_write || list_read),
      .we_i   (list_write),
      .addr_i (list_write ? list_tail_q : list_head_q),
      .wdata_i(check_row_q),
      .rdata_o(list_rdata)
  );

  // Form both outcomes of each count so that the late take only selects
  assign free_count_kept = free_count_q + bank_count_t'(free_ok);
  assign free_count_taken = free_count_q - bank_count_t'(!free_ok);
  assign alloc_count_kept = alloc_count_q - AllocCountW'(push_in_count) +
      AllocCountW'(check_valid_q && !check_ok_q);
  assign alloc_count_taken = alloc_count_kept + 1'b1;

  // Free and allocated counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q  <= RowsPerBank;
      alloc_count_q <= '0;
    end else if (reinit_i) begin
      free_count_q  <= RowsPerBank;
      alloc_count_q <= '0;
    end else begin
      free_count_q  <= take_i ? free_count_taken : free_count_kept;
      alloc_count_q <= take_i ? alloc_count_taken : alloc_count_kept;
    end
  end

  assign free_count_o  = free_count_q;
  assign alloc_count_o = alloc_count_q;
  assign pending_o     = push_count_q + PushCountW'(check_valid_q);
  assign freed_o       = free_ok;
  assign double_free_o = check_valid_q && !check_ok_q;
  assign idle_o        = (push_count_q == '0) && !check_valid_q;

  // Check the handshakes and queue levels
  `EVB_ASSERT(TakeOnlyWhenAvailable, take_i |-> avail_o)
  `EVB_ASSERT(PushBufferNoOverflow, (push_count_q + push_in_count) <= PushCountW'(PushDepth))
  `EVB_ASSERT(PrefetchNoOverflow, reserved <= (PrefetchCountW + 1)'(PrefetchDepth))
  `EVB_ASSERT(LazyAndReadNeverTogether, !(lazy_push && read_arrive_q))
  `EVB_ASSERT(RamSinglePort, !(list_write && list_read))
  `EVB_ASSERT(ListWithinBank, list_count_q <= RowsPerBank)
  `EVB_ASSERT(ListNotFullOnWrite, list_write |-> (list_count_q < RowsPerBank))
  `EVB_ASSERT(NoReinitWithTraffic, reinit_i |-> !take_i && (free_valid_i == '0) && idle_o)

  // Check that the free count matches where the free rows are
  `EVB_ASSERT(
      FreeCountMatchesRows,
      free_count_q == (RowsPerBank - lazy_next_q) + list_count_q + bank_count_t'(prefetch_count_q) + bank_count_t'(read_issued_q) + bank_count_t'(read_arrive_q))

  // Check that every row is free, allocated or pending
  `EVB_ASSERT(
      RowsAccountedFor,
      (AllocCountW'(free_count_q) + alloc_count_q + AllocCountW'(pending_o)) == AllocCountW'(CellsPerBank))

  `EVB_COVER(BypassTaken, bypass)
  `EVB_COVER(ListWritten, list_write)
  `EVB_COVER(ListRead, list_read)
  `EVB_COVER(DoubleFree, double_free_o)
  `EVB_COVER(TwoFreesOneCycle, push_in_count >= PushCountW'(2))

  `EVB_ASSERT_INIT(PrefetchFitsBank, PrefetchDepth <= CellsPerBank)
  `EVB_ASSERT_INIT(PrefetchPowerOfTwo, (1 << PrefetchPtrW) == PrefetchDepth)
  `EVB_ASSERT_INIT(PushPowerOfTwo, (1 << PushPtrW) == PushDepth)

endmodule
