// Event table accept queue

`include "evb_assert.svh"

module evb_accept_queue
  import evb_pkg::*;
  import evb_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Accept slot
    input  logic       trig_valid_i,
    input  trig_word_t trig_i,
    output logic       trig_ready_o,

    // Tag row read
    output logic      issue_valid_o,
    output event_id_t issue_id_o,

    // RAM wait and compare stages
    output event_id_t fetch_id_o,
    output event_id_t compare_id_o,

    // Decide stage
    output logic       decide_valid_o,
    output trig_word_t decide_o,
    input  logic       wait_i,
    input  logic       processed_i,

    // No accept buffered or in the stages
    output logic idle_o
);

  typedef struct packed {
    logic       valid;
    trig_word_t trig;
  } trig_stage_t;

  trig_word_t [AcceptSlots-1:0] buffer_q;
  logic [AcceptSlotW-1:0] head_q;
  logic [AcceptSlotW-1:0] tail_q;
  logic [AcceptCountW-1:0] count_q;
  logic [AcceptCountW-1:0] issued_q;
  logic [AcceptCountW-1:0] issued;
  logic [AcceptCountW-1:0] unissued;
  logic squash_q;
  logic push;
  trig_word_t issue;
  trig_stage_t stage_2_q;
  trig_stage_t stage_3_q;
  trig_stage_t stage_4_q;

  // Issue from the buffer, else straight from the slot
  assign trig_ready_o = active_i && (count_q < AcceptCountW'(AcceptSlots));
  assign push = trig_valid_i && trig_ready_o;
  assign issued = squash_q ? '0 : issued_q;
  assign unissued = count_q - issued;
  assign issue_valid_o = (unissued != '0) || push;
  assign issue = (unissued != '0) ? buffer_q[head_q+AcceptSlotW'(issued)] : trig_i;

  // Entries leave when decided, and a waiting one squashes the stages behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      issued_q <= '0;
      squash_q <= 1'b0;
      stage_2_q <= '0;
      stage_3_q <= '0;
      stage_4_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (processed_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q   <= count_q + AcceptCountW'(push) - AcceptCountW'(processed_i);
      issued_q  <= issued + AcceptCountW'(issue_valid_o) - AcceptCountW'(processed_i);
      squash_q  <= wait_i;
      stage_2_q <= '{valid: issue_valid_o, trig: issue};
      stage_3_q <= '{valid: stage_2_q.valid && !squash_q, trig: stage_2_q.trig};
      stage_4_q <= '{valid: stage_3_q.valid && !squash_q, trig: stage_3_q.trig};
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buffer_q[tail_q] <= trig_i;
    end
  end

  assign issue_id_o = issue.event_id;
  assign fetch_id_o = stage_2_q.trig.event_id;
  assign compare_id_o = stage_3_q.trig.event_id;
  assign decide_valid_o = stage_4_q.valid && !squash_q;
  assign decide_o = stage_4_q.trig;
  assign idle_o = count_q == '0;

  `EVB_ASSERT(AcceptBufferBound, count_q <= AcceptCountW'(AcceptSlots))
  `EVB_ASSERT(AcceptIssuedBound, issued_q <= count_q)
  `EVB_ASSERT(TrigHeld, trig_valid_i && !trig_ready_o |=> trig_valid_i && $stable(trig_i))
  `EVB_ASSERT(DecidedWasBuffered, processed_i |-> decide_valid_o && count_q != '0)
  `EVB_ASSERT(TakenNotIdle, push |=> !idle_o)
  `EVB_ASSERT(IdleNothingDecided, idle_o |-> !decide_valid_o)

endmodule
