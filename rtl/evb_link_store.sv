// Cell link memory with write queues

`include "evb_assert.svh"

module evb_link_store
  import evb_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned QueueHighWater = 4,
    parameter int unsigned QueueAgeLimit = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Link writes from the ports
    input  port_mask_t                 link_wr_valid_i,
    input  link_write_t [NumPorts-1:0] link_wr_i,
    output port_mask_t                 link_wr_ready_o,

    // Link reads of the buffer
    input  logic       [NumReadSlots-1:0] link_rd_valid_i,
    input  cell_addr_t [NumReadSlots-1:0] link_rd_cell_i,
    output link_read_t [NumReadSlots-1:0] link_rd_o,

    // Link reads of the walker
    input  logic       [NumWalkerFrees-1:0] walk_rd_valid_i,
    input  cell_addr_t [NumWalkerFrees-1:0] walk_rd_cell_i,
    input  bank_mask_t                      walk_rd_banks_i,
    output link_read_t [NumWalkerFrees-1:0] walk_rd_o,

    // Bank use and blocking
    output bank_mask_t buffer_banks_o,
    output bank_mask_t queue_clear_o,
    input  bank_mask_t walker_block_i,
    output bank_mask_t link_block_o,

    // Status
    output logic empty_o
);

  // Count the check bits of the link code, as the SECDED encoder does
  function automatic int unsigned link_check_width(int unsigned width);
    int unsigned checks;
    checks = 3;
    while ((2 ** (checks - 1)) - checks < width) begin
      checks++;
    end
    return checks;
  endfunction

  localparam int unsigned LinkCodeW = CellW + link_check_width(CellW);
  localparam int unsigned NumSlots = NumReadSlots + NumWalkerFrees;
  localparam int unsigned NumPushes = 2;
  localparam int unsigned StageCount = evb_ram_pkg::single_port_latency(1'b0);

  typedef logic [LinkCodeW-1:0] link_code_t;

  typedef struct packed {
    logic       valid;
    bank_t      bank;
    logic       forwarded;
    cell_addr_t next;
  } read_stage_t;

  // Slot view of the reads, buffer slots first
  logic        [    NumSlots-1:0]                 slot_valid;
  cell_addr_t  [    NumSlots-1:0]                 slot_cell;

  // Per-bank access
  bank_mask_t                                     buffer_banks;
  bank_mask_t                                     walker_banks;
  row_t        [    NumBanks-1:0]                 read_row;
  row_t        [    NumBanks-1:0]                 lookup_row_q;
  logic        [    NumBanks-1:0]                 ram_req;
  logic        [    NumBanks-1:0]                 ram_we;
  row_t        [    NumBanks-1:0]                 ram_addr;
  link_code_t  [    NumBanks-1:0]                 ram_wdata;
  link_code_t  [    NumBanks-1:0]                 ram_rdata;

  // Queue interface
  logic        [    NumBanks-1:0][ NumPushes-1:0] push_valid;
  row_t        [    NumBanks-1:0][ NumPushes-1:0] push_row;
  cell_addr_t  [    NumBanks-1:0][ NumPushes-1:0] push_next;
  logic        [    NumBanks-1:0]                 space_one;
  logic        [    NumBanks-1:0]                 space_two;
  logic        [    NumBanks-1:0]                 head_valid;
  row_t        [    NumBanks-1:0]                 head_row;
  cell_addr_t  [    NumBanks-1:0]                 head_next;
  logic        [    NumBanks-1:0]                 drain;
  logic        [    NumBanks-1:0]                 read_any;
  logic        [    NumBanks-1:0]                 lookup_hit;
  cell_addr_t  [    NumBanks-1:0]                 lookup_next;
  logic        [    NumBanks-1:0]                 urgent;
  logic        [    NumBanks-1:0]                 queue_empty;
  bank_mask_t                                     queue_block_d;
  bank_mask_t                                     queue_block_q;
  bank_mask_t                                     queue_clear_q;
  bank_mask_t                                     walker_clear_q;

  // Port arbitration per bank
  port_mask_t  [    NumBanks-1:0]                 bank_request;
  port_mask_t  [    NumBanks-1:0]                 first_grant;
  port_mask_t  [    NumBanks-1:0]                 second_grant;
  logic        [    NumBanks-1:0]                 first_valid;
  logic        [    NumBanks-1:0]                 second_valid;
  port_t       [    NumBanks-1:0]                 first_index;
  port_t       [    NumBanks-1:0]                 second_index;
  port_mask_t                                     ready;

  // Read pipeline
  read_stage_t [    NumSlots-1:0]                 stage_d;
  read_stage_t [    NumSlots-1:0][StageCount-1:0] stage_q;
  link_read_t  [    NumSlots-1:0]                 result_d;
  link_read_t  [NumReadSlots-1:0]                 result_q;
  cell_addr_t  [    NumSlots-1:0]                 decoded_next;
  logic        [    NumSlots-1:0]                 decoded_single;
  logic        [    NumSlots-1:0]                 decoded_double;

  // Gather the reads
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      slot_valid[s] = link_rd_valid_i[s];
      slot_cell[s]  = link_rd_cell_i[s];
    end
    for (int unsigned s = 0; s < NumWalkerFrees; s++) begin
      slot_valid[NumReadSlots+s] = walk_rd_valid_i[s];
      slot_cell[NumReadSlots+s]  = walk_rd_cell_i[s];
    end
  end

  // Mark the banks read this cycle
  always_comb begin
    buffer_banks = '0;
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      if (link_rd_valid_i[s]) begin
        buffer_banks[link_rd_cell_i[s].bank] = 1'b1;
      end
    end
  end

  // Take the walker's banks as its own mask, which it forms ahead of the
  // encoded picks, because the drains wait for them
  assign walker_banks = walk_rd_banks_i;

  always_comb begin
    read_row = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_valid[s]) begin
        read_row[slot_cell[s].bank] = slot_cell[s].row;
      end
    end
  end

  // Route each port to the queue of its link's bank, two per queue
  for (genvar b = 0; b < NumBanks; b++) begin : gen_route
    always_comb begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        bank_request[b][p] = link_wr_valid_i[p] && link_wr_i[p].addr.bank == bank_t'(b);
      end
    end

    evb_rr_arb #(
        .Num(NumPorts)
    ) u_first_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_request[b]),
        .advance_i  (space_one[b]),
        .gnt_o      (first_grant[b]),
        .gnt_valid_o(first_valid[b]),
        .gnt_index_o(first_index[b])
    );

    evb_rr_arb #(
        .Num(NumPorts)
    ) u_second_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_request[b] & ~first_grant[b]),
        .advance_i  (space_two[b]),
        .gnt_o      (second_grant[b]),
        .gnt_valid_o(second_valid[b]),
        .gnt_index_o(second_index[b])
    );

    assign push_valid[b][0] = first_valid[b] && space_one[b];
    assign push_valid[b][1] = second_valid[b] && space_two[b];
    assign push_row[b][0]   = link_wr_i[first_index[b]].addr.row;
    assign push_row[b][1]   = link_wr_i[second_index[b]].addr.row;
    assign push_next[b][0]  = link_wr_i[first_index[b]].next;
    assign push_next[b][1]  = link_wr_i[second_index[b]].next;
  end

  // Accept the ports that won a queue place
  always_comb begin
    ready = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ready = ready | (first_grant[b] & {NumPorts{space_one[b]}})
                    | (second_grant[b] & {NumPorts{space_two[b]}});
    end
  end

  assign link_wr_ready_o = ready;

  // Drive each bank: a read first, then the queue head
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    link_code_t head_code;

    evb_link_queue #(
        .Depth    (QueueDepth),
        .HighWater(QueueHighWater),
        .AgeLimit (QueueAgeLimit)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (push_valid[b]),
        .push_row_i   (push_row[b]),
        .push_next_i  (push_next[b]),
        .space_one_o  (space_one[b]),
        .space_two_o  (space_two[b]),
        .head_valid_o (head_valid[b]),
        .head_row_o   (head_row[b]),
        .head_next_o  (head_next[b]),
        .pop_i        (drain[b]),
        .lookup_row_i (lookup_row_q[b]),
        .lookup_hit_o (lookup_hit[b]),
        .lookup_next_o(lookup_next[b]),
        .urgent_o     (urgent[b]),
        .empty_o      (queue_empty[b])
    );

    evb_secded_enc #(
        .DataWidth(CellW)
    ) u_encode (
        .data_i(head_next[b]),
        .code_o(head_code)
    );

    // Select the access by the reads alone, since the walker's picks arrive
    // late and a drain is whatever the reads leave
    assign read_any[b]  = buffer_banks[b] || walker_banks[b];
    assign drain[b]     = head_valid[b] && !read_any[b];
    assign ram_req[b]   = read_any[b] || head_valid[b];
    assign ram_we[b]    = !read_any[b];
    assign ram_addr[b]  = read_any[b] ? read_row[b] : head_row[b];
    assign ram_wdata[b] = head_code;

    evb_ram_1rw #(
        .Depth         (CellsPerBank),
        .Width         (LinkCodeW),
        .RegisterOutput(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Block a bank for one cycle in every two while its queue needs a drain.
  // The buffer honours a block at its grant and reads the link a cycle
  // later, so the bank is clear for the queue in the cycle after the block.
  assign queue_block_d = urgent & ~queue_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_block_q  <= '0;
      queue_clear_q  <= '0;
      walker_clear_q <= '0;
    end else begin
      queue_block_q  <= queue_block_d;
      queue_clear_q  <= queue_block_q;
      walker_clear_q <= walker_block_i;
    end
  end

  // Look the queues up a cycle after each read, from the registered row, so
  // the read choice and the queue compare fall in separate cycles. The entry
  // cannot drain in between, since a bank does not drain in a cycle it is
  // read. The RAM registers every access and performs it a cycle later, in
  // the order of the choices, so a drain chosen before the read has reached
  // the RAM when the read does. Link writes accepted from the read cycle on
  // are not needed, since a cell is read only after the descriptor of its
  // fragment has been read, and a port writes the descriptor only once every
  // link write of the fragment has left its own queue for these.
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      stage_d[s].valid     = slot_valid[s];
      stage_d[s].bank      = slot_cell[s].bank;
      stage_d[s].forwarded = 1'b0;
      stage_d[s].next      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_row_q <= '0;
      stage_q      <= '0;
    end else begin
      lookup_row_q <= read_row;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        stage_q[s][0] <= stage_d[s];
        for (int unsigned k = 1; k < StageCount; k++) begin
          stage_q[s][k] <= stage_q[s][k-1];
        end
        stage_q[s][1].forwarded <= stage_q[s][0].valid && lookup_hit[stage_q[s][0].bank];
        stage_q[s][1].next      <= lookup_next[stage_q[s][0].bank];
      end
    end
  end

  // Decode the RAM word of each slot or take the forwarded pointer
  for (genvar s = 0; s < NumSlots; s++) begin : gen_decode
    read_stage_t last_stage;
    logic [link_check_width(CellW)-1:0] syndrome_unused;

    assign last_stage = stage_q[s][StageCount-1];

    evb_secded_dec #(
        .DataWidth(CellW)
    ) u_decode (
        .code_i        (ram_rdata[last_stage.bank]),
        .data_o        (decoded_next[s]),
        .single_error_o(decoded_single[s]),
        .double_error_o(decoded_double[s]),
        .syndrome_o    (syndrome_unused)
    );

    always_comb begin
      if (last_stage.forwarded) begin
        result_d[s].next          = last_stage.next;
        result_d[s].corrected     = 1'b0;
        result_d[s].uncorrectable = 1'b0;
      end else begin
        result_d[s].next          = decoded_next[s];
        result_d[s].corrected     = last_stage.valid && decoded_single[s];
        result_d[s].uncorrectable = last_stage.valid && decoded_double[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d[NumReadSlots-1:0];
    end
  end

  // Return the results by slot. The walker takes its results a cycle early,
  // before the register, and registers them as the next cells of its chains.
  always_comb begin
    for (int unsigned s = 0; s < NumReadSlots; s++) begin
      link_rd_o[s] = result_q[s];
    end
    for (int unsigned s = 0; s < NumWalkerFrees; s++) begin
      walk_rd_o[s] = result_d[NumReadSlots+s];
    end
  end

  assign buffer_banks_o = buffer_banks;
  assign queue_clear_o  = queue_clear_q;
  assign link_block_o   = queue_block_q | walker_block_i;
  assign empty_o        = &queue_empty;

  // Check that every bank sees at most one read
  `EVB_ASSERT(BufferReadsInDistinctBanks,
              &link_rd_valid_i |-> link_rd_cell_i[0].bank != link_rd_cell_i[1].bank)
  `EVB_ASSERT(WalkerReadsInDistinctBanks,
              &walk_rd_valid_i |-> walk_rd_cell_i[0].bank != walk_rd_cell_i[1].bank)
  `EVB_ASSERT(WalkerLeavesBufferBanks, (buffer_banks & walker_banks) == '0)
  for (genvar s = 0; s < NumWalkerFrees; s++) begin : gen_walker_checks
    `EVB_ASSERT(WalkerBankMarked, walk_rd_valid_i[s] |-> walker_banks[walk_rd_cell_i[s].bank])
  end
  `EVB_ASSERT(WalkerMarksOnlyItsReads, $countones(walker_banks) == $countones(walk_rd_valid_i))

  // Check that blocked banks go unread a cycle later and that a queue block
  // drains
  `EVB_ASSERT(BufferHonoursBlock, (buffer_banks & (queue_clear_q | walker_clear_q)) == '0)
  `EVB_ASSERT(WalkerHonoursQueueBlock, (walker_banks & queue_clear_q & ~walker_clear_q) == '0)
  `EVB_ASSERT(QueueBlockDrains, ((queue_clear_q & ~walker_clear_q & head_valid) & ~drain) == '0)

  // Check the link write handshakes
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `EVB_ASSERT(
        LinkWriteHeld,
        link_wr_valid_i[p] && !link_wr_ready_o[p] |=> link_wr_valid_i[p] && $stable(link_wr_i[p]))
  end
  `EVB_ASSERT(ReadyOnlyWhenValid, (link_wr_ready_o & ~link_wr_valid_i) == '0)
  `EVB_ASSERT_KNOWN(ControlKnown, {link_wr_ready_o, link_block_o, ram_req, ram_we})
  `EVB_ASSERT_INIT(TwoBufferSlots, NumReadSlots == 2)
  `EVB_ASSERT_INIT(LookupBeforeLastStage, StageCount >= 2)
  `EVB_ASSERT_INIT(TwoWalkerSlots, NumWalkerFrees == 2)

endmodule
