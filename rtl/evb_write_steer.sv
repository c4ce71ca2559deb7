// Cell write staging and bank choice

`include "evb_assert.svh"

module evb_write_steer
  import evb_pkg::*;
#(
    parameter  int unsigned StageDepth = 4,
    parameter  int unsigned HighWater  = 2,
    parameter  int unsigned WaitLimit  = 4,
    localparam int unsigned CodeWordW  = 72,
    localparam int unsigned DataWordW  = 64,
    localparam int unsigned CellCodeW  = CellDataW / DataWordW * CodeWordW
) (
    input logic clk_i,
    input logic rst_ni,

    // Cell writes from the ports
    input  port_mask_t                wr_valid_i,
    input  cell_data_t [NumPorts-1:0] wr_data_i,
    output port_mask_t                wr_ready_o,
    output port_mask_t                wr_addr_valid_o,
    output cell_addr_t [NumPorts-1:0] wr_addr_o,

    // Allocation
    input  bank_mask_t                 alloc_avail_i,
    input  row_t        [NumBanks-1:0] alloc_row_i,
    input  bank_count_t [NumBanks-1:0] alloc_bank_free_i,
    output bank_mask_t                 alloc_take_o,

    // Bank sharing with the reads of the same cycle
    input  bank_mask_t read_banks_i,
    input  bank_mask_t request_banks_i,
    output logic       guard_o,
    output bank_mask_t reserve_banks_o,

    // Writes for the banks, one cycle after the choice and one cycle ahead of
    // the bank access
    output logic       [NumWriteSlots-1:0]                slot_valid_o,
    output bank_mask_t [NumWriteSlots-1:0]                slot_bank_o,
    output row_t       [NumWriteSlots-1:0]                slot_row_o,
    output logic       [NumWriteSlots-1:0][CellCodeW-1:0] slot_code_o
);

  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);
  localparam int unsigned DoubleW = 2 * NumPorts;
  localparam int unsigned CodeWords = CellDataW / DataWordW;
  localparam logic [StageCountW-1:0] AcceptLimit = StageCountW'(StageDepth - NumWriteSlots);
  localparam logic [WaitW-1:0] WaitMax = WaitW'(WaitLimit);

  typedef logic [CellCodeW-1:0] cell_code_t;

  // Port selection
  logic [PortW-1:0] pointer_q;
  logic [PortW-1:0] pointer_d;
  port_mask_t at_or_after;
  port_mask_t request;
  logic [DoubleW-1:0] double_request;
  logic [DoubleW-1:0] one_before;
  logic [DoubleW-1:0] two_before;
  logic [DoubleW-1:0] double_first;
  logic [DoubleW-1:0] double_second;
  port_mask_t next_first_grant;
  port_mask_t next_second_grant;
  port_t next_first_port;
  port_t next_second_port;
  port_mask_t first_grant;
  port_mask_t second_grant;
  port_t first_port;
  port_t second_port;
  logic first_valid;
  logic second_valid;
  cell_data_t first_data;
  cell_data_t second_data;
  logic [CodeWords-1:0][CodeWordW-1:0] first_code;
  logic [CodeWords-1:0][CodeWordW-1:0] second_code;

  // Staging queue
  port_t [StageDepth-1:0] stage_port_q;
  cell_code_t [StageDepth-1:0] stage_code_q;
  logic [StageDepth-1:0][WaitW-1:0] wait_q;
  logic [StagePtrW-1:0] head_q;
  logic [StagePtrW-1:0] tail_q;
  logic [StageCountW-1:0] count_q;
  logic [StageCountW-1:0] count_d;
  logic [StageCountW-1:0] staged;
  logic accept;
  logic [StagePtrW-1:0] next_ptr;
  port_t head_port;
  port_t next_port;
  logic head_valid;
  logic next_valid;
  logic [StageCountW-1:0] pushes;
  logic [StageCountW-1:0] pops;
  logic guard;

  // Bank choice
  logic [NumBanks-1:0][NumBanks-1:0] prefer_q;
  bank_mask_t reserve_first_q;
  bank_mask_t reserve_second_q;
  bank_mask_t eligible;
  logic eligible_one;
  logic eligible_two;
  bank_mask_t first_bank;
  bank_mask_t second_bank;
  logic write_first;
  logic write_second;
  row_t first_row;
  row_t second_row;

  // Registered writes and addresses
  logic [NumWriteSlots-1:0] slot_valid_q;
  bank_mask_t [NumWriteSlots-1:0] slot_bank_q;
  row_t [NumWriteSlots-1:0] slot_row_q;
  logic [NumWriteSlots-1:0][CellCodeW-1:0] slot_code_q;
  port_mask_t addr_valid_q;
  cell_addr_t [NumPorts-1:0] addr_q;

  // Choose the preferred and next preferred eligible banks, demoted banks last.
  // A bank is first when no eligible bank ranks ahead of it and second when
  // exactly one does. The ranks ahead are tested in parallel, so the choice
  // stays a few gates deep.
  function automatic bank_mask_t pick_bank(bank_mask_t eligible_banks,
                                           logic [NumBanks-1:0][NumBanks-1:0] prefer,
                                           bank_mask_t demote, logic second);
    bank_mask_t chosen;
    bank_mask_t ahead;
    logic       one_ahead;
    logic       two_ahead;
    chosen = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned c = 0; c < NumBanks; c++) begin
        ahead[c] = eligible_banks[c] &&
            ((demote[b] && !demote[c]) || ((demote[b] == demote[c]) && prefer[c][b]));
      end
      one_ahead = ahead != '0;
      two_ahead = 1'b0;
      for (int unsigned c = 0; c < NumBanks; c++) begin
        for (int unsigned d = c + 1; d < NumBanks; d++) begin
          two_ahead = two_ahead || (ahead[c] && ahead[d]);
        end
      end
      chosen[b] = eligible_banks[b] && (second ? (one_ahead && !two_ahead) : !one_ahead);
    end
    return chosen;
  endfunction

  // Encode a one-hot bank mask
  function automatic bank_t bank_index(bank_mask_t onehot);
    bank_t index;
    index = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      index = index | (bank_t'(b) & {BankW{onehot[b]}});
    end
    return index;
  endfunction

  // Choose the ports for the next cycle from those that wait now. A port
  // that is not taken holds its cell, so the grants can be registered and
  // the data mux of the next cycle settles early.
  assign pointer_d = second_valid ? second_port + 1'b1 : first_valid ? first_port + 1'b1 :
      pointer_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      at_or_after[p] = (PortW'(p) >= pointer_d);
    end
  end

  // Take new cells while the queue keeps at most AcceptLimit after this
  // cycle. The count before the writes is formed from registers, so the late
  // write decisions only select.
  assign staged = count_q + pushes;
  assign accept = (staged <= AcceptLimit) ||
      ((staged == AcceptLimit + 1'b1) && write_first) ||
      ((staged == AcceptLimit + 2'd2) && write_second);

  assign request = wr_valid_i & ~wr_ready_o & {NumPorts{accept}};
  assign double_request = {request & ~at_or_after, request & at_or_after};

  // Count the requests ahead of each position, up to two, in log steps
  always_comb begin
    logic [DoubleW-1:0] one;
    logic [DoubleW-1:0] two;
    one = double_request << 1;
    two = '0;
    for (int unsigned shift = 1; shift < DoubleW; shift = shift * 2) begin
      two = two | (two << shift) | (one & (one << shift));
      one = one | (one << shift);
    end
    one_before = one;
    two_before = two;
  end

  assign double_first  = double_request & ~one_before;
  assign double_second = double_request & one_before & ~two_before;

  always_comb begin
    next_first_grant  = double_first[NumPorts-1:0] | double_first[DoubleW-1:NumPorts];
    next_second_grant = double_second[NumPorts-1:0] | double_second[DoubleW-1:NumPorts];
    next_first_port   = '0;
    next_second_port  = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      next_first_port  = next_first_port | (port_t'(p) & {PortW{next_first_grant[p]}});
      next_second_port = next_second_port | (port_t'(p) & {PortW{next_second_grant[p]}});
    end
  end

  // Hold the grants low in reset so that no cell is taken then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_grant  <= '0;
      second_grant <= '0;
      first_port   <= '0;
      second_port  <= '0;
      pointer_q    <= '0;
    end else begin
      first_grant  <= next_first_grant;
      second_grant <= next_second_grant;
      first_port   <= next_first_port;
      second_port  <= next_second_port;
      pointer_q    <= pointer_d;
    end
  end

  assign first_valid  = (first_grant != '0);
  assign second_valid = (second_grant != '0);
  assign wr_ready_o   = first_grant | second_grant;

  // Select the data of the two granted ports
  always_comb begin
    first_data  = '0;
    second_data = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      first_data  = first_data | (wr_data_i[p] & {CellDataW{first_grant[p]}});
      second_data = second_data | (wr_data_i[p] & {CellDataW{second_grant[p]}});
    end
  end

  // Encode the cells as they enter the staging queue
  for (genvar w = 0; w < CodeWords; w++) begin : gen_encode
    evb_secded_enc #(
        .DataWidth(DataWordW)
    ) u_first_enc (
        .data_i(first_data[w*DataWordW+:DataWordW]),
        .code_o(first_code[w])
    );

    evb_secded_enc #(
        .DataWidth(DataWordW)
    ) u_second_enc (
        .data_i(second_data[w*DataWordW+:DataWordW]),
        .code_o(second_code[w])
    );
  end

  // Look at the two oldest staged cells
  assign next_ptr = head_q + 1'b1;
  assign head_port = stage_port_q[head_q];
  assign next_port = stage_port_q[next_ptr];
  assign head_valid = (count_q != '0);

  // Two cells of one port are never written together, so that each port
  // gets at most one address per cycle
  assign next_valid = (count_q >= StageCountW'(2)) && (next_port != head_port);

  // Let the writes have banks first when the oldest cell has waited too
  // long or the queue is above its high-water mark
  assign guard = (count_q > StageCountW'(HighWater)) || (head_valid && (wait_q[head_q] == WaitMax));
  assign guard_o = guard;

  // Reserve banks for the writes, so that the reads granted in the same cycle
  // leave them free. Banks the egresses asked for come last, so the guard
  // costs reads only when the writes have no other room. The candidates are
  // ranked a cycle ahead and registered, because the read grant and the
  // write choice both follow the reservation in this cycle.
  assign reserve_banks_o = !guard ? '0 : reserve_first_q |
      ((count_q >= StageCountW'(2)) ? reserve_second_q : '0);

  // Choose the banks from those no read of this cycle may take
  assign eligible = alloc_avail_i & ~read_banks_i;
  assign first_bank = pick_bank(eligible, prefer_q, request_banks_i, 1'b0);
  assign second_bank = pick_bank(eligible, prefer_q, request_banks_i, 1'b1);
  // Write as many cells as there are eligible banks, which the bank choice
  // needs not be waited for to tell
  always_comb begin
    eligible_one = 1'b0;
    eligible_two = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      eligible_two = eligible_two || (eligible_one && eligible[b]);
      eligible_one = eligible_one || eligible[b];
    end
  end

  assign write_first  = head_valid && eligible_one;
  assign write_second = write_first && next_valid && eligible_two;
  assign alloc_take_o = (write_first ? first_bank : '0) | (write_second ? second_bank : '0);

  always_comb begin
    first_row  = '0;
    second_row = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      first_row  = first_row | (alloc_row_i[b] & {RowW{first_bank[b]}});
      second_row = second_row | (alloc_row_i[b] & {RowW{second_bank[b]}});
    end
  end

  // Update the staging queue
  assign pushes  = StageCountW'(first_valid) + StageCountW'(second_valid);
  assign pops    = StageCountW'(write_first) + StageCountW'(write_second);
  assign count_d = count_q + pushes - pops;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_port_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      if (first_valid) begin
        stage_port_q[tail_q] <= first_port;
      end
      if (second_valid) begin
        stage_port_q[tail_q+1'b1] <= second_port;
      end
      head_q  <= head_q + StagePtrW'(pops);
      tail_q  <= tail_q + StagePtrW'(pushes);
      count_q <= count_d;
    end
  end

  // Keep the cell data without reset, since only staged entries are read
  always_ff @(posedge clk_i) begin
    if (first_valid) begin
      stage_code_q[tail_q] <= first_code;
    end
    if (second_valid) begin
      stage_code_q[tail_q+1'b1] <= second_code;
    end
  end

  // Age the staged cells; a cell staged in cycle t is first offered in t+1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < StageDepth; i++) begin
        if (wait_q[i] != WaitMax) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
      if (first_valid) begin
        wait_q[tail_q] <= '0;
      end
      if (second_valid) begin
        wait_q[tail_q+1'b1] <= '0;
      end
    end
  end

  // Rank the banks by free cells, ties to the lower index, and rank the
  // reservation candidates for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_first_q  <= '0;
      reserve_second_q <= '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned c = 0; c < NumBanks; c++) begin
          prefer_q[b][c] <= (b < c);
        end
      end
    end else begin
      reserve_first_q  <= pick_bank(alloc_avail_i, prefer_q, request_banks_i, 1'b0);
      reserve_second_q <= pick_bank(alloc_avail_i, prefer_q, request_banks_i, 1'b1);
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned c = 0; c < NumBanks; c++) begin
          prefer_q[b][c] <= (b != c) && ((alloc_bank_free_i[b] > alloc_bank_free_i[c]) ||
                                         ((alloc_bank_free_i[b] == alloc_bank_free_i[c]) &&
                                          (b < c)));
        end
      end
    end
  end

  // Register the writes and return the addresses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_bank_q  <= '0;
      slot_row_q   <= '0;
      addr_valid_q <= '0;
      addr_q       <= '0;
    end else begin
      slot_valid_q   <= {write_second, write_first};
      slot_bank_q[0] <= first_bank;
      slot_bank_q[1] <= second_bank;
      slot_row_q[0]  <= first_row;
      slot_row_q[1]  <= second_row;
      addr_valid_q   <= '0;
      if (write_first) begin
        addr_valid_q[head_port] <= 1'b1;
        addr_q[head_port] <= '{row: first_row, bank: bank_index(first_bank)};
      end
      if (write_second) begin
        addr_valid_q[next_port] <= 1'b1;
        addr_q[next_port] <= '{row: second_row, bank: bank_index(second_bank)};
      end
    end
  end

  // Capture the code words every cycle; the valid bits say which are used
  always_ff @(posedge clk_i) begin
    slot_code_q[0] <= stage_code_q[head_q];
    slot_code_q[1] <= stage_code_q[next_ptr];
  end

  assign slot_valid_o    = slot_valid_q;
  assign slot_bank_o     = slot_bank_q;
  assign slot_row_o      = slot_row_q;
  assign slot_code_o     = slot_code_q;
  assign wr_addr_valid_o = addr_valid_q;
  assign wr_addr_o       = addr_q;

  // Check the handshakes and the staging queue
  `EVB_ASSERT(GrantOnlyRequests, (wr_ready_o & ~wr_valid_i) == '0)
  `EVB_ASSERT(GrantsDistinct, (first_grant & second_grant) == '0)
  `EVB_ASSERT(SecondGrantWithFirst, second_valid |-> first_valid)
  `EVB_ASSERT(StageNoOverflow, count_q + pushes <= StageCountW'(StageDepth))
  `EVB_ASSERT(StageCountInRange, count_q <= StageCountW'(StageDepth))
  `EVB_ASSERT(TakesAvailable, (alloc_take_o & ~alloc_avail_i) == '0)
  `EVB_ASSERT(TwoBanksDiffer, write_second |-> (first_bank != second_bank))
  `EVB_ASSERT(FirstWriteHasBank, write_first |-> first_bank != '0)
  `EVB_ASSERT(SecondWriteHasBank, write_second |-> second_bank != '0)
  `EVB_ASSERT(AcceptMatchesCount, accept == (count_d <= AcceptLimit))
  `EVB_ASSERT(FirstBankOneHot, $onehot0(first_bank))
  `EVB_ASSERT(SecondBankOneHot, $onehot0(second_bank))
  `EVB_ASSERT(WritesAvoidReads, (alloc_take_o & read_banks_i) == '0)
  `EVB_ASSERT(OldestWrittenInOrder, write_second |-> write_first)
  `EVB_ASSERT(ReserveOnlyWhenGuarded, !guard |-> (reserve_banks_o == '0))

  // Check that a guarded write takes a bank in the cycle of its reservation,
  // unless the prefetched rows of the reserved banks were used up, and that
  // two reserved banks take two cells
  `EVB_ASSERT(ReservedBanksLeftToWrites, (reserve_banks_o & read_banks_i) == '0)
  `EVB_ASSERT(GuardedWriteProceeds, ((reserve_banks_o & alloc_avail_i) != '0) |-> write_first)
  `EVB_ASSERT(GuardedPairProceeds, next_valid && ($countones(reserve_banks_o & alloc_avail_i)
                                   >= 2) |-> write_second)

  // Check that each port holds its cell until it is taken
  for (genvar p = 0; p < NumPorts; p++) begin : gen_hold
    `EVB_ASSERT(CellHeldUntilTaken,
                wr_valid_i[p] && !wr_ready_o[p] |=> wr_valid_i[p] && $stable(wr_data_i[p]))
  end

  `EVB_COVER(GuardOrder, guard && (reserve_banks_o != '0))
  `EVB_COVER(TwoWrites, write_second)
  `EVB_COVER(SamePortPair, (count_q >= StageCountW'(2)) && (next_port == head_port))

  `EVB_ASSERT_INIT(StagePowerOfTwo, (1 << StagePtrW) == StageDepth)
  `EVB_ASSERT_INIT(StageHoldsTwoAccepts, StageDepth >= 2 * NumWriteSlots)
  `EVB_ASSERT_INIT(TwoWriteSlots, NumWriteSlots == 2)

endmodule
