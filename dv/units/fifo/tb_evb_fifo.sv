// FIFO testbench

module tb_evb_fifo;

  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  int push_percent;
  int pop_percent;
  int errors[4];
  int transfers[4];

  tb_evb_fifo_lane #(
      .Depth(1)
  ) lane_one (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[0]),
      .transfers_o(transfers[0])
  );

  tb_evb_fifo_lane #(
      .Depth(3)
  ) lane_three (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[1]),
      .transfers_o(transfers[1])
  );

  tb_evb_fifo_lane #(
      .Depth(4),
      .Width(72)
  ) lane_four (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[2]),
      .transfers_o(transfers[2])
  );

  tb_evb_fifo_lane #(
      .Depth(6),
      .Width(16)
  ) lane_six (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[3]),
      .transfers_o(transfers[3])
  );

  tb_evb_clock_reset clock_reset (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  initial begin
    push_percent = 50;
    pop_percent  = 50;
    clock_reset.start(3);

    // Sweep the load from draining to filling
    for (int phase = 0; phase < 8; phase++) begin
      push_percent = (phase % 4) * 30 + 5;
      pop_percent  = 100 - ((phase * 37) % 90);
      $display("tb_evb_fifo: phase %0d, push %0d%%, pop %0d%%", phase, push_percent, pop_percent);
      repeat (Cycles / 8) @(posedge clk);

      // Reset in mid-traffic once
      if (phase == 3) begin
        clock_reset.pulse(2);
        $display("tb_evb_fifo: reset in mid-traffic");
      end
    end

    // Report
    if (transfers[0] == 0 || transfers[1] == 0 || transfers[2] == 0 || transfers[3] == 0) begin
      $fatal(1, "a FIFO moved no data");
    end
    if (errors.sum() != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors.sum());
    end
    $display("TEST PASSED: %0d, %0d, %0d and %0d transfers at depths 1, 3, 4 and 6",
             transfers[0], transfers[1], transfers[2], transfers[3]);
    $finish;
  end

endmodule
