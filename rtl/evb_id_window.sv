// Header ID window

`include "evb_assert.svh"

module evb_id_window
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Configuration
    input logic                        data_mode_i,
    input id_window_t                  window_i,
    input port_mask_t [NumClasses-1:0] class_ports_i,

    // Header in the RAM wait and compare stages
    input event_id_t fetch_id_i,
    input event_id_t compare_id_i,
    input port_t     compare_port_i,
    input class_t    compare_cls_i,

    // Header in the decide stage
    input logic     header_valid_i,
    // The length and BCID of the header are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input hdr_req_t header_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     header_expected_i,
    input logic     header_hit_i,

    // Accept in the decide stage
    input logic accept_moves_i,
    input logic accept_processed_i,

    // Newest ID from the watermarks
    input id_reg_t newest_i,

    // Verdicts for a header that reaches the window check
    output logic agree_wait_o,
    output logic out_of_window_o,
    output logic header_moves_o,

    // Wake count, and the count a header waiting for agreement is answered with
    output wake_count_t wake_count_o,
    output wake_count_t wait_wake_count_o
);

  localparam int unsigned HalfW = EventIdW / 2;

  // Header against the newest ID
  typedef struct packed {
    logic newer;
    logic beyond;
    logic distant;
  } newest_flags_t;

  // Header against the candidate
  typedef struct packed {
    logic confirms;
    logic same;
    logic reached;
  } mark_flags_t;

  // Compare stage
  event_id_t below_q;
  event_id_t above_q;
  logic compare_single;
  newest_flags_t newest_flags_q;
  newest_flags_t header_newest_flags_q;
  mark_flags_t candidate_flags_q;
  mark_flags_t header_mark_flags_q;

  // Decide stage
  newest_flags_t to_newest;
  mark_flags_t to_candidate;
  logic confirm;
  logic same;
  logic agree_wait;
  logic out_of_window;
  logic checked;
  logic judged;
  logic moved;
  logic confirmed;
  logic replaced;
  logic forgotten;
  logic stale;
  logic wait_change;
  logic newest_set;
  logic [1:0] wake_step;

  // State
  id_mark_t candidate_d;
  id_mark_t candidate_q;
  logic newest_from_header_q;
  logic candidate_from_header_q;
  wake_count_t wake_count_d;
  wake_count_t wake_count_q;

  // Subtract by halves with a carry select
  // The compare stage holds a 32-bit subtract and its test, so the upper half is formed for
  // both borrows of the lower half and picked late to keep the chain short.
  function automatic event_id_t difference(event_id_t first, event_id_t second);
    logic [HalfW:0] low;
    logic [EventIdW-HalfW-1:0] high_plain;
    logic [EventIdW-HalfW-1:0] high_borrow;
    low = {1'b0, first[HalfW-1:0]} - {1'b0, second[HalfW-1:0]};
    high_plain = first[EventIdW-1:HalfW] + ~second[EventIdW-1:HalfW] + 1'b1;
    high_borrow = first[EventIdW-1:HalfW] + ~second[EventIdW-1:HalfW];
    return {low[HalfW] ? high_borrow : high_plain, low[HalfW-1:0]};
  endfunction

  // Add by halves with a carry select
  function automatic event_id_t total(event_id_t first, event_id_t second);
    logic [HalfW:0] low;
    logic [EventIdW-HalfW-1:0] high_plain;
    logic [EventIdW-HalfW-1:0] high_carry;
    low = {1'b0, first[HalfW-1:0]} + {1'b0, second[HalfW-1:0]};
    high_plain = first[EventIdW-1:HalfW] + second[EventIdW-1:HalfW];
    high_carry = first[EventIdW-1:HalfW] + second[EventIdW-1:HalfW] + 1'b1;
    return {low[HalfW] ? high_carry : high_plain, low[HalfW-1:0]};
  endfunction

  // First ID newer than the second
  // The zero test compares the operands rather than the difference, so it runs beside the
  // carry chain and not after it.
  function automatic logic newer_than(event_id_t first, event_id_t second);
    event_id_t distance;
    distance = difference(first, second);
    return !distance[EventIdW-1] && (first != second);
  endfunction

  // Exactly one port in the mask
  function automatic logic one_port(port_mask_t ports);
    return (ports != '0) && ((ports & (ports - 1'b1)) == '0);
  endfunction

  // Compare a header ID with the newest ID
  function automatic newest_flags_t against_newest(event_id_t id, event_id_t below,
                                                   event_id_t newest);
    newest_flags_t flags;
    event_id_t ahead;
    ahead = difference(id, newest);
    flags.newer = newer_than(id, newest);
    flags.beyond = flags.newer && newer_than(below, newest);
    flags.distant = !ahead[EventIdW-1] && ahead[EventIdW-2] &&
        (id[EventIdW-3:0] != newest[EventIdW-3:0]);
    return flags;
  endfunction

  // Compare a header ID and port with a marked ID and port
  function automatic mark_flags_t against_mark(event_id_t id, event_id_t below, event_id_t above,
                                               port_t port, logic single, event_id_t mark,
                                               port_t mark_port);
    mark_flags_t flags;
    event_id_t ahead;
    logic newer_than_window;
    logic older_than_window;
    ahead = difference(id, mark);
    newer_than_window = newer_than(below, mark);
    older_than_window = newer_than(mark, above);
    if (port != mark_port) begin
      flags.confirms = !newer_than_window && !older_than_window;
    end else begin
      flags.confirms = single && newer_than(id, mark) && !newer_than_window;
    end
    flags.same = (id == mark) && (port == mark_port);
    flags.reached = !(ahead[EventIdW-1] && (id[EventIdW-2:0] != mark[EventIdW-2:0]));
    return flags;
  endfunction

  // Shift the header ID by the window a stage early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
      above_q <= '0;
    end else begin
      below_q <= difference(fetch_id_i, event_id_t'(window_i));
      above_q <= total(fetch_id_i, event_id_t'(window_i));
    end
  end

  // Compare against the registers and against the header decided in the same cycle
  // The decide of this cycle can move the newest ID to its header or make that header the
  // candidate, so the next decide picks the flags of whichever value it finds.
  assign compare_single = one_port(class_ports_i[compare_cls_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_flags_q <= '0;
      header_newest_flags_q <= '0;
      candidate_flags_q <= '0;
      header_mark_flags_q <= '0;
    end else begin
      newest_flags_q <= against_newest(compare_id_i, below_q, newest_i.id);
      header_newest_flags_q <= against_newest(compare_id_i, below_q, header_i.event_id);
      candidate_flags_q <= against_mark(
          compare_id_i,
          below_q,
          above_q,
          compare_port_i,
          compare_single,
          candidate_q.id,
          candidate_q.port
      );
      header_mark_flags_q <= against_mark(
          compare_id_i,
          below_q,
          above_q,
          compare_port_i,
          compare_single,
          header_i.event_id,
          header_i.port
      );
    end
  end

  // Select the forwarded flags
  assign to_newest = newest_from_header_q ? header_newest_flags_q : newest_flags_q;
  assign to_candidate = candidate_from_header_q ? header_mark_flags_q : candidate_flags_q;

  // Judge the header
  assign confirm = candidate_q.valid && to_candidate.confirms;
  assign same = candidate_q.valid && to_candidate.same;
  assign agree_wait = !newest_i.valid && !confirm && !header_i.wait_expired;
  assign out_of_window = newest_i.valid && (to_newest.distant || (to_newest.beyond && !confirm));

  assign checked = header_valid_i && data_mode_i && header_expected_i && !header_hit_i;
  assign judged = header_valid_i && data_mode_i && header_expected_i &&
      (header_hit_i || (!agree_wait && !out_of_window));
  assign moved = judged && (!newest_i.valid || to_newest.newer);
  assign confirmed = checked && confirm && !out_of_window;
  assign replaced = checked && (agree_wait || out_of_window);
  assign forgotten = moved && to_candidate.reached;

  // Forget a candidate that an accept has reached
  // In data-driven mode only headers move the newest ID, and they forget the candidate as
  // they move it. Accepts of trigger-driven mode are caught a cycle later.
  assign stale = candidate_q.valid && newest_i.valid && !id_newer(candidate_q.id, newest_i.id);

  // Update the candidate
  always_comb begin
    candidate_d = candidate_q;
    if (replaced) begin
      candidate_d = '{valid: 1'b1, port: header_i.port, id: header_i.event_id};
    end else if (confirmed || forgotten || stale) begin
      candidate_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      newest_from_header_q <= 1'b0;
      candidate_from_header_q <= 1'b0;
    end else if (clear_i) begin
      candidate_q <= '0;
      newest_from_header_q <= 1'b0;
      candidate_from_header_q <= 1'b0;
    end else begin
      candidate_q <= candidate_d;
      newest_from_header_q <= moved;
      candidate_from_header_q <= replaced;
    end
  end

  // Count the wake-ups of held headers
  assign wait_change = checked && agree_wait && !same;
  assign newest_set  = !newest_i.valid && (moved || accept_moves_i);

  // Add the late step by a select among sums taken from the register
  assign wake_step   = 2'(accept_processed_i) + 2'(wait_change) + 2'(newest_set);

  always_comb begin
    case (wake_step)
      2'd0: wake_count_d = wake_count_q;
      2'd1: wake_count_d = wake_count_q + wake_count_t'(1);
      2'd2: wake_count_d = wake_count_q + wake_count_t'(2);
      default: wake_count_d = wake_count_q + wake_count_t'(3);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_count_q <= '0;
    end else begin
      wake_count_q <= wake_count_d;
    end
  end

  assign agree_wait_o = agree_wait;
  assign out_of_window_o = out_of_window;
  assign header_moves_o = judged;
  assign wake_count_o = wake_count_q;
  assign wait_wake_count_o = same ? wake_count_q : wake_count_q + 1'b1;

  // Flags from the current values, to check the forwarding
  newest_flags_t newest_now;
  mark_flags_t candidate_now;
  event_id_t step;

  assign newest_now = against_newest(
      header_i.event_id, header_i.event_id - event_id_t'(window_i), newest_i.id
  );
  assign candidate_now = against_mark(
      header_i.event_id,
      header_i.event_id - event_id_t'(window_i),
      header_i.event_id + event_id_t'(window_i),
      header_i.port,
      one_port(
          class_ports_i[header_i.cls]
      ),
      candidate_q.id,
      candidate_q.port
  );
  assign step = header_i.event_id - newest_i.id;

  // Accepts of trigger-driven mode move the newest ID without forwarding, so the flags against
  // it hold only in data-driven mode.
  `EVB_ASSERT(NewestFlagsInTime, data_mode_i && $past(data_mode_i)
                                 && header_valid_i && newest_i.valid |-> to_newest == newest_now)
  `EVB_ASSERT(CandidateFlagsInTime,
              header_valid_i && candidate_q.valid |-> to_candidate == candidate_now)

  // The newest ID follows the headers in data-driven mode
  `EVB_ASSERT(NewestTakesHeader, newest_from_header_q |-> newest_i.valid && newest_i.id == $past
                                 (header_i.event_id))
  `EVB_ASSERT(NewestHeld, data_mode_i && $past(data_mode_i) && !$past(clear_i)
                          && !newest_from_header_q |-> newest_i == $past(newest_i))

  // Window invariants of data-driven mode
  `EVB_ASSERT(CandidateAhead, data_mode_i && $past(data_mode_i)
                              && candidate_q.valid && newest_i.valid |-> id_newer(candidate_q.id,
                                                                                  newest_i.id))
  `EVB_ASSERT(StepWithinWindow,
              checked && moved && newest_i.valid && !confirm |-> step <= event_id_t'(window_i))
  `EVB_ASSERT(StepNeverDistant, checked && moved && newest_i.valid |-> step <= event_id_t'(1 << 30))
  `EVB_ASSERT(WaitOnlyWithoutNewest, replaced && agree_wait |-> !newest_i.valid)
  `EVB_ASSERT(OutOfWindowMovesNothing, replaced |-> !judged && !moved)

  `EVB_COVER(OutOfWindow, checked && out_of_window)
  `EVB_COVER(DistantWithConfirm, checked && newest_i.valid && to_newest.distant && confirm)
  `EVB_COVER(ConfirmSameId, confirmed && header_i.event_id == candidate_q.id)
  `EVB_COVER(ConfirmNewerId, confirmed && id_newer(header_i.event_id, candidate_q.id))
  `EVB_COVER(ConfirmOwnPort, confirmed && header_i.port == candidate_q.port)
  `EVB_COVER(Agreement, confirmed && !newest_i.valid)
  `EVB_COVER(AgreementByExpiry, checked && !newest_i.valid && !confirm && header_i.wait_expired)
  `EVB_COVER(WaitReplaced, wait_change && candidate_q.valid)
  `EVB_COVER(WaitRepeated, checked && agree_wait && same)
  `EVB_COVER(AcceptSetsNewest, newest_set && accept_moves_i)
  `EVB_COVER(CandidateForgotten, forgotten && candidate_q.valid && !confirmed)
  `EVB_COVER(NewestForwarded, header_valid_i && newest_from_header_q)
  `EVB_COVER(CandidateForwarded, header_valid_i && candidate_from_header_q)

endmodule
