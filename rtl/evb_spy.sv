// Spy reader

`include "evb_assert.svh"

module evb_spy
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Freeze from the scheduler, and whether an event is frozen
    input logic       freeze_valid_i,
    input event_rec_t freeze_i,
    input logic       frozen_i,

    // Register reads, one at a time
    input  logic     req_valid_i,
    input  spy_req_t req_i,
    output logic     rsp_valid_o,
    output spy_rsp_t rsp_o,

    // Frozen record and the results of the reads since the freeze
    output event_rec_t record_o,
    output spy_flags_t flags_o,

    // Descriptor reads
    output logic    desc_rd_valid_o,
    output port_t   desc_rd_port_o,
    output handle_t desc_rd_handle_o,
    input  logic    desc_rd_ready_i,
    input  logic    desc_return_valid_i,
    input  desc_t   desc_return_i,

    // Cell reads
    output logic         rd_valid_o,
    output cell_read_t   rd_o,
    input  logic         rd_ready_i,
    input  logic         rd_link_valid_i,
    input  cell_link_t   rd_link_i,
    input  logic         rd_return_valid_i,
    input  cell_return_t rd_return_i
);

  localparam int unsigned ChainW = $clog2(NumChains);
  localparam int unsigned WordInCellW = $clog2(CellWords);
  localparam int unsigned CellIndexW = SpyWordW - WordInCellW;
  localparam int unsigned TargetDepthW = CellIndexW - ChainW;
  localparam int unsigned DepthW = $clog2(MaxFragCells / NumChains + 1);
  localparam int unsigned TimerW = $clog2(SpyWaitLimit);
  localparam int unsigned LengthLow = 0;
  localparam int unsigned StoredLow = 16;
  localparam int unsigned BcidLow = 0;
  localparam int unsigned FlagsLow = 16;
  localparam int unsigned CellsLow = 23;

  // The answer is registered, so the last cycle to decide one is two before the limit
  localparam logic [TimerW-1:0] LastDecision = TimerW'(SpyWaitLimit - 2);

  typedef logic [ChainW-1:0] chain_t;
  typedef logic [WordInCellW-1:0] word_in_cell_t;
  typedef logic [CellIndexW-1:0] cell_index_t;
  typedef logic [DepthW-1:0] depth_t;
  typedef logic [TimerW-1:0] timer_t;

  typedef enum logic [2:0] {
    StateIdle     = 3'd0,
    StateCheck    = 3'd1,
    StateFetch    = 3'd2,
    StateLookup   = 3'd3,
    StateDispatch = 3'd4,
    StateWalk     = 3'd5,
    StateData     = 3'd6,
    StateAnswer   = 3'd7
  } state_e;

  // Request
  state_e                           state_q;
  state_e                           state_d;
  spy_req_t                         req_q;
  timer_t                           timer_q;
  logic                             limit_reached;
  logic                             timed_out;
  logic                             take_request;
  logic                             refuse_request;
  logic                             released;
  logic                             abort;

  // Answer
  logic                             rsp_valid_q;
  spy_rsp_t                         rsp_q;
  state_e                           step_state;
  logic                             step_answer;
  spy_rsp_t                         step_rsp;
  logic                             step_desc_start;
  logic                             step_walk_start;
  logic                             step_walk_next;
  logic                             abandon;
  logic                             answer_valid;
  spy_rsp_t                         answer;

  // Frozen record and flags
  event_rec_t                       record_q;
  spy_flags_t                       flags_q;

  // Request fields
  port_t                            req_port;
  logic                             port_in_range;
  logic                             port_received;
  cell_index_t                      target_index;
  chain_t                           target_chain;
  logic          [TargetDepthW-1:0] target_depth;
  depth_t                           target_depth_wide;
  word_in_cell_t                    target_word;

  // Descriptor of the selected port
  logic                             desc_valid_q;
  port_t                            desc_port_q;
  desc_t                            desc_q;
  logic                             desc_hit;
  logic                             desc_load;

  // Chain places, the next unread cell of each chain
  cell_addr_t    [   NumChains-1:0] place_addr_q;
  depth_t        [   NumChains-1:0] place_depth_q;

  // Lookup results
  logic                             in_range_q;
  logic                             cell_hit_q;
  logic                             forward_q;

  // Walk of one chain
  cell_addr_t                       walk_addr_q;
  depth_t                           walk_depth_q;
  logic                             walk_start;
  cell_addr_t                       start_addr;
  depth_t                           start_depth;
  logic                             link_broken;
  logic                             at_target;
  logic                             walk_next;

  // Reads in flight
  logic                             desc_pending_q;
  logic                             desc_out_q;
  logic                             desc_start;
  port_t                            desc_port_rd_q;
  handle_t                          desc_handle_rd_q;
  logic                             cell_pending_q;
  cell_read_t                       cell_rd_q;
  logic                             link_out_q;
  logic                             data_out_q;
  cell_index_t                      data_index_q;
  logic                             discard_q;
  logic                             in_flight;
  logic                             cell_issue;
  cell_addr_t                       issue_addr;
  depth_t                           issue_depth;

  // Last cell read
  logic                             last_valid_q;
  cell_index_t                      last_index_q;
  cell_data_t                       last_data_q;
  logic                             data_arrived;

  // Report whether a read of the chain at this depth is its last cell
  function automatic logic chain_last(depth_t depth, chain_t chain, frag_cells_t cells);
    logic [DepthW+ChainW:0] following;
    following = {1'b0, depth + depth_t'(1), chain};
    return following >= (DepthW + ChainW + 1)'(cells);
  endfunction

  // Decode the request
  assign req_port          = port_t'(req_q.port);
  assign target_index      = req_q.word[SpyWordW-1:WordInCellW];
  assign target_chain      = target_index[ChainW-1:0];
  assign target_depth      = target_index[CellIndexW-1:ChainW];
  assign target_depth_wide = depth_t'(target_depth);
  assign target_word       = req_q.word[WordInCellW-1:0];

  if (NumPorts >= (1 << SpySelectW)) begin : gen_all_ports
    assign port_in_range = 1'b1;
  end else begin : gen_some_ports
    assign port_in_range = req_q.port < SpySelectW'(NumPorts);
  end

  assign port_received = port_in_range && record_q.received[req_port];
  assign desc_hit = desc_valid_q && desc_port_q == req_port;

  // Take a request only while an event is frozen and no freeze meets it
  assign take_request = req_valid_i && frozen_i && !freeze_valid_i;
  assign refuse_request = req_valid_i && !take_request;

  // Track the returns of reads. A new request waits in StateCheck until the reads of an abandoned
  // one have returned, so only their data, which would set a flag and fill the last cell, is
  // dropped by the discard flag.
  assign in_flight = desc_pending_q || desc_out_q || cell_pending_q || link_out_q || data_out_q;
  assign data_arrived = rd_return_valid_i && !discard_q;
  assign at_target = walk_depth_q == target_depth_wide;
  assign link_broken = rd_link_i.link_error && !cell_rd_q.chain_end;

  // Choose where the walk starts
  assign start_addr = forward_q ? place_addr_q[target_chain] : desc_q.head[target_chain];
  assign start_depth = forward_q ? place_depth_q[target_chain] : '0;

  // Step the request
  always_comb begin
    step_state      = state_q;
    step_answer     = 1'b0;
    step_rsp        = '0;
    step_desc_start = 1'b0;
    step_walk_start = 1'b0;
    step_walk_next  = 1'b0;

    case (state_q)
      StateIdle: begin
        if (take_request) begin
          step_state = StateCheck;
        end else if (refuse_request) begin
          step_answer = 1'b1;
          step_rsp.error = 1'b1;
        end
      end

      // Wait until the reads of an abandoned request have returned
      StateCheck: begin
        if (!in_flight) begin
          if (!port_received) begin
            step_answer    = 1'b1;
            step_rsp.error = req_q.op == SpyOpData;
            step_state     = StateIdle;
          end else if (desc_hit) begin
            step_state = StateLookup;
          end else begin
            step_desc_start = 1'b1;
            step_state    = StateFetch;
          end
        end
      end

      StateFetch: begin
        if (desc_return_valid_i) begin
          step_state = StateLookup;
        end
      end

      StateLookup: begin
        case (req_q.op)
          SpyOpLength: begin
            step_answer = 1'b1;
            step_rsp.data[LengthLow+:LenW] = desc_q.length;
            step_rsp.data[StoredLow+:LenW] = desc_q.stored_words;
            step_state = StateIdle;
          end
          SpyOpInfo: begin
            step_answer = 1'b1;
            step_rsp.data[BcidLow+:BcidW] = desc_q.bcid;
            step_rsp.data[FlagsLow+:$bits(frag_flags_t)] = desc_q.flags;
            step_rsp.data[CellsLow+:FragCellsW] = desc_q.cells;
            step_state = StateIdle;
          end
          default: begin
            step_state = StateDispatch;
          end
        endcase
      end

      StateDispatch: begin
        if (!in_range_q) begin
          step_answer    = 1'b1;
          step_rsp.error = 1'b1;
          step_state     = StateIdle;
        end else if (cell_hit_q) begin
          step_state = StateAnswer;
        end else begin
          step_walk_start = 1'b1;
          step_state    = StateWalk;
        end
      end

      // Follow the chain one dependent read at a time
      StateWalk: begin
        if (rd_link_valid_i) begin
          if (at_target) begin
            step_state = StateData;
          end else if (link_broken) begin
            step_answer    = 1'b1;
            step_rsp.error = 1'b1;
            step_state     = StateIdle;
          end else begin
            step_walk_next = 1'b1;
          end
        end
      end

      StateData: begin
        if (data_arrived) begin
          step_state = StateAnswer;
        end
      end

      StateAnswer: begin
        step_answer   = 1'b1;
        step_rsp.data = last_data_q[target_word*WordW+:WordW];
        step_state    = StateIdle;
      end
    endcase
  end

  // Answer an abandoned request with an error instead
  assign abandon       = abort && state_q != StateIdle;
  assign answer_valid  = step_answer || abandon;
  assign answer        = abandon ? '{data: '0, error: 1'b1} : step_rsp;
  assign state_d       = abort ? StateIdle : step_state;
  assign desc_start    = step_desc_start && !abort;
  assign walk_start    = step_walk_start && !abort;
  assign walk_next     = step_walk_next && !abort;

  // Give up at the wait limit, when a freeze replaces the event under a request, or when a
  // release ends the freeze. A request taken in the cycle of the release pulse sees frozen_i
  // still high, and the cells of the event can be freed and reused from the next cycle.
  assign limit_reached = state_q != StateIdle && timer_q == LastDecision;
  assign timed_out     = limit_reached && !step_answer;
  assign released      = state_q != StateIdle && !frozen_i;
  assign abort         = freeze_valid_i || timed_out || released;

  // Request state and the wait timer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StateIdle;
      req_q       <= '0;
      timer_q     <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      state_q     <= state_d;
      rsp_valid_q <= answer_valid;
      if (answer_valid) begin
        rsp_q <= answer;
      end
      if (req_valid_i) begin
        req_q   <= req_i;
        timer_q <= timer_t'(1);
      end else if (state_q != StateIdle) begin
        timer_q <= timer_q + timer_t'(1);
      end
    end
  end

  // Record and flags of the frozen event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      flags_q  <= '0;
    end else if (freeze_valid_i) begin
      record_q <= freeze_i;
      flags_q  <= '0;
    end else begin
      if (timed_out) begin
        flags_q.timeout <= 1'b1;
      end
      if (state_q == StateWalk && rd_link_valid_i && !at_target && link_broken) begin
        flags_q.link_error <= 1'b1;
      end
      if (data_arrived && rd_return_i.data_error) begin
        flags_q.data_error <= 1'b1;
      end
    end
  end

  // Compare the data request with the descriptor, the chain place and the last cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_range_q <= 1'b0;
      cell_hit_q <= 1'b0;
      forward_q  <= 1'b0;
    end else if (state_q == StateLookup) begin
      in_range_q <= {1'b0, req_q.word} < (SpyWordW + 1)'(desc_q.stored_words) &&
          {1'b0, target_index} < (CellIndexW + 1)'(desc_q.cells);
      cell_hit_q <= last_valid_q && last_index_q == target_index;
      forward_q <= target_depth_wide >= place_depth_q[target_chain];
    end
  end

  // Keep the descriptor of the selected port and the places of its chains
  assign desc_load = state_q == StateFetch && desc_return_valid_i && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q  <= 1'b0;
      desc_port_q   <= '0;
      place_addr_q  <= '0;
      place_depth_q <= '0;
    end else begin
      if (freeze_valid_i || desc_start) begin
        desc_valid_q <= 1'b0;
      end else if (desc_load) begin
        desc_valid_q <= 1'b1;
        desc_port_q  <= req_port;
      end

      if (desc_load) begin
        place_addr_q  <= desc_return_i.head;
        place_depth_q <= '0;
      end else if (timed_out) begin
        place_addr_q  <= desc_q.head;
        place_depth_q <= '0;
      end else if (state_q == StateWalk && rd_link_valid_i) begin
        if (at_target && link_broken) begin
          place_addr_q[target_chain]  <= walk_addr_q;
          place_depth_q[target_chain] <= walk_depth_q;
        end else if (!at_target && link_broken) begin
          place_addr_q[target_chain]  <= desc_q.head[target_chain];
          place_depth_q[target_chain] <= '0;
        end else begin
          place_addr_q[target_chain]  <= rd_link_i.next;
          place_depth_q[target_chain] <= walk_depth_q + depth_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_load) begin
      desc_q <= desc_return_i;
    end
  end

  // Issue the first read of a walk, or the next one the cycle after a link returns
  assign cell_issue  = walk_start || walk_next;
  assign issue_addr  = walk_start ? start_addr : rd_link_i.next;
  assign issue_depth = walk_start ? start_depth : walk_depth_q + depth_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_addr_q  <= '0;
      walk_depth_q <= '0;
    end else if (cell_issue) begin
      walk_addr_q  <= issue_addr;
      walk_depth_q <= issue_depth;
    end
  end

  // Hold each read until it is taken, and count its link and data back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pending_q   <= 1'b0;
      desc_out_q       <= 1'b0;
      desc_port_rd_q   <= '0;
      desc_handle_rd_q <= '0;
      cell_pending_q   <= 1'b0;
      cell_rd_q        <= '0;
      link_out_q       <= 1'b0;
      data_out_q       <= 1'b0;
      data_index_q     <= '0;
      discard_q        <= 1'b0;
    end else begin
      if (desc_start) begin
        desc_pending_q   <= 1'b1;
        desc_port_rd_q   <= req_port;
        desc_handle_rd_q <= record_q.handle;
      end else if (desc_rd_ready_i) begin
        desc_pending_q <= 1'b0;
      end
      if (desc_pending_q && desc_rd_ready_i) begin
        desc_out_q <= 1'b1;
      end else if (desc_return_valid_i) begin
        desc_out_q <= 1'b0;
      end

      if (cell_issue) begin
        cell_pending_q      <= 1'b1;
        cell_rd_q.addr      <= issue_addr;
        cell_rd_q.chain_end <= chain_last(issue_depth, target_chain, desc_q.cells);
        cell_rd_q.keep      <= 1'b1;
        cell_rd_q.cls       <= record_q.cls;
      end else if (rd_ready_i) begin
        cell_pending_q <= 1'b0;
      end
      if (cell_pending_q && rd_ready_i) begin
        link_out_q <= 1'b1;
      end else if (rd_link_valid_i) begin
        link_out_q <= 1'b0;
      end
      if (rd_link_valid_i) begin
        data_out_q   <= 1'b1;
        data_index_q <= {walk_depth_q[TargetDepthW-1:0], target_chain};
      end else if (rd_return_valid_i) begin
        data_out_q <= 1'b0;
      end

      // Drop what returns for a request that was given up
      if (abort) begin
        discard_q <= 1'b1;
      end else if (!in_flight) begin
        discard_q <= 1'b0;
      end
    end
  end

  // Keep the last cell read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_index_q <= '0;
    end else if (freeze_valid_i || desc_start) begin
      last_valid_q <= 1'b0;
    end else if (data_arrived) begin
      last_valid_q <= 1'b1;
      last_index_q <= data_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_arrived) begin
      last_data_q <= rd_return_i.data;
    end
  end

  assign rsp_valid_o      = rsp_valid_q;
  assign rsp_o            = rsp_q;
  assign record_o         = record_q;
  assign flags_o          = flags_q;
  assign desc_rd_valid_o  = desc_pending_q;
  assign desc_rd_port_o   = desc_port_rd_q;
  assign desc_rd_handle_o = desc_handle_rd_q;
  assign rd_valid_o       = cell_pending_q;
  assign rd_o             = cell_rd_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic return_unused;
  assign return_unused = rd_return_i.link_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the requests and their answers
  `EVB_ASSERT(OneRequestAtATime, req_valid_i |-> state_q == StateIdle)
  `EVB_ASSERT(AnswerPulse, rsp_valid_o |=> !rsp_valid_o)
  `EVB_ASSERT(ReleaseEndsRequest, released |=> rsp_valid_o && rsp_o.error && rsp_o.data == '0)
  `EVB_ASSERT(DescReadHeld, desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable
                            (desc_rd_port_o) && $stable(desc_rd_handle_o))
  `EVB_ASSERT(CellReadHeld, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_o))
  `EVB_ASSERT(DescReadOfFrozen, desc_start |-> frozen_i)
  `EVB_ASSERT(DescReadHandle, desc_start |=> desc_rd_handle_o == record_o.handle)
  `EVB_ASSERT(CellReadWhileFrozen, cell_issue |-> frozen_i)
  `EVB_ASSERT(CellReadKept, rd_valid_o |-> rd_o.keep)
  `EVB_ASSERT(OneDescRead, desc_start |-> !in_flight)
  `EVB_ASSERT(DescReturnExpected, desc_return_valid_i |-> desc_out_q)
  `EVB_ASSERT(LinkExpected, rd_link_valid_i |-> link_out_q)
  `EVB_ASSERT(DataExpected, rd_return_valid_i |-> data_out_q)
  `EVB_ASSERT(DiscardOnlyBetweenWalks, discard_q |-> state_q == StateIdle || state_q == StateCheck)
  `EVB_ASSERT(DataFollowsLink, rd_link_valid_i |=> rd_return_valid_i)
  `EVB_ASSERT(WalkStaysOnChain,
              state_q == StateWalk && rd_link_valid_i && !at_target |-> !cell_rd_q.chain_end)
  `EVB_ASSERT(WalkNotPastTarget, state_q == StateWalk |-> walk_depth_q <= target_depth_wide)
  `EVB_ASSERT_KNOWN(ControlKnown, {rsp_valid_o, desc_rd_valid_o, rd_valid_o, flags_o, state_q})
  `EVB_ASSERT_KNOWN(ReadKnown, rd_valid_o ? rd_o : '0)

`ifndef SYNTHESIS
  // Count the cycles of the open request
  logic   request_open_q;
  timer_t request_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_open_q <= 1'b0;
      request_age_q  <= '0;
    end else begin
      if (req_valid_i) begin
        request_open_q <= 1'b1;
        request_age_q  <= timer_t'(1);
      end else if (rsp_valid_o) begin
        request_open_q <= 1'b0;
      end else if (request_open_q) begin
        request_age_q <= request_age_q + timer_t'(1);
      end
    end
  end

  // Note whether a descriptor was fetched since the last freeze
  logic fetched_since_freeze_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_since_freeze_q <= 1'b0;
    end else if (freeze_valid_i) begin
      fetched_since_freeze_q <= 1'b0;
    end else if (desc_load) begin
      fetched_since_freeze_q <= 1'b1;
    end
  end

  `EVB_ASSERT(DescCachedSinceFreeze, desc_valid_q |-> fetched_since_freeze_q)
  `EVB_ASSERT(RequestAfterAnswer, req_valid_i |-> !request_open_q || rsp_valid_o)
  `EVB_ASSERT(AnswerOwed, rsp_valid_o |-> request_open_q)
  `EVB_ASSERT(AnswerWithinLimit,
              request_open_q && request_age_q == timer_t'(SpyWaitLimit - 1) |-> rsp_valid_o)
`endif

  // Record the paths through a request
  `EVB_COVER(ForwardWalk, walk_start && forward_q && start_depth != '0)
  `EVB_COVER(BackwardRestart, walk_start && !forward_q)
  `EVB_COVER(CellHit, state_q == StateDispatch && in_range_q && cell_hit_q)
  `EVB_COVER(PortChange, desc_start && desc_valid_q && desc_port_q != req_port)
  `EVB_COVER(LinkError, state_q == StateWalk && rd_link_valid_i && !at_target && link_broken)
  `EVB_COVER(DataError, data_arrived && rd_return_i.data_error)
  `EVB_COVER(LimitReached, timed_out)
  `EVB_COVER(RequestWhileNotFrozen, refuse_request)
  `EVB_COVER(ReleaseInCheck, released && state_q == StateCheck)
  `EVB_COVER(ReleaseInFetch, released && state_q == StateFetch)
  `EVB_COVER(ReleaseInWalk, released && state_q == StateWalk)
  `EVB_COVER(ReleaseOnCachedCell, released && state_q == StateAnswer)

endmodule
