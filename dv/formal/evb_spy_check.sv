// Spy reader checks

`include "evb_formal.svh"

module evb_spy_check
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Freeze and register reads
    input logic       freeze_valid_i,
    input event_rec_t freeze_i,
    input logic       frozen_i,
    input logic       req_valid_i,
    input spy_req_t   req_i,
    input logic       rsp_valid_o,
    input spy_rsp_t   rsp_o,

    // Descriptor reads
    input logic    desc_rd_valid_o,
    input port_t   desc_rd_port_o,
    input handle_t desc_rd_handle_o,
    input logic    desc_rd_ready_i,
    input logic    desc_return_valid_i,
    input desc_t   desc_return_i,

    // Cell reads
    input logic       rd_valid_o,
    input cell_read_t rd_o,
    input logic       rd_ready_i,
    input logic       rd_link_valid_i,
    input logic       rd_return_valid_i,

    // Request state, timer and cached descriptor of the reader
    input logic  [                     2:0] state_i,
    input logic  [$clog2(SpyWaitLimit)-1:0] timer_i,
    input logic                             desc_valid_i,
    input port_t                            desc_port_i,
    input desc_t                            desc_i,
    input logic                             in_range_i
);

  localparam int unsigned DescDelay = 3;
  localparam int unsigned LinkDelay = 5;
  localparam int unsigned DataDelay = 6;
  localparam int unsigned AgeW = $clog2(SpyWaitLimit);
  localparam logic [AgeW-1:0] AgeLimit = AgeW'(SpyWaitLimit - 1);

  // States of the reader
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateLookup = 3'd3;
  localparam logic [2:0] StateDispatch = 3'd4;

  typedef struct packed {
    logic  valid;
    logic  fresh;
    port_t port;
  } desc_grant_t;

  // Open request
  logic                        open_q;
  logic        [     AgeW-1:0] age_q;
  spy_req_t                    req_q;
  logic                        serving_q;
  logic                        port_in_range;
  logic                        port_matches;
  logic                        word_below_shadow;

  // Frozen event
  handle_t                     handle_q;
  class_t                      cls_q;

  // Reads issued and granted
  logic                        cell_waiting_q;
  logic                        desc_waiting_q;
  logic                        cell_issue;
  logic                        desc_issue;
  logic                        cell_grant;
  logic                        desc_grant;
  logic                        desc_fresh_q;
  desc_grant_t                 desc_granted;
  desc_grant_t [DescDelay-1:0] desc_grants_q;
  logic        [DataDelay-1:0] cell_grants_q;

  // Last descriptor returned
  logic                        shadow_valid_q;
  port_t                       shadow_port_q;
  length_t                     shadow_stored_q;

  // Follow the open request and its age. A request is served while the event
  // it was taken for stays frozen, and a release or a new freeze ends that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      age_q     <= '0;
      req_q     <= '0;
      serving_q <= 1'b0;
    end else if (req_valid_i) begin
      open_q    <= 1'b1;
      age_q     <= AgeW'(1);
      req_q     <= req_i;
      serving_q <= frozen_i && !freeze_valid_i;
    end else begin
      if (rsp_valid_o) begin
        open_q <= 1'b0;
      end else if (open_q && (age_q != AgeLimit)) begin
        age_q <= age_q + 1'b1;
      end
      if (rsp_valid_o || freeze_valid_i || !frozen_i) begin
        serving_q <= 1'b0;
      end
    end
  end

  if (NumPorts >= (1 << SpySelectW)) begin : gen_all_ports
    assign port_in_range = 1'b1;
  end else begin : gen_some_ports
    assign port_in_range = req_q.port < SpySelectW'(NumPorts);
  end

  assign port_matches = port_in_range && (desc_rd_port_o == port_t'(req_q.port));
  assign word_below_shadow = shadow_valid_q && port_in_range &&
      (shadow_port_q == port_t'(req_q.port)) &&
      ({1'b0, req_q.word} < (SpyWordW + 1)'(shadow_stored_q));

  // Keep the handle and class of the last freeze
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handle_q <= '0;
      cls_q    <= '0;
    end else if (freeze_valid_i) begin
      handle_q <= freeze_i.handle;
      cls_q    <= freeze_i.cls;
    end
  end

  // Tell new reads from held ones
  assign cell_issue = rd_valid_o && !cell_waiting_q;
  assign desc_issue = desc_rd_valid_o && !desc_waiting_q;
  assign cell_grant = rd_valid_o && rd_ready_i;
  assign desc_grant = desc_rd_valid_o && desc_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_waiting_q <= 1'b0;
      desc_waiting_q <= 1'b0;
      desc_fresh_q   <= 1'b0;
    end else begin
      cell_waiting_q <= rd_valid_o && !rd_ready_i;
      desc_waiting_q <= desc_rd_valid_o && !desc_rd_ready_i;
      if (freeze_valid_i) begin
        desc_fresh_q <= 1'b0;
      end else if (desc_issue) begin
        desc_fresh_q <= 1'b1;
      end
    end
  end

  // Follow the granted reads to their returns. Mark the descriptor reads in
  // flight stale at a freeze, because they name the handle of the event before.
  assign desc_granted.valid = desc_grant;
  assign desc_granted.fresh = desc_grant && (desc_issue || desc_fresh_q) && !freeze_valid_i;
  assign desc_granted.port  = desc_rd_port_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_grants_q <= '0;
      cell_grants_q <= '0;
    end else begin
      desc_grants_q <= {desc_grants_q[DescDelay-2:0], desc_granted};
      if (freeze_valid_i) begin
        for (int unsigned d = 1; d < DescDelay; d++) begin
          desc_grants_q[d].fresh <= 1'b0;
        end
      end
      cell_grants_q <= {cell_grants_q[DataDelay-2:0], cell_grant};
    end
  end

  // Keep the last descriptor returned for the frozen event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q  <= 1'b0;
      shadow_port_q   <= '0;
      shadow_stored_q <= '0;
    end else if (freeze_valid_i) begin
      shadow_valid_q <= 1'b0;
    end else if (desc_return_valid_i) begin
      shadow_valid_q  <= desc_grants_q[DescDelay-1].fresh;
      shadow_port_q   <= desc_grants_q[DescDelay-1].port;
      shadow_stored_q <= desc_return_i.stored_words;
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

  // Take one request at a time, and return each read after its fixed delay
  `EVB_PROVE_ASSUME(OneRequestAtATime, !req_valid_i || !open_q || rsp_valid_o)
  `EVB_PROVE_ASSUME(DescReturnAfterGrant, desc_return_valid_i == desc_grants_q[DescDelay-1].valid)
  `EVB_PROVE_ASSUME(LinkAfterGrant, rd_link_valid_i == cell_grants_q[LinkDelay-1])
  `EVB_PROVE_ASSUME(DataAfterGrant, rd_return_valid_i == cell_grants_q[DataDelay-1])

`ifndef FORMAL
  // Check the return delays in simulation, because the properties rest on them
  `EVB_ASSERT(DescReturnDelay, desc_return_valid_i == desc_grants_q[DescDelay-1].valid)
  `EVB_ASSERT(LinkReturnDelay, rd_link_valid_i == cell_grants_q[LinkDelay-1])
  `EVB_ASSERT(DataReturnDelay, rd_return_valid_i == cell_grants_q[DataDelay-1])
`endif

  // Check that each request is answered once, within the wait limit
  `EVB_PROVE(AnswerOwed, !rsp_valid_o || open_q)
  `EVB_PROVE(AnswerWithinLimit, !open_q || (age_q != AgeLimit) || rsp_valid_o)
  `EVB_PROVE(AnswerOkOnlyFrozen, !rsp_valid_o || rsp_o.error || serving_q)
  `EVB_PROVE(ErrorReadsZero, !rsp_valid_o || !rsp_o.error || (rsp_o.data == '0))

  // Check that reads issue only for a request taken while an event was frozen
  `EVB_PROVE(CellReadOnlyServing, !cell_issue || serving_q)
  `EVB_PROVE(DescReadOnlyServing, !desc_issue || serving_q)
  `EVB_PROVE(CellReadKept, !rd_valid_o || rd_o.keep)
  `EVB_PROVE(CellReadOfFrozen, !cell_issue || (rd_o.cls == cls_q))
  `EVB_PROVE(DescReadOfFrozen, !desc_issue || ((desc_rd_handle_o == handle_q) && port_matches))

  // Check that a word is answered only below the stored words of its descriptor
  `EVB_PROVE(DataWithinStored,
             !rsp_valid_o || rsp_o.error || (req_q.op != SpyOpData) || word_below_shadow)

  // Tie the reader's state to the open request, so that the proof is inductive
  logic after_lookup;
  logic word_in_range;
  logic shadow_matches;
  logic desc_of_request;

  assign after_lookup = state_i > StateDispatch;
  assign word_in_range = {1'b0, req_q.word} < (SpyWordW + 1)'(desc_i.stored_words);
  assign shadow_matches = shadow_valid_q && (shadow_port_q == desc_port_i) &&
      (shadow_stored_q == desc_i.stored_words);
  assign desc_of_request = desc_valid_i && port_in_range && (desc_port_i == port_t'(req_q.port));

  `EVB_PROVE(IdleWhenClosed, open_q || (state_i == StateIdle))
  `EVB_PROVE(BusyUntilAnswer, !open_q || rsp_valid_o || (state_i != StateIdle))
  `EVB_PROVE(TimerFollowsAge, !open_q || (timer_i == age_q))
  `EVB_PROVE(DescMatchesShadow, !desc_valid_i || shadow_matches)
  `EVB_PROVE(DescOfRequest, (state_i < StateLookup) || desc_of_request)
  `EVB_PROVE(RangeOfRequest, (state_i < StateDispatch) || !in_range_i || word_in_range)
  `EVB_PROVE(WalkInRange, !after_lookup || in_range_i)

  // Reach a word read through a walk, and one answered from the last cell
  `EVB_PROVE_COVER(CoverWordAnswered, rsp_valid_o && !rsp_o.error && (req_q.op == SpyOpData))
  `EVB_PROVE_COVER(CoverLastCellReused,
                   rsp_valid_o && !rsp_o.error && (req_q.op == SpyOpData) && (age_q < AgeW'(6)))

endmodule
