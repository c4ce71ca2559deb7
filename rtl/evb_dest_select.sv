// Destination choice at open

`include "evb_assert.svh"

module evb_dest_select
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the mode, destination mask and class policies are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Opened event
    input logic      valid_i,
    input open_rec_t open_i,

    // Events queued or being sent per destination
    input handle_count_t [NumDests-1:0] load_i,

    // Event with its destination, two cycles later
    output logic      valid_o,
    output open_rec_t open_o,
    output dest_t     dest_o
);

  localparam int unsigned DigitW = 2;
  localparam int unsigned Digits = EventIdW / DigitW;
  localparam int unsigned DigitSumW = $clog2(Digits * 3 + 1);
  localparam int unsigned DestCountW = $clog2(NumDests + 1);

  typedef logic [DigitSumW-1:0] digit_sum_t;

  logic valid_q;
  open_rec_t open_q;
  digit_sum_t digit_sum;
  dest_mask_t enabled;
  logic [DestCountW-1:0] enabled_count;
  logic [3:0] folded;
  logic [1:0] id_mod3;
  logic [1:0] rank;
  dest_t modulo_dest;
  dest_t least_dest;
  dest_t dest;
  logic out_valid_q;
  open_rec_t out_open_q;
  dest_t out_dest_q;

  // Register the open ahead of the digit sum. The ID arrives from a register of the ID lane that
  // already drives many loads, so the sum reads this copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      open_q  <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        open_q <= open_i;
      end
    end
  end

  // Add the base-4 digits of the ID, since 4 is 1 modulo 3
  always_comb begin
    digit_sum = '0;
    for (int unsigned d = 0; d < Digits; d++) begin
      digit_sum = digit_sum + digit_sum_t'(open_q.event_id[d*DigitW+:DigitW]);
    end
  end

  // Treat an empty destination mask as destination 0 alone
  assign enabled = (cfg_i.dest_enable == '0) ? dest_mask_t'(1) : cfg_i.dest_enable;

  always_comb begin
    enabled_count = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      enabled_count = enabled_count + DestCountW'(enabled[d]);
    end
  end

  // Fold the digit sum again and finish the modulo by 3 from a small table
  assign folded = 4'(digit_sum[1:0]) + 4'(digit_sum[3:2]) + 4'(digit_sum[DigitSumW-1:4]);

  always_comb begin
    case (folded)
      4'd0, 4'd3, 4'd6, 4'd9: id_mod3 = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: id_mod3 = 2'd1;
      default: id_mod3 = 2'd2;
    endcase
  end

  // Take the ID modulo the number of enabled destinations
  always_comb begin
    case (enabled_count)
      DestCountW'(2): rank = {1'b0, open_q.event_id[0]};
      DestCountW'(3): rank = id_mod3;
      DestCountW'(4): rank = open_q.event_id[1:0];
      default: rank = 2'd0;
    endcase
  end

  // Map the rank to the enabled destination of that rank
  always_comb begin
    logic [1:0] seen;
    modulo_dest = '0;
    seen = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (enabled[d]) begin
        if (seen == rank) begin
          modulo_dest = dest_t'(d);
        end
        seen = seen + 1'b1;
      end
    end
  end

  // Find the enabled destination with the least load, the lowest on a tie
  always_comb begin
    handle_count_t best;
    logic found;
    least_dest = '0;
    best = '0;
    found = 1'b0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (enabled[d] && (!found || load_i[d] < best)) begin
        least_dest = dest_t'(d);
        best = load_i[d];
        found = 1'b1;
      end
    end
  end

  // Apply the class policy
  always_comb begin
    case (cfg_i.cls[open_q.cls].policy)
      PolicyHint: begin
        dest = (open_q.hint_valid && (cfg_i.mode == ModeTrigger)) ? open_q.hint : modulo_dest;
      end
      PolicyLeastLoaded: dest = least_dest;
      default: dest = modulo_dest;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_open_q  <= '0;
      out_dest_q  <= '0;
    end else begin
      out_valid_q <= valid_q;
      if (valid_q) begin
        out_open_q <= open_q;
        out_dest_q <= dest;
      end
    end
  end

  assign valid_o = out_valid_q;
  assign open_o  = out_open_q;
  assign dest_o  = out_dest_q;

  // Check the choice
  `EVB_ASSERT(ModuloDestEnabled, valid_q |-> enabled[modulo_dest])
  `EVB_ASSERT(LeastDestEnabled, valid_q |-> enabled[least_dest])
  `EVB_ASSERT(FoldInRange, valid_q |-> folded <= 4'd9)
  `EVB_ASSERT_KNOWN(ValidKnown, valid_o)
  `EVB_ASSERT_KNOWN(DestKnown, valid_o ? dest_o : '0)
  `EVB_ASSERT_INIT(FourDestinations, NumDests == 4)

endmodule
