// Header ID window checks

`include "evb_formal.svh"

module evb_id_window_check
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        data_mode_i,
    input id_window_t                  window_i,
    input port_mask_t [NumClasses-1:0] class_ports_i,
    input event_id_t                   fetch_id_i,
    input event_id_t                   compare_id_i,
    input port_t                       compare_port_i,
    input class_t                      compare_cls_i,
    input logic                        header_valid_i,
    input hdr_req_t                    header_i,
    input logic                        header_expected_i,
    input logic                        header_hit_i,
    input logic                        accept_moves_i,
    input logic                        accept_processed_i,
    input id_reg_t                     newest_i,
    input logic                        agree_wait_o,
    input logic                        out_of_window_o,
    input logic                        header_moves_o,
    input id_mark_t                    candidate_q,
    input logic                        confirm,
    input logic                        newest_from_header_q,
    input logic                        candidate_from_header_q
);

  localparam event_id_t JumpLimit = event_id_t'(1) << 30;

  typedef struct packed {
    logic                        data_mode;
    id_window_t                  window;
    port_mask_t [NumClasses-1:0] class_ports;
  } window_cfg_t;

  // Decide of the previous cycle
  typedef struct packed {
    logic      data_mode;
    logic      unchecked;
    logic      reaches;
    logic      confirms;
    logic      rtl_confirm;
    logic      outside;
    logic      judged;
    logic      accept_moves;
    event_id_t header_id;
    port_t     header_port;
    event_id_t window;
    id_reg_t   newest;
  } decide_t;

  window_cfg_t cfg;
  window_cfg_t cfg_1_q;
  window_cfg_t cfg_2_q;
  logic cfg_held;
  logic window_valid;
  logic [1:0] age_q;
  logic [2:0] clear_history_q;
  logic accepts_seen_q;
  logic quiet;

  event_id_t window;
  event_id_t step;
  event_id_t from_candidate;
  event_id_t to_candidate;
  logic single;
  logic reaches;
  logic confirms;
  logic distant;
  logic beyond;
  logic outside;
  logic waits;
  logic judged;

  id_mark_t reference_q;
  id_mark_t reference;
  id_mark_t candidate;
  decide_t previous_q;
  decide_t current;
  event_id_t moved_by;
  id_reg_t newest_expected;

  // Distance of 1 to limit, so the first ID is newer
  function automatic logic ahead_within(event_id_t distance, event_id_t limit);
    return (distance != '0) && (distance <= limit);
  endfunction

  function automatic logic one_port(port_mask_t ports);
    return $countones(ports) == 1;
  endfunction

  // Drop a candidate that the newest ID has reached or passed
  function automatic id_mark_t unreached(id_mark_t mark, id_reg_t newest);
    id_mark_t result;
    result = mark;
    if (mark.valid && newest.valid && !id_newer(mark.id, newest.id)) begin
      result.valid = 1'b0;
    end
    return result;
  endfunction

  // Collect the configuration the window reads
  assign cfg = '{data_mode: data_mode_i, window: window_i, class_ports: class_ports_i};
  assign cfg_held = (cfg == cfg_1_q) && (cfg_1_q == cfg_2_q);
  assign window_valid = (window_i != '0) && (window_i <= id_window_t'(IdWindowMax));
  assign window = event_id_t'(window_i);

  // Keep the recent configuration, run starts and age
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_1_q <= '0;
      cfg_2_q <= '0;
      age_q <= '0;
      clear_history_q <= '0;
      accepts_seen_q <= 1'b0;
    end else begin
      cfg_1_q <= cfg;
      cfg_2_q <= cfg_1_q;
      age_q <= (age_q == 2'd3) ? age_q : age_q + 2'd1;
      clear_history_q <= {clear_history_q[1:0], clear_i};
      accepts_seen_q <= accepts_seen_q || accept_moves_i;
    end
  end

  // A header decided with its whole pipeline inside one run and one configuration
  assign quiet = (age_q == 2'd3) && (clear_history_q == '0) && !clear_i && cfg_held && window_valid;

  // Judge the header by the rules of the window
  assign step = header_i.event_id - newest_i.id;
  assign from_candidate = header_i.event_id - reference.id;
  assign to_candidate = reference.id - header_i.event_id;
  assign single = one_port(class_ports_i[header_i.cls]);

  always_comb begin
    reaches  = header_valid_i && data_mode_i && header_expected_i && !header_hit_i;
    confirms = 1'b0;
    if (reference.valid) begin
      if (header_i.port != reference.port) begin
        confirms = (from_candidate <= window) || (to_candidate <= window);
      end else begin
        confirms = single && ahead_within(from_candidate, window);
      end
    end
    distant = newest_i.valid && !step[EventIdW-1] && (step > JumpLimit);
    beyond = newest_i.valid && !step[EventIdW-1] && (step > window);
    outside = reaches && (distant || (beyond && !confirms));
    waits = reaches && !newest_i.valid && !confirms && !header_i.wait_expired;
    judged = header_valid_i && data_mode_i && header_expected_i &&
        (header_hit_i || (!outside && !waits));
  end

  // Follow the jump candidate
  assign reference = unreached(reference_q, newest_i);
  assign candidate = unreached(candidate_q, newest_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
    end else if (clear_i) begin
      reference_q <= '0;
    end else if (outside || waits) begin
      reference_q <= '{valid: 1'b1, port: header_i.port, id: header_i.event_id};
    end else if (reaches && confirms) begin
      reference_q <= '0;
    end else begin
      reference_q <= reference;
    end
  end

  // Keep the decide of this cycle for the newest ID of the next
  assign current = '{
          data_mode: data_mode_i,
          unchecked: clear_i || !quiet,
          reaches: reaches,
          confirms: confirms,
          rtl_confirm: confirm,
          outside: outside,
          judged: judged,
          accept_moves: accept_moves_i,
          header_id: header_i.event_id,
          header_port: header_i.port,
          window: window,
          newest: newest_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '{unchecked: 1'b1, default: '0};
    end else begin
      previous_q <= current;
    end
  end

  assign moved_by = newest_i.id - previous_q.newest.id;

  always_comb begin
    newest_expected = previous_q.newest;
    if (!previous_q.newest.valid || id_newer(previous_q.header_id, previous_q.newest.id)) begin
      newest_expected = '{valid: 1'b1, id: previous_q.header_id};
    end
  end

  // Move the header down the lane stages
  event_id_t fetch_id_q;
  event_id_t compare_id_q;
  port_t compare_port_q;
  class_t compare_cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_id_q <= '0;
      compare_id_q <= '0;
      compare_port_q <= '0;
      compare_cls_q <= '0;
    end else begin
      fetch_id_q <= fetch_id_i;
      compare_id_q <= compare_id_i;
      compare_port_q <= compare_port_i;
      compare_cls_q <= compare_cls_i;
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

  // Feed the newest ID register from the window as the lane does
  (* anyseq *)event_id_t accept_id;
  id_reg_t   newest_register;

  evb_watermarks #(
      .NumSeen(1),
      .NumWatermarkSources(1)
  ) u_newest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .seen_valid_i      (data_mode_i ? header_moves_o : accept_moves_i),
      .seen_id_i         (data_mode_i ? header_i.event_id : accept_id),
      .processed_valid_i (1'b0),
      .processed_id_i    ('0),
      .accepted_valid_i  (1'b0),
      .accepted_cls_i    ('0),
      .accepted_id_i     ('0),
      .opened_valid_i    (1'b0),
      .opened_cls_i      ('0),
      .opened_id_i       ('0),
      .closed_valid_i    ('0),
      .closed_cls_i      ('0),
      .closed_id_i       ('0),
      .watermark_o       (),
      .newest_open_o     (),
      .newest_accepted_o (),
      .newest_processed_o(),
      .newest_o          (newest_register),
      .expire_quarters_o ()
  );
`endif

  // Name the terms of the properties
  logic lane_stages;
  logic hit_not_ahead;
  logic expected_by_class;
  logic step_checked;
  logic step_moved;
  logic step_bounded;
  logic step_within_window;
  logic held_unless_judged;
  logic takes_judged;
  logic held_in_trigger_mode;
  logic window_checked;
  logic own_port_confirm;
  logic candidate_by_rule;
  logic confirmed_cleared;
  logic candidate_forward;
  logic wide_jump;

  always_comb begin
    lane_stages = (compare_id_i == fetch_id_q) && (header_i.event_id == compare_id_q) &&
        (header_i.port == compare_port_q) && (header_i.cls == compare_cls_q);
    hit_not_ahead = !header_hit_i || (newest_i.valid && !id_newer(header_i.event_id, newest_i.id));
    expected_by_class = header_hit_i ||
        (header_expected_i == class_ports_i[header_i.cls][header_i.port]);

    step_checked = !previous_q.unchecked && previous_q.data_mode && previous_q.newest.valid;
    step_moved = newest_i.id != previous_q.newest.id;
    step_bounded = !step_checked || !step_moved || ahead_within(moved_by, JumpLimit);
    step_within_window = !step_checked || !step_moved || previous_q.confirms ||
        (moved_by <= previous_q.window);
    wide_jump = step_checked && (moved_by > previous_q.window) && ahead_within(moved_by, JumpLimit);

    held_unless_judged = previous_q.unchecked || !previous_q.data_mode || previous_q.judged ||
        (newest_i == previous_q.newest);
    takes_judged = previous_q.unchecked || !previous_q.data_mode || !previous_q.judged ||
        (newest_i == newest_expected);
    held_in_trigger_mode = previous_q.unchecked || previous_q.data_mode ||
        previous_q.accept_moves || (newest_i == previous_q.newest);

    window_checked = reaches && quiet;
    own_port_confirm = !window_checked || !candidate_q.valid || !confirm ||
        (header_i.port != candidate_q.port) ||
        (single && ahead_within(header_i.event_id - candidate_q.id, window));
    confirmed_cleared = previous_q.unchecked || !previous_q.reaches || !previous_q.rtl_confirm ||
        previous_q.outside || !candidate_q.valid;
    candidate_forward = !candidate_from_header_q || (candidate_q.valid &&
        (candidate_q.port == previous_q.header_port) && (candidate_q.id == previous_q.header_id));
    candidate_by_rule = (candidate.valid == reference.valid) &&
        (!reference.valid || (candidate == reference));
  end

  `EVB_PROVE_ASSUME(NewestFromRegister, newest_i == newest_register)
  `EVB_PROVE_ASSUME(LaneStages, lane_stages)

  // Decide headers only while drained of run starts and configuration loads
  `EVB_PROVE_ASSUME(HeaderQuiet, !header_valid_i || quiet)
  `EVB_PROVE_ASSUME(WindowValid, window_valid)

  // Move the newest ID by accepts in trigger-driven mode only
  `EVB_PROVE_ASSUME(AcceptMovesInTriggerMode, !accept_moves_i || !data_mode_i)
  `EVB_PROVE_ASSUME(AcceptProcessedMoves, data_mode_i || !accept_processed_i || accept_moves_i)

  // An open or remembered event was judged before, so its ID is never ahead
  `EVB_PROVE_ASSUME(HitNotAhead, hit_not_ahead)
  `EVB_PROVE_ASSUME(ExpectedByClassField, expected_by_class)

  // Newest ID steps of data-driven mode
  `EVB_PROVE(NewestStepBounded, step_bounded)
  `EVB_PROVE(NewestStepWithinWindow, step_within_window)

  // Only judged headers move the newest ID in data-driven mode
  `EVB_PROVE(NewestHeldUnlessJudged, held_unless_judged)
  `EVB_PROVE(NewestTakesJudgedHeader, takes_judged)

  // Check in simulation that only accepts move the newest ID in trigger-driven mode
  // The proof feeds the newest ID by the same choice of source as the lane, so there
  // the check could not fail.
`ifndef FORMAL
  `EVB_ASSERT(NewestHeldInTriggerMode, held_in_trigger_mode)
`endif

  // Verdicts of a header that misses the table
  `EVB_PROVE(ConfirmByRule, !window_checked || ((candidate_q.valid && confirm) == confirms))
  `EVB_PROVE(WaitByRule, !window_checked || (agree_wait_o == waits))
  `EVB_PROVE(OutOfWindowByRule, !window_checked || (out_of_window_o == outside))
  `EVB_PROVE(MovesOnlyJudged, !header_valid_i || !quiet || (header_moves_o == judged))
  `EVB_PROVE(OwnPortConfirm, own_port_confirm)

  // Clear the candidate at reset, run start and confirmation, and forget it once reached
  `EVB_PROVE(CandidateClearedAtReset, (age_q != 2'd0) || !candidate_q.valid)
  `EVB_PROVE(CandidateClearedAtRunStart, !clear_history_q[0] || !candidate_q.valid)
  `EVB_PROVE(ConfirmedCandidateCleared, confirmed_cleared)
  `EVB_PROVE(CandidateAhead, !data_mode_i || !previous_q.data_mode || (candidate == candidate_q))
  `EVB_PROVE(CandidateByRule, candidate_by_rule)

  // Forwarded compares name the header decided last
  `EVB_PROVE(NewestForwardIsHeader,
             !newest_from_header_q || (newest_i.valid && (newest_i.id == previous_q.header_id)))
  `EVB_PROVE(CandidateForwardIsHeader, candidate_forward)

  // Reach every verdict
  logic other_port;
  logic jump;
  logic own_port_near;
  logic own_port_refused;
  logic header_newer;

  assign header_newer = id_newer(header_i.event_id, reference.id);
  assign other_port = header_i.port != reference.port;
  assign jump = reaches && beyond && confirms && !distant;
  assign own_port_near = !other_port && ahead_within(from_candidate, window);
  assign own_port_refused = reaches && beyond && reference.valid && !confirms && own_port_near;

  `EVB_PROVE_COVER(CoverBeyondWindow, outside && !distant)
  `EVB_PROVE_COVER(CoverDistantConfirms, outside && distant && confirms)
  `EVB_PROVE_COVER(CoverJumpOtherPortNewer, jump && other_port && header_newer)
  `EVB_PROVE_COVER(CoverJumpOtherPortOlder, jump && other_port && !header_newer)
  `EVB_PROVE_COVER(CoverJumpOwnPort, jump && !other_port)
  `EVB_PROVE_COVER(CoverOwnPortRefused, own_port_refused)
  `EVB_PROVE_COVER(CoverAgreementWait, waits && reference.valid)
  `EVB_PROVE_COVER(CoverAgreement, reaches && !newest_i.valid && confirms)
  `EVB_PROVE_COVER(CoverExpiry, reaches && !newest_i.valid && !confirms && header_i.wait_expired)
  `EVB_PROVE_COVER(CoverCandidateForgotten, reference_q.valid && !reference.valid)
  `EVB_PROVE_COVER(CoverRunStartClears, clear_i && reference.valid)
  `EVB_PROVE_COVER(CoverWideJump, wide_jump)
  `EVB_PROVE_COVER(CoverHeaderRunJump, wide_jump && !accepts_seen_q)

endmodule
