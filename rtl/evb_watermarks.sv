// Event table watermarks

`include "evb_assert.svh"

module evb_watermarks
  import evb_pkg::*;
  import evb_table_pkg::*;
#(
    parameter int unsigned NumSeen = 1,
    parameter int unsigned NumWatermarkSources = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // IDs decided in the lane
    input logic      [NumSeen-1:0] seen_valid_i,
    input event_id_t [NumSeen-1:0] seen_id_i,

    // Advances
    input logic                                processed_valid_i,
    input event_id_t                           processed_id_i,
    input logic                                accepted_valid_i,
    input class_t                              accepted_cls_i,
    input event_id_t                           accepted_id_i,
    input logic                                opened_valid_i,
    input class_t                              opened_cls_i,
    input event_id_t                           opened_id_i,
    input logic      [NumWatermarkSources-1:0] closed_valid_i,
    input class_t    [NumWatermarkSources-1:0] closed_cls_i,
    input event_id_t [NumWatermarkSources-1:0] closed_id_i,

    output id_reg_t [NumClasses-1:0] watermark_o,
    output id_reg_t [NumClasses-1:0] newest_open_o,
    output id_reg_t [NumClasses-1:0] newest_accepted_o,
    output id_reg_t                  newest_processed_o,
    output id_reg_t                  newest_o,

    // Quarters left two and three behind by the newest ID seen
    output quarter_mask_t expire_quarters_o
);

  localparam int unsigned CheckW = ClassW > 0 ? ClassW : 1;

  id_reg_t [NumClasses-1:0] watermark_d;
  id_reg_t [NumClasses-1:0] watermark_q;
  id_reg_t [NumClasses-1:0] newest_open_d;
  id_reg_t [NumClasses-1:0] newest_open_q;
  id_reg_t [NumClasses-1:0] newest_accepted_d;
  id_reg_t [NumClasses-1:0] newest_accepted_q;
  id_reg_t newest_processed_d;
  id_reg_t newest_processed_q;
  id_reg_t newest_seen_d;
  id_reg_t newest_seen_q;
  quarter_mask_t expire_d;
  quarter_mask_t expire_q;
  logic [CheckW-1:0] check_q;

  // Newest of the register and the valid candidates, lowest index on a tie
  function automatic id_reg_t newest_of(id_reg_t current, logic [NumWatermarkSources-1:0] valid,
                                        event_id_t [NumWatermarkSources-1:0] id);
    id_reg_t result;
    logic    wins;
    result = current;
    for (int unsigned i = 0; i < NumWatermarkSources; i++) begin
      wins = valid[i] && (!current.valid || id_newer(id[i], current.id));
      for (int unsigned j = 0; j < NumWatermarkSources; j++) begin
        if (j < i && valid[j] && !id_newer(id[i], id[j])) begin
          wins = 1'b0;
        end
        if (j > i && valid[j] && id_newer(id[j], id[i])) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        result = '{valid: 1'b1, id: id[i]};
      end
    end
    return result;
  endfunction

  // Newer of the register and one candidate
  function automatic id_reg_t advance(id_reg_t current, logic valid, event_id_t id);
    if (valid && (!current.valid || id_newer(id, current.id))) begin
      return '{valid: 1'b1, id: id};
    end
    return current;
  endfunction

  // Clear a register that lags the newest ID seen by more than a quarter of the range
  function automatic id_reg_t clear_stale(id_reg_t current, logic check, id_reg_t newest);
    event_id_t distance;
    distance = newest.id - current.id;
    if (check && newest.valid && !distance[EventIdW-1] && distance[EventIdW-2] &&
        (distance[EventIdW-3:0] != '0)) begin
      return '0;
    end
    return current;
  endfunction

  // Quarters two and three behind an ID, the ones a tombstone must not outlive
  function automatic quarter_mask_t behind_quarters(id_reg_t newest);
    quarter_mask_t mask;
    mask = '0;
    if (newest.valid) begin
      mask[id_quarter(newest.id)+quarter_t'(1)] = 1'b1;
      mask[id_quarter(newest.id)+quarter_t'(2)] = 1'b1;
    end
    return mask;
  endfunction

  // Track the newest ID of the judged headers and accepts
  // Each step is under half the ID space, but several steps in one cycle can go
  // round it, so the quarters are marked after every step and not only at the
  // end of the cycle.
  always_comb begin
    newest_seen_d = newest_seen_q;
    expire_d = '0;
    for (int unsigned i = 0; i < NumSeen; i++) begin
      newest_seen_d = advance(newest_seen_d, seen_valid_i[i], seen_id_i[i]);
      expire_d = expire_d | behind_quarters(newest_seen_d);
    end
  end

  // Apply advances, else check one class per cycle for a stale register
  always_comb begin
    logic [NumWatermarkSources-1:0] class_valid;
    logic check;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      check = check_q == CheckW'(c);
      for (int unsigned s = 0; s < NumWatermarkSources; s++) begin
        class_valid[s] = closed_valid_i[s] && (closed_cls_i[s] == class_t'(c));
      end
      if (class_valid != '0) begin
        watermark_d[c] = newest_of(watermark_q[c], class_valid, closed_id_i);
      end else begin
        watermark_d[c] = clear_stale(watermark_q[c], check, newest_seen_q);
      end

      if (opened_valid_i && opened_cls_i == class_t'(c)) begin
        newest_open_d[c] = advance(newest_open_q[c], 1'b1, opened_id_i);
      end else begin
        newest_open_d[c] = clear_stale(newest_open_q[c], check, newest_seen_q);
      end

      if (accepted_valid_i && accepted_cls_i == class_t'(c)) begin
        newest_accepted_d[c] = advance(newest_accepted_q[c], 1'b1, accepted_id_i);
      end else begin
        newest_accepted_d[c] = clear_stale(newest_accepted_q[c], check, newest_seen_q);
      end
    end

    if (processed_valid_i) begin
      newest_processed_d = advance(newest_processed_q, 1'b1, processed_id_i);
    end else begin
      newest_processed_d = clear_stale(newest_processed_q, 1'b1, newest_seen_q);
    end
  end

  // Registers, cleared by reset and run start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
      newest_open_q <= '0;
      newest_accepted_q <= '0;
      newest_processed_q <= '0;
      newest_seen_q <= '0;
      expire_q <= '0;
      check_q <= '0;
    end else if (clear_i) begin
      watermark_q <= '0;
      newest_open_q <= '0;
      newest_accepted_q <= '0;
      newest_processed_q <= '0;
      newest_seen_q <= '0;
      expire_q <= '0;
      check_q <= '0;
    end else begin
      watermark_q <= watermark_d;
      newest_open_q <= newest_open_d;
      newest_accepted_q <= newest_accepted_d;
      newest_processed_q <= newest_processed_d;
      newest_seen_q <= newest_seen_d;
      expire_q <= expire_d;
      check_q <= check_q == CheckW'(NumClasses - 1) ? '0 : check_q + 1'b1;
    end
  end

  assign watermark_o = watermark_q;
  assign newest_open_o = newest_open_q;
  assign newest_accepted_o = newest_accepted_q;
  assign newest_processed_o = newest_processed_q;
  assign newest_o = newest_seen_q;
  assign expire_quarters_o = expire_q;

  // Registers never move backwards
  for (genvar c = 0; c < NumClasses; c++) begin : gen_checks
    `EVB_ASSERT(WatermarkMonotonic,
                $past(
                    watermark_q[c].valid
                ) && watermark_q[c].valid && !$past(
                    clear_i
                ) |-> !id_newer(
                    $past(watermark_q[c].id), watermark_q[c].id
                ))
    `EVB_ASSERT(NewestOpenMonotonic,
                $past(
                    newest_open_q[c].valid
                ) && newest_open_q[c].valid && !$past(
                    clear_i
                ) |-> !id_newer(
                    $past(newest_open_q[c].id), newest_open_q[c].id
                ))
  end
  // A single step never expires the quarter it ends in or the one before it
  `EVB_ASSERT(ExpireBehindOnly, $past(seen_valid_i == '0)
                                && newest_seen_q.valid |-> !expire_q[id_quarter(newest_seen_q.id
                                )] && !expire_q[id_quarter(newest_seen_q.id)-quarter_t'(1)])
  `EVB_ASSERT(ProcessedMonotonic, $past(newest_processed_q.valid)
                                  && newest_processed_q.valid && !$past(clear_i) |-> !id_newer(
                                  $past(newest_processed_q.id), newest_processed_q.id))

endmodule
