// RAM wrapper testbench

module tb_evb_ram;

  localparam int Lanes = 9;

  logic clk;
  int cycles;
  logic [Lanes-1:0] done;
  int errors[Lanes];
  int checks[Lanes];

  // Flop arrays
  tb_evb_ram_lane #(
      .Depth  (64),
      .Width  (32),
      .TwoPort(1'b0)
  ) single_flops (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_evb_ram_lane #(
      .Depth  (16),
      .Width  (128),
      .TwoPort(1'b1)
  ) dual_flops (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // Macros tiled in depth and width
  tb_evb_ram_lane #(
      .Depth  (512),
      .Width  (112),
      .TwoPort(1'b0)
  ) single_tiled (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_evb_ram_lane #(
      .Depth  (512),
      .Width  (100),
      .TwoPort(1'b1)
  ) dual_tiled (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  // Macros with unused rows or columns
  tb_evb_ram_lane #(
      .Depth  (100),
      .Width  (64),
      .TwoPort(1'b0)
  ) single_partial (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_evb_ram_lane #(
      .Depth  (256),
      .Width  (28),
      .TwoPort(1'b1)
  ) dual_partial (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  // Single-port RAMs whose users take the macro output directly
  tb_evb_ram_lane #(
      .Depth         (64),
      .Width         (32),
      .TwoPort       (1'b0),
      .RegisterOutput(1'b0)
  ) direct_flops (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  tb_evb_ram_lane #(
      .Depth         (512),
      .Width         (112),
      .TwoPort       (1'b0),
      .RegisterOutput(1'b0)
  ) direct_tiled (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  // Macros whose request registers are copied per column
  tb_evb_ram_lane #(
      .Depth     (512),
      .Width     (112),
      .TwoPort   (1'b0),
      .CopyFanout(4)
  ) single_copies (
      .clk_i(clk),
      .cycles_i(cycles),
      .done_o(done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int total_errors;
    int total_checks;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    #1;
    wait (&done);

    // Report
    total_errors = 0;
    total_checks = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      $display("tb_evb_ram: lane %0d, %0d output checks, %0d errors", lane, checks[lane],
               errors[lane]);
      if (checks[lane] == 0) begin
        $fatal(1, "TEST FAILED: lane %0d checked no reads", lane);
      end
      total_errors += errors[lane];
      total_checks += checks[lane];
    end
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d output checks wrong", total_errors, total_checks);
    end
    $display("TEST PASSED: %0d output checks", total_checks);
    $finish;
  end

endmodule
