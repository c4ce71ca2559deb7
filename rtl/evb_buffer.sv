// Cell buffer

`include "evb_assert.svh"

module evb_buffer
  import evb_pkg::*;
(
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

    // Cell reads from the egresses, two lanes each in issue order
    input  logic         [NumDests-1:0][NumReadSlots-1:0] rd_valid_i,
    input  cell_read_t   [NumDests-1:0][NumReadSlots-1:0] rd_i,
    output logic         [NumDests-1:0][NumReadSlots-1:0] rd_ready_o,
    output logic         [NumDests-1:0][NumReadSlots-1:0] rd_link_valid_o,
    output cell_link_t   [NumDests-1:0][NumReadSlots-1:0] rd_link_o,
    output logic         [NumDests-1:0][NumReadSlots-1:0] rd_return_valid_o,
    output cell_return_t [NumDests-1:0][NumReadSlots-1:0] rd_return_o,

    // Cell reads of the spy, one at a time at the lowest priority
    input  logic         spy_rd_valid_i,
    input  cell_read_t   spy_rd_i,
    output logic         spy_rd_ready_o,
    output logic         spy_link_valid_o,
    output cell_link_t   spy_link_o,
    output logic         spy_return_valid_o,
    output cell_return_t spy_return_o,

    // Link reads alongside
    output logic       [NumReadSlots-1:0] link_rd_valid_o,
    output cell_addr_t [NumReadSlots-1:0] link_rd_cell_o,
    input  link_read_t [NumReadSlots-1:0] link_rd_i,
    input  bank_mask_t                    link_block_i,

    // Frees of read cells
    output logic       [NumReadSlots-1:0] free_valid_o,
    output cell_free_t [NumReadSlots-1:0] free_o,

    // Status
    output ecc_stat_t ecc_stat_o
);

  localparam int unsigned DataWordW = 64;
  localparam int unsigned CodeWordW = 72;
  localparam int unsigned CodeWords = CellDataW / DataWordW;
  localparam int unsigned CellCodeW = CodeWords * CodeWordW;
  localparam int unsigned DestIndexW = $clog2(NumDests);
  localparam int unsigned CheckW = CodeWordW - DataWordW;

  // Cycles from a grant to its return: issue, the three cycles of the RAM,
  // and the read data and return registers. The link leaves from the read
  // data register, a cycle ahead.
  localparam int unsigned ReturnLatency = 6;
  localparam int unsigned LinkLatency = ReturnLatency - 1;

  typedef logic [CellCodeW-1:0] cell_code_t;
  typedef logic [DestIndexW-1:0] dest_index_t;

  // Read as it moves down the pipeline
  typedef struct packed {
    logic        valid;
    logic        spy;
    dest_index_t dest;
    cell_addr_t  addr;
    logic        chain_end;
    logic        keep;
    class_t      cls;
  } read_stage_t;

  // Write side
  logic guard;
  bank_mask_t reserve_banks;
  bank_mask_t request_banks;
  bank_mask_t read_banks;
  logic [NumWriteSlots-1:0] write_valid;
  bank_mask_t [NumWriteSlots-1:0] write_bank;
  row_t [NumWriteSlots-1:0] write_row;
  logic [NumWriteSlots-1:0][CellCodeW-1:0] write_code;

  // Read side
  logic running_q;
  bank_mask_t read_blocked;
  bank_mask_t grant_banks;
  logic [NumReadSlots-1:0] grant_valid;
  logic [NumReadSlots-1:0] grant_spy;
  dest_index_t [NumReadSlots-1:0] grant_dest;
  cell_read_t [NumReadSlots-1:0] grant_read;
  read_stage_t [NumReadSlots-1:0] issue_q;
  read_stage_t [NumReadSlots-1:0] access_q;
  read_stage_t [NumReadSlots-1:0] wait_q;
  read_stage_t [NumReadSlots-1:0] arrive_q;
  logic [NumBanks-1:0][NumReadSlots-1:0] issue_hit;

  // Banks
  logic [NumBanks-1:0] bank_req;
  logic [NumBanks-1:0] bank_we;
  row_t [NumBanks-1:0] bank_addr;
  cell_code_t [NumBanks-1:0] bank_wdata;
  cell_code_t [NumBanks-1:0] bank_rdata;

  // Read data, then decoded
  logic [NumReadSlots-1:0] code_valid_q;
  logic [NumReadSlots-1:0] code_spy_q;
  dest_index_t [NumReadSlots-1:0] code_dest_q;
  logic [NumReadSlots-1:0] code_chain_end_q;
  cell_code_t [NumReadSlots-1:0] code_q;
  link_read_t [NumReadSlots-1:0] code_link_q;
  cell_data_t [NumReadSlots-1:0] decoded;
  logic [NumReadSlots-1:0][CodeWords-1:0] word_single;
  logic [NumReadSlots-1:0][CodeWords-1:0] word_double;
  logic [NumReadSlots-1:0] return_valid_q;
  logic [NumReadSlots-1:0] return_spy_q;
  dest_index_t [NumReadSlots-1:0] return_dest_q;
  cell_return_t [NumReadSlots-1:0] return_q;
  cell_data_t [NumReadSlots-1:0] return_data_q;
  logic [NumReadSlots-1:0] data_error_q;
  logic [NumReadSlots-1:0] link_error_q;
  logic [NumDests-1:0][NumReadSlots-1:0] return_hit;
  cell_link_t [NumReadSlots-1:0] code_link;
  logic [NumDests-1:0][NumReadSlots-1:0] link_hit;
  ecc_stat_t ecc_stat_q;

  // List the banks the egresses and the spy ask for, and those of them the
  // reads may be granted. The writes chosen in this cycle share the bank
  // cycle of these reads, so they keep out of every bank a read may take, in
  // either lane.
  always_comb begin
    request_banks = '0;
    read_banks    = '0;
    if (spy_rd_valid_i) begin
      request_banks[spy_rd_i.addr.bank] = 1'b1;
      if (!read_blocked[spy_rd_i.addr.bank]) begin
        read_banks[spy_rd_i.addr.bank] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned l = 0; l < NumReadSlots; l++) begin
        if (rd_valid_i[e][l]) begin
          request_banks[rd_i[e][l].addr.bank] = 1'b1;
          if (!read_blocked[rd_i[e][l].addr.bank]) begin
            read_banks[rd_i[e][l].addr.bank] = 1'b1;
          end
        end
      end
    end
  end

  // Stage the writes and choose their banks
  evb_write_steer u_steer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_data_i        (wr_data_i),
      .wr_ready_o       (wr_ready_o),
      .wr_addr_valid_o  (wr_addr_valid_o),
      .wr_addr_o        (wr_addr_o),
      .alloc_avail_i    (alloc_avail_i),
      .alloc_row_i      (alloc_row_i),
      .alloc_bank_free_i(alloc_bank_free_i),
      .alloc_take_o     (alloc_take_o),
      .read_banks_i     (read_banks),
      .request_banks_i  (request_banks),
      .guard_o          (guard),
      .reserve_banks_o  (reserve_banks),
      .slot_valid_o     (write_valid),
      .slot_bank_o      (write_bank),
      .slot_row_o       (write_row),
      .slot_code_o      (write_code)
  );

  // Take no read while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Grant the reads, leaving the banks reserved for guarded writes
  assign read_blocked = link_block_i | reserve_banks | {NumBanks{!running_q}};

  evb_read_arb u_read_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (rd_valid_i),
      .rd_i        (rd_i),
      .rd_ready_o  (rd_ready_o),
      .spy_valid_i (spy_rd_valid_i),
      .spy_read_i  (spy_rd_i),
      .spy_ready_o (spy_rd_ready_o),
      .blocked_i   (read_blocked),
      .slot_valid_o(grant_valid),
      .slot_spy_o  (grant_spy),
      .slot_dest_o (grant_dest),
      .slot_read_o (grant_read),
      .read_banks_o(grant_banks)
  );

  // Read the links from the issue stage, so that the link store reaches its
  // bank in the same cycle as the data read. The grant honours link_block_i
  // one cycle ahead of the link read, which the link store allows for.
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      link_rd_valid_o[s] = issue_q[s].valid;
      link_rd_cell_o[s]  = issue_q[s].addr;
    end
  end

  // Carry the reads to the banks and on to the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q  <= '0;
      access_q <= '0;
      wait_q   <= '0;
      arrive_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        issue_q[s] <= '{
            valid: grant_valid[s],
            spy: grant_spy[s],
            dest: grant_dest[s],
            addr: grant_read[s].addr,
            chain_end: grant_read[s].chain_end,
            keep: grant_read[s].keep,
            cls: grant_read[s].cls
        };
      end
      access_q <= issue_q;
      wait_q   <= access_q;
      arrive_q <= wait_q;
    end
  end

  // Drive each bank from the read granted or the write chosen in the last
  // cycle. The RAM registers the request, so the macros see flops alone and
  // act in the access stage.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        issue_hit[b][s] = issue_q[s].valid && (issue_q[s].addr.bank == bank_t'(b));
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_req[b]   = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = write_bank[1][b] ? write_code[1] : write_code[0];
      for (int unsigned k = 0; k < NumWriteSlots; k++) begin
        if (write_valid[k] && write_bank[k][b]) begin
          bank_req[b]  = 1'b1;
          bank_we[b]   = 1'b1;
          bank_addr[b] = write_row[k];
        end
      end
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        if (issue_hit[b][s]) begin
          bank_req[b]  = 1'b1;
          bank_we[b]   = 1'b0;
          bank_addr[b] = issue_q[s].addr.row;
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    evb_ram_1rw #(
        .Depth(CellsPerBank),
        .Width(CellCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Free each cell the cycle after its read is performed. A kept cell stays
  // allocated for the other read of its event, and the spy never frees.
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      free_valid_o[s] = wait_q[s].valid && !wait_q[s].keep && !wait_q[s].spy;
      free_o[s]       = '{addr: wait_q[s].addr, held: 1'b0, cls: wait_q[s].cls};
    end
  end

  // Take the read data with its link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q     <= '0;
      code_spy_q       <= '0;
      code_dest_q      <= '0;
      code_chain_end_q <= '0;
      code_link_q      <= '0;
    end else begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        code_valid_q[s]     <= arrive_q[s].valid;
        code_spy_q[s]       <= arrive_q[s].spy;
        code_dest_q[s]      <= arrive_q[s].dest;
        code_chain_end_q[s] <= arrive_q[s].chain_end;
        code_link_q[s]      <= link_rd_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      code_q[s] <= bank_rdata[arrive_q[s].addr.bank];
    end
  end

  // Correct the data words
  for (genvar s = 0; s < NumReadSlots; s++) begin : gen_slot
    for (genvar w = 0; w < CodeWords; w++) begin : gen_word
      logic [CheckW-1:0] syndrome;
      logic unused_syndrome;

      evb_secded_dec #(
          .DataWidth(DataWordW)
      ) u_dec (
          .code_i        (code_q[s][w*CodeWordW+:CodeWordW]),
          .data_o        (decoded[s][w*DataWordW+:DataWordW]),
          .single_error_o(word_single[s][w]),
          .double_error_o(word_double[s][w]),
          .syndrome_o    (syndrome)
      );

      assign unused_syndrome = ^syndrome;
    end
  end

  // Register each corrected cell in its slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
      return_spy_q   <= '0;
      return_dest_q  <= '0;
      data_error_q   <= '0;
      link_error_q   <= '0;
      ecc_stat_q     <= '0;
    end else begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        return_valid_q[s] <= code_valid_q[s];
        if (code_valid_q[s]) begin
          return_spy_q[s]  <= code_spy_q[s];
          return_dest_q[s] <= code_dest_q[s];
          data_error_q[s]  <= (word_double[s] != '0);
          link_error_q[s]  <= code_link[s].link_error;
        end
        ecc_stat_q.corrected[s] <= code_valid_q[s] && (word_single[s] != '0);
        ecc_stat_q.uncorrectable[s] <= code_valid_q[s] && (word_double[s] != '0);

        // Count the link word too, except at a chain end, whose link was never written
        ecc_stat_q.corrected[NumReadSlots+s] <= code_valid_q[s] && !code_chain_end_q[s] &&
            code_link_q[s].corrected;
        ecc_stat_q.uncorrectable[NumReadSlots+s] <= code_valid_q[s] && !code_chain_end_q[s] &&
            code_link_q[s].uncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      if (code_valid_q[s]) begin
        return_data_q[s] <= decoded[s];
      end
    end
  end

  // Hand each egress its links and returns in lane order. Two reads of one
  // egress were granted in slot order, so slot 0 holds the older of two.
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      code_link[s] = '{
          next: code_link_q[s].next,
          link_error: !code_chain_end_q[s] && code_link_q[s].uncorrectable
      };
      return_q[s] = '{
          data: return_data_q[s],
          data_error: data_error_q[s],
          link_error: link_error_q[s]
      };
    end
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        link_hit[e][s] = code_valid_q[s] && !code_spy_q[s] && (code_dest_q[s] == dest_index_t'(e));
      end
      rd_link_valid_o[e][0] = link_hit[e] != '0;
      rd_link_valid_o[e][1] = link_hit[e] == '1;
      rd_link_o[e][0] = link_hit[e][0] ? code_link[0] : code_link[1];
      rd_link_o[e][1] = code_link[1];
    end
    for (int unsigned e = 0; e < NumDests; e++) begin
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        return_hit[e][s] = return_valid_q[s] && !return_spy_q[s] &&
            (return_dest_q[s] == dest_index_t'(e));
      end
      rd_return_valid_o[e][0] = return_hit[e] != '0;
      rd_return_valid_o[e][1] = return_hit[e] == '1;
      rd_return_o[e][0] = return_hit[e][0] ? return_q[0] : return_q[1];
      rd_return_o[e][1] = return_q[1];
    end
  end

  // Hand the spy its link and return from whichever slot carries it
  always_comb begin
    spy_link_valid_o   = 1'b0;
    spy_link_o         = code_link[NumReadSlots-1];
    spy_return_valid_o = 1'b0;
    spy_return_o       = return_q[NumReadSlots-1];
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      if (code_valid_q[s] && code_spy_q[s]) begin
        spy_link_valid_o = 1'b1;
        spy_link_o       = code_link[s];
      end
      if (return_valid_q[s] && return_spy_q[s]) begin
        spy_return_valid_o = 1'b1;
        spy_return_o       = return_q[s];
      end
    end
  end

  // Count the cells with a corrected or an uncorrectable word per read slot
  assign ecc_stat_o = ecc_stat_q;

  // Check that each bank gets at most one access per cycle, and that the
  // access stage holds exactly the reads the banks were given
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
    logic [NumWriteSlots-1:0] write_hit;
    logic [ NumReadSlots-1:0] access_hit;

    always_comb begin
      for (int unsigned k = 0; k < NumWriteSlots; k++) begin
        write_hit[k] = write_valid[k] && write_bank[k][b];
      end
      for (int unsigned s = 0; s < NumReadSlots; s++) begin
        access_hit[s] = access_q[s].valid && (access_q[s].addr.bank == bank_t'(b));
      end
    end

    `EVB_ASSERT(OneAccessPerBank, $countones({issue_hit[b], write_hit}) <= 1)
    `EVB_ASSERT(AccessStageMatchesBank, (access_hit != '0) == $past(bank_req[b] && !bank_we[b]))
  end

  // Check that link reads avoid blocked banks and returns never collide
  logic both_to_one_output;

  assign both_to_one_output = (grant_valid == '1) && (grant_spy == '0) &&
      (grant_dest[0] == grant_dest[1]);

  `EVB_ASSERT(LinkReadsNotBlocked, (grant_banks & link_block_i) == '0)
  `EVB_ASSERT(ReadsLeaveReservedBanks, (grant_banks & reserve_banks) == '0)
  `EVB_ASSERT(GrantsWithinReadBanks, (grant_banks & ~read_banks) == '0)
  `EVB_ASSERT(WritesLeaveReadBanks, (alloc_take_o & read_banks) == '0)

  // Check that the spy asks only for kept reads and never frees a cell
  `EVB_ASSERT(SpyReadsKept, spy_rd_valid_i |-> spy_rd_i.keep)

  // Check that a kept read never frees its cell, three cycles after the grant
  for (genvar s = 0; s < NumReadSlots; s++) begin : gen_keep_check
    `EVB_ASSERT(KeptReadNeverFrees, grant_valid[s] && grant_read[s].keep |-> ##3 !free_valid_o[s])
    `EVB_ASSERT(ReadFreesUnlessKept,
                grant_valid[s] && !grant_spy[s] && !grant_read[s].keep |-> ##3 free_valid_o[s])
    `EVB_ASSERT(SpyReadNeverFrees, grant_valid[s] && grant_spy[s] |-> ##3 !free_valid_o[s])
  end
  `EVB_ASSERT(SharedReturnsInLaneOrder, both_to_one_output |-> rd_ready_o[grant_dest[0]] == '1)

`ifndef SYNTHESIS
  // Check that every grant returns after the fixed latency, so that each
  // egress sees its returns in issue order
  logic [NumDests-1:0][NumReadSlots-1:0] granted;
  logic [ReturnLatency-1:0][NumDests-1:0][NumReadSlots-1:0] granted_q;
  logic [ReturnLatency-1:0] spy_granted_q;

  assign granted = rd_valid_i & rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q     <= '0;
      spy_granted_q <= '0;
    end else begin
      granted_q     <= {granted_q[ReturnLatency-2:0], granted};
      spy_granted_q <= {spy_granted_q[ReturnLatency-2:0], spy_rd_valid_i && spy_rd_ready_o};
    end
  end

  `EVB_ASSERT(LinkAfterFixedLatency, rd_link_valid_o == granted_q[LinkLatency-1])
  `EVB_ASSERT(ReturnAfterFixedLatency, rd_return_valid_o == granted_q[ReturnLatency-1])
  `EVB_ASSERT(SpyLinkAfterFixedLatency, spy_link_valid_o == spy_granted_q[LinkLatency-1])
  `EVB_ASSERT(SpyReturnAfterFixedLatency, spy_return_valid_o == spy_granted_q[ReturnLatency-1])
`endif

  `EVB_COVER(GuardedWrite, guard && (alloc_take_o != '0))
  `EVB_COVER(TwoReadsTwoWrites, (grant_valid == '1) && ($countones(alloc_take_o) == 2))
  `EVB_COVER(PairToOneEgress, (return_valid_q == '1) && (return_dest_q[0] == return_dest_q[1]))
  `EVB_COVER(Corrected, ecc_stat_o.corrected != '0)
  `EVB_COVER(Uncorrectable, ecc_stat_o.uncorrectable != '0)
  `EVB_COVER(SpyReturn, spy_return_valid_o)
  `EVB_COVER(SpyBesideOutput, (grant_valid == '1) && (grant_spy != '0))
  `EVB_COVER(KeptRead, (wait_q[0].valid && wait_q[0].keep) || (wait_q[1].valid && wait_q[1].keep))

  `EVB_ASSERT_INIT(CellSplitsIntoWords, CodeWords * DataWordW == CellDataW)

endmodule
