// Discard walker

`include "evb_assert.svh"

module evb_walker
  import evb_pkg::*;
#(
    parameter int unsigned Patience = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk jobs
    input  logic      job_valid_i,
    input  walk_job_t job_i,
    output logic      job_ready_o,

    // Descriptor reads
    output logic    desc_req_valid_o,
    output port_t   desc_req_port_o,
    output handle_t desc_req_handle_o,
    input  logic    desc_req_ready_i,
    input  logic    desc_ret_valid_i,
    input  desc_t   desc_ret_i,

    // Link reads in banks the buffer leaves free
    input  bank_mask_t                      buffer_banks_i,
    input  bank_mask_t                      queue_clear_i,
    output logic       [NumWalkerFrees-1:0] rd_valid_o,
    output cell_addr_t [NumWalkerFrees-1:0] rd_cell_o,
    output bank_mask_t                      rd_banks_o,
    input  link_read_t [NumWalkerFrees-1:0] rd_i,
    output bank_mask_t                      walker_block_o,

    // Frees and completion
    output logic       [NumWalkerFrees-1:0] free_valid_o,
    output cell_free_t [NumWalkerFrees-1:0] free_o,
    output logic                            done_valid_o,
    output walk_done_t                      done_o,

    // Status
    output ecc_stat_t ecc_stat_o,
    output logic      idle_o
);

  localparam int unsigned NumSlots = NumWalkerFrees;
  localparam int unsigned ChainW = $clog2(NumChains);
  localparam int unsigned PatienceW = $clog2(Patience);
  localparam int unsigned ResultLatency = RamReadLatency;

  typedef logic [ChainW-1:0] chain_t;

  typedef struct packed {
    cell_addr_t [NumChains-1:0] head;
    frag_cells_t                cells;
  } chain_heads_t;

  typedef enum logic [1:0] {
    ChainEmpty = 2'd0,
    ChainReady = 2'd1,
    ChainWait  = 2'd2
  } chain_state_e;

  // Job and descriptor fetch
  logic                         job_active_d;
  logic                         job_active_q;
  walk_job_t                    job_d;
  walk_job_t                    job_q;
  port_mask_t                   fetch_mask_d;
  port_mask_t                   fetch_mask_q;
  port_t                        fetch_port;
  logic                         fetch_fire;
  logic                         desc_pending_d;
  logic                         desc_pending_q;
  logic                         desc_buffered_d;
  logic                         desc_buffered_q;
  chain_heads_t                 desc_buffer_q;
  logic                         load;
  logic                         job_done;
  logic                         done_valid_q;
  walk_done_t                   done_q;

  // Cells past uncorrectable links
  frag_cells_t  [ NumSlots-1:0] lost_d;
  frag_cells_t  [ NumSlots-1:0] lost_q;
  cell_count_t                  unreached_d;
  cell_count_t                  unreached_q;

  // Chains
  chain_state_e [NumChains-1:0] chain_state_d;
  chain_state_e [NumChains-1:0] chain_state_q;
  cell_addr_t   [NumChains-1:0] chain_cell_d;
  cell_addr_t   [NumChains-1:0] chain_cell_q;
  frag_cells_t  [NumChains-1:0] chain_left_d;
  frag_cells_t  [NumChains-1:0] chain_left_q;
  frag_cells_t  [NumChains-1:0] load_count;
  logic                         chains_empty;

  // Link results and issue
  logic         [NumChains-1:0] result_valid;
  link_read_t   [NumChains-1:0] result;
  logic         [NumChains-1:0] ready;
  logic         [NumChains-1:0] link_back;
  logic         [NumChains-1:0] abandon;
  cell_addr_t   [NumChains-1:0] current;
  bank_mask_t                   bank_ok;
  logic         [NumChains-1:0] eligible;
  bank_mask_t   [NumChains-1:0] chain_bank;
  logic         [NumChains-1:0] same_bank       [NumChains];
  logic         [NumChains-1:0] reads_link;
  logic         [NumChains-1:0] first_hot;
  logic         [NumChains-1:0] second_eligible;
  logic         [NumChains-1:0] second_hot;
  bank_mask_t                   read_banks;
  logic         [ NumSlots-1:0] pick_valid;
  chain_t       [ NumSlots-1:0] pick;
  logic                         first_valid;
  chain_t                       first_pick;
  logic                         second_valid;
  chain_t                       second_pick;
  logic         [NumChains-1:0] issued;
  logic         [ NumSlots-1:0] pipe_valid_q    [ResultLatency];
  chain_t       [ NumSlots-1:0] pipe_chain_q    [ResultLatency];
  ecc_stat_t                    ecc_stat_q;
  logic         [ NumSlots-1:0] free_valid_q;
  cell_free_t   [ NumSlots-1:0] free_q;

  // Starvation guard
  logic         [PatienceW-1:0] stall_d;
  logic         [PatienceW-1:0] stall_q;
  bank_mask_t                   walker_block_d;
  bank_mask_t                   walker_block_q;
  bank_mask_t                   walker_clear_q;

  // Pick the lowest port still to fetch
  always_comb begin
    fetch_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (fetch_mask_q[p]) begin
        fetch_port = port_t'(p);
      end
    end
  end

  assign desc_req_valid_o  = job_active_q && (fetch_mask_q != '0) && !desc_pending_q &&
                             !desc_buffered_q;
  assign desc_req_port_o = fetch_port;
  assign desc_req_handle_o = job_q.handle;
  assign fetch_fire = desc_req_valid_o && desc_req_ready_i;

  // Split the descriptor's cells over its chains
  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      load_count[j] = frag_cells_t'(((FragCellsW + 1)'(desc_buffer_q.cells) +
                                     (FragCellsW + 1)'(NumChains - 1 - j)) >> ChainW);
    end
  end

  always_comb begin
    chains_empty = 1'b1;
    for (int unsigned j = 0; j < NumChains; j++) begin
      if (chain_state_q[j] != ChainEmpty) begin
        chains_empty = 1'b0;
      end
    end
  end

  assign load = chains_empty && desc_buffered_q;
  assign job_done = job_active_q && (fetch_mask_q == '0) && !desc_pending_q &&
                    !desc_buffered_q && chains_empty;

  // Take link results back to their chains
  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      result_valid[j] = 1'b0;
      result[j]       = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (pipe_valid_q[ResultLatency-1][s] && pipe_chain_q[ResultLatency-1][s] == chain_t'(j)) begin
          result_valid[j] = 1'b1;
          result[j]       = rd_i[s];
        end
      end
    end
  end

  // Take a returning link, straight from the decoder, as the next cell of its
  // chain. The chain issues it in the following cycle, so the bank choice
  // works from registers alone.
  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      current[j]   = chain_cell_q[j];
      ready[j]     = chain_state_q[j] == ChainReady;
      link_back[j] = chain_state_q[j] == ChainWait && result_valid[j] && !result[j].uncorrectable;
      abandon[j]   = chain_state_q[j] == ChainWait && result_valid[j] && result[j].uncorrectable;
    end
  end

  // Use banks the buffer does not read and the queues do not need. A bank
  // blocked for the walker is clear of buffer reads one cycle later.
  assign bank_ok = ~buffer_banks_i & ~(queue_clear_i & ~walker_clear_q);

  // Decode the bank of each chain ahead of the bank choice
  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      chain_bank[j] = '0;
      chain_bank[j][current[j].bank] = 1'b1;
      reads_link[j] = chain_left_q[j] != frag_cells_t'(1);
      for (int unsigned i = 0; i < NumChains; i++) begin
        same_bank[j][i] = current[i].bank == current[j].bank;
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      eligible[j] = ready[j] && ((chain_bank[j] & bank_ok) != '0);
    end
  end

  // Pick two chains in different banks, as one-hot masks
  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      first_hot[j] = eligible[j];
      for (int unsigned i = 0; i < j; i++) begin
        if (eligible[i]) begin
          first_hot[j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumChains; j++) begin
      second_eligible[j] = eligible[j] && ((first_hot & same_bank[j]) == '0);
    end
    for (int unsigned j = 0; j < NumChains; j++) begin
      second_hot[j] = second_eligible[j];
      for (int unsigned i = 0; i < j; i++) begin
        if (second_eligible[i]) begin
          second_hot[j] = 1'b0;
        end
      end
    end
  end

  // Encode the picks for the chain updates
  always_comb begin
    first_valid = eligible != '0;
    first_pick  = '0;
    for (int unsigned j = 0; j < NumChains; j++) begin
      if (first_hot[j]) begin
        first_pick = chain_t'(j);
      end
    end
  end

  always_comb begin
    second_valid = second_eligible != '0;
    second_pick  = '0;
    for (int unsigned j = 0; j < NumChains; j++) begin
      if (second_hot[j]) begin
        second_pick = chain_t'(j);
      end
    end
  end

  // Mark the banks whose links are read. The link store decides its queue
  // drains from this mask, so it comes from the one-hot picks and not from
  // the encoded chain numbers.
  always_comb begin
    read_banks = '0;
    for (int unsigned j = 0; j < NumChains; j++) begin
      if ((first_hot[j] || second_hot[j]) && reads_link[j]) begin
        read_banks = read_banks | chain_bank[j];
      end
    end
  end

  assign pick_valid = {second_valid, first_valid};
  assign pick       = {second_pick, first_pick};

  always_comb begin
    issued = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (pick_valid[s]) begin
        issued[pick[s]] = 1'b1;
      end
    end
  end

  // Read the link unless the cell ends its chain
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      rd_valid_o[s] = pick_valid[s] && chain_left_q[pick[s]] != frag_cells_t'(1);
      rd_cell_o[s]  = current[pick[s]];
    end
  end

  assign rd_banks_o = read_banks;

  // Advance the chains
  always_comb begin
    chain_state_d = chain_state_q;
    chain_cell_d  = chain_cell_q;
    chain_left_d  = chain_left_q;
    for (int unsigned j = 0; j < NumChains; j++) begin
      if (abandon[j]) begin
        chain_state_d[j] = ChainEmpty;
      end else if (issued[j]) begin
        chain_left_d[j]  = chain_left_q[j] - 1'b1;
        chain_state_d[j] = (chain_left_q[j] == frag_cells_t'(1)) ? ChainEmpty : ChainWait;
      end else if (link_back[j]) begin
        chain_state_d[j] = ChainReady;
        chain_cell_d[j]  = result[j].next;
      end
      if (load) begin
        chain_cell_d[j]  = desc_buffer_q.head[j];
        chain_left_d[j]  = load_count[j];
        chain_state_d[j] = (load_count[j] != '0) ? ChainReady : ChainEmpty;
      end
    end
  end

  // Fetch descriptors one ahead of the chains
  always_comb begin
    job_active_d    = job_active_q;
    job_d           = job_q;
    fetch_mask_d    = fetch_mask_q;
    desc_pending_d  = desc_pending_q;
    desc_buffered_d = desc_buffered_q;

    if (!job_active_q && job_valid_i) begin
      job_active_d = 1'b1;
      job_d        = job_i;
      fetch_mask_d = job_i.ports;
    end
    if (fetch_fire) begin
      fetch_mask_d[fetch_port] = 1'b0;
      desc_pending_d           = 1'b1;
    end
    if (desc_ret_valid_i) begin
      desc_pending_d  = 1'b0;
      desc_buffered_d = 1'b1;
    end
    if (load) begin
      desc_buffered_d = 1'b0;
    end
    if (job_done) begin
      job_active_d = 1'b0;
    end
  end

  assign job_ready_o = !job_active_q;

  // Count the cells left in each abandoned chain. The count of a slot is
  // registered before it is added, so the sum stays one add per cycle.
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      lost_d[s] = '0;
      if (pipe_valid_q[ResultLatency-1][s] && rd_i[s].uncorrectable &&
          abandon[pipe_chain_q[ResultLatency-1][s]]) begin
        lost_d[s] = chain_left_q[pipe_chain_q[ResultLatency-1][s]];
      end
    end
  end

  assign unreached_d = unreached_q + cell_count_t'(lost_q[0]) + cell_count_t'(lost_q[1]);

  // Block the bank of a stuck chain once the walker has waited too long
  always_comb begin
    stall_d        = '0;
    walker_block_d = '0;
    if ((ready != '0) && !pick_valid[0]) begin
      stall_d = stall_q + 1'b1;
      if (stall_q == PatienceW'(Patience - 1)) begin
        stall_d = '0;
        for (int j = NumChains - 1; j >= 0; j--) begin
          if (ready[j]) begin
            walker_block_d = '0;
            walker_block_d[current[j].bank] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q    <= 1'b0;
      job_q           <= '0;
      fetch_mask_q    <= '0;
      desc_pending_q  <= 1'b0;
      desc_buffered_q <= 1'b0;
      chain_state_q   <= {NumChains{ChainEmpty}};
      chain_cell_q    <= '0;
      chain_left_q    <= '0;
      free_valid_q    <= '0;
      free_q          <= '0;
      done_valid_q    <= 1'b0;
      done_q          <= '0;
      lost_q          <= '0;
      unreached_q     <= '0;
      stall_q         <= '0;
      walker_block_q  <= '0;
      walker_clear_q  <= '0;
      ecc_stat_q      <= '0;
      for (int unsigned k = 0; k < ResultLatency; k++) begin
        pipe_valid_q[k] <= '0;
        pipe_chain_q[k] <= '0;
      end
    end else begin
      job_active_q    <= job_active_d;
      job_q           <= job_d;
      fetch_mask_q    <= fetch_mask_d;
      desc_pending_q  <= desc_pending_d;
      desc_buffered_q <= desc_buffered_d;
      chain_state_q   <= chain_state_d;
      chain_cell_q    <= chain_cell_d;
      chain_left_q    <= chain_left_d;
      done_valid_q    <= job_done;
      lost_q          <= lost_d;
      unreached_q     <= job_done ? '0 : unreached_d;
      if (job_done) begin
        done_q <= '{handle: job_q.handle, held: job_q.held, unreached: unreached_d};
      end
      stall_q        <= stall_d;
      walker_block_q <= walker_block_d;
      walker_clear_q <= walker_block_q;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        free_valid_q[s]    <= pick_valid[s];
        free_q[s].addr     <= current[pick[s]];
        free_q[s].cls      <= job_q.cls;
        free_q[s].held     <= job_q.held;
        pipe_valid_q[0][s] <= rd_valid_o[s];
        pipe_chain_q[0][s] <= pick[s];
      end
      for (int unsigned s = 0; s < NumSlots; s++) begin
        ecc_stat_q.corrected[s]     <= pipe_valid_q[ResultLatency-1][s] && rd_i[s].corrected;
        ecc_stat_q.uncorrectable[s] <= pipe_valid_q[ResultLatency-1][s] && rd_i[s].uncorrectable;
      end
      for (int unsigned k = 1; k < ResultLatency; k++) begin
        pipe_valid_q[k] <= pipe_valid_q[k-1];
        pipe_chain_q[k] <= pipe_chain_q[k-1];
      end
    end
  end

  // Keep only the chain heads and the count of a descriptor
  logic descriptor_unused;
  assign descriptor_unused = ^{
    desc_ret_i.stored_words, desc_ret_i.length, desc_ret_i.bcid, desc_ret_i.flags
  };

  // Hold the descriptor until its chains take it
  always_ff @(posedge clk_i) begin
    if (desc_ret_valid_i) begin
      desc_buffer_q.head  <= desc_ret_i.head;
      desc_buffer_q.cells <= desc_ret_i.cells;
    end
  end

  // Report link errors of the walker's reads. The buffer counts its own link
  // errors, because only it knows which of its reads end a chain.
  assign ecc_stat_o     = ecc_stat_q;
  assign walker_block_o = walker_block_q;
  assign free_valid_o   = free_valid_q;
  assign free_o         = free_q;
  assign done_valid_o   = done_valid_q;
  assign done_o         = done_q;
  assign idle_o         = !job_active_q;

  // Check the descriptor handshake
  `EVB_ASSERT(DescRequestHeld, desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable
                               (desc_req_port_o) && $stable(desc_req_handle_o))
  `EVB_ASSERT(DescReturnExpected, desc_ret_valid_i |-> desc_pending_q)
  `EVB_ASSERT(DescFetchOnlyForJobPorts, fetch_fire |-> job_q.ports[fetch_port])

  // Check the frees and the chains
  `EVB_ASSERT(FreesInDistinctBanks, &free_valid_o |-> free_o[0].addr.bank != free_o[1].addr.bank)
  `EVB_ASSERT(FreesOnlyInJob, free_valid_o != '0 |-> $past(job_active_q))
  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_checks
    `EVB_ASSERT(ReadOutsideBufferBanks, rd_valid_o[s] |-> !buffer_banks_i[rd_cell_o[s].bank])
    `EVB_ASSERT(ReadBankMarked, rd_valid_o[s] |-> rd_banks_o[rd_cell_o[s].bank])
  end
  `EVB_ASSERT(MarkedBanksRead, $countones(rd_banks_o) == $countones(rd_valid_o))
  `EVB_ASSERT(FirstPickIsLowest, first_valid |-> eligible[first_pick] && $onehot(first_hot))
  `EVB_ASSERT(SecondPickInOtherBank, second_valid |-> second_pick != first_pick &&
                                     current[second_pick].bank != current[first_pick].bank)
  for (genvar j = 0; j < NumChains; j++) begin : gen_chain_checks
    `EVB_ASSERT(ActiveChainHasCells, chain_state_q[j] != ChainEmpty |-> chain_left_q[j] != '0)
    `EVB_ASSERT(ResultMeetsWaitingChain, result_valid[j] |-> chain_state_q[j] == ChainWait)
    `EVB_ASSERT(WaitEndsWithResult, chain_state_q[j] == ChainWait |-> ##[0:2] result_valid[j])
  end
  `EVB_ASSERT(LoadOnlyWhenChainsEmpty, load |-> issued == '0)
  `EVB_ASSERT(DoneOncePerJob, done_valid_o |-> !$past(done_valid_o))

  // Check the release walks
  `EVB_ASSERT(HeldFreesOnlyInHeldJob, (free_valid_o != '0) && (free_o[0].held || free_o[1].held)
                                      |-> $past(job_active_q && job_q.held))
  `EVB_ASSERT(FreesShareHeld, &free_valid_o |-> free_o[0].held == free_o[1].held)
  `EVB_ASSERT(LostOnlyOnAbandon, (lost_d != '0) |-> (abandon != '0))
  `EVB_ASSERT(NothingLostAtDone, job_done |-> lost_d == '0)

`ifndef SYNTHESIS
  // Total the cells of the job's descriptors
  int unsigned job_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cells_q <= 0;
    end else if (done_valid_q) begin
      job_cells_q <= 0;
    end else if (load) begin
      job_cells_q <= job_cells_q + int'(desc_buffer_q.cells);
    end
  end

  `EVB_ASSERT(UnreachedWithinJobCells, done_valid_o |-> int'(done_o.unreached) <= job_cells_q)
`endif

  `EVB_ASSERT_KNOWN(ControlKnown, {job_active_q, desc_req_valid_o, rd_valid_o, free_valid_o,
                                   done_valid_o, walker_block_o})

  // Record the rarer walker situations
  `EVB_COVER(ChainAbandoned, abandon != '0)
  `EVB_COVER(BankBlockedForWalker, walker_block_o != '0)
  `EVB_COVER(TwoFreesInOneCycle, &free_valid_o)
  `EVB_COVER(ReleaseWalkBrokenChain, job_active_q && job_q.held && (abandon != '0))
  `EVB_COVER(TwoChainsAbandoned, $countones(abandon) == 2)

  `EVB_ASSERT_INIT(PatiencePowerOfTwo, Patience >= 2 && (Patience & (Patience - 1)) == 0)

endmodule
