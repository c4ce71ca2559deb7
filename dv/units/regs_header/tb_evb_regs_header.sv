// Register header testbench

module tb_evb_regs_header;
  import evb_pkg::*;

  import "DPI-C" function int regs_header_entry(
    input  int index,
    output int addr,
    output int reset_value,
    output int after_ones
  );
  import "DPI-C" function int regs_header_model_check();
  import "DPI-C" function int regs_header_error_type(input int index);
  import "DPI-C" function int regs_header_window_limit(input int which);
  import "DPI-C" function int regs_header_package_value(input int index);

  logic clk;
  logic rst_n;

  // APB
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Unit side, held idle and drained
  cfg_t cfg;
  logic run_start;
  logic busy_force;
  logic stats_clear;
  logic drained;
  logic leak_check;
  logic error_queue_full;
  spy_ctrl_t spy_ctrl;
  logic spy_req_valid;
  spy_req_t spy_req;

  int errors;
  int checks;

  evb_csr dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .paddr_i           (paddr),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .cfg_o             (cfg),
      .run_start_o       (run_start),
      .busy_force_o      (busy_force),
      .stats_clear_o     (stats_clear),
      .free_handles_i    (handle_count_t'(NumHandles)),
      .in_fragment_i     ('0),
      .trig_fifo_empty_i (1'b1),
      .egress_idle_i     ('1),
      .walker_idle_i     (1'b1),
      .alloc_idle_i      (1'b1),
      .sched_idle_i      (1'b1),
      .drained_o         (drained),
      .leak_check_o      (leak_check),
      .leak_i            (1'b0),
      .leak_cells_i      ('0),
      .free_cells_i      (cell_count_t'(NumCells)),
      .cam_used_i        ('0),
      .mon_charged_i     ('0),
      .spy_charged_i     ('0),
      .busy_i            (1'b0),
      .busy_cause_i      ('0),
      .busy_time_i       ('0),
      .ingress_stat_i    ('0),
      .table_stat_i      ('0),
      .buffer_ecc_i      ('0),
      .link_ecc_i        ('0),
      .double_free_i     ('0),
      .egress_stat_i     ('0),
      .mon_stat_i        ('0),
      .err_valid_i       ('0),
      .err_i             ('0),
      .error_queue_full_o(error_queue_full),
      .spy_ctrl_o        (spy_ctrl),
      .spy_armed_i       (1'b0),
      .spy_frozen_i      (1'b0),
      .spy_freeze_i      (1'b0),
      .spy_miss_i        (1'b0),
      .spy_record_i      ('0),
      .spy_flags_i       ('0),
      .spy_req_valid_o   (spy_req_valid),
      .spy_req_o         (spy_req),
      .spy_rsp_valid_i   (1'b0),
      .spy_rsp_i         ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: tb_evb_regs_header: %s", what);
    end
  endtask

  // No register of the header is a spy read, so none may ask the spy
  always @(posedge clk) begin
    if (rst_n && spy_req_valid) fail($sformatf("spy request at 0x%03h", paddr));
  end

  // One APB transfer without wait states
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'b1111 : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready) fail($sformatf("pready low in the access phase at 0x%0h", addr));
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Read a register and compare it with the header's value
  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string when);
    logic [31:0] data;
    bit error;
    apb(1'b0, addr, '0, data, error);
    checks++;
    if (error) begin
      fail($sformatf("read of 0x%03h %s returned pslverr", addr, when));
    end else if (data != expected) begin
      fail($sformatf(
           "read of 0x%03h %s gave 0x%08h, the header gives 0x%08h", addr, when, data, expected));
    end
  endtask

  initial begin
    int addr;
    int reset_value;
    int after_ones;
    int count;
    logic [31:0] rdata;
    bit error;

    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Compare the header with the reference model
    $display("tb_evb_regs_header: checking the header against the reference model");
    checks++;
    if (regs_header_model_check() != 0) begin
      fail("the header and the reference model disagree");
    end

    // Read every register of the header after reset
    $display("tb_evb_regs_header: reading the reset values");
    count = 0;
    while (regs_header_entry(
        count, addr, reset_value, after_ones
    ) != 0) begin
      read_expect(12'(addr), reset_value, "after reset");
      count++;
    end

    // The ID_WINDOW limits of the header keep the reset configuration valid, and one step
    // beyond either makes it invalid
    $display("tb_evb_regs_header: checking the ID_WINDOW limits");
    begin
      logic [31:0] limits[4];
      bit invalid[4];
      limits = '{
          regs_header_window_limit(0),
          regs_header_window_limit(0) - 1,
          regs_header_window_limit(1),
          regs_header_window_limit(1) + 1
      };
      invalid = '{1'b0, 1'b1, 1'b0, 1'b1};
      foreach (limits[i]) begin
        apb(1'b1, 12'h130, limits[i], rdata, error);
        checks++;
        if (error) fail($sformatf("write of 0x%08h to ID_WINDOW returned pslverr", limits[i]));
        repeat (2) @(posedge clk);
        read_expect(12'h008, {29'b0, 1'b0, invalid[i], 1'b1}, $sformatf(
                    "with ID_WINDOW 0x%08h", limits[i]));
      end
      apb(1'b1, 12'h130, regs_header_window_limit(2), rdata, error);
      read_expect(12'h130, regs_header_window_limit(2), "with the reset value written back");
      read_expect(12'h008, 32'h1, "with the reset value written back");
    end

    // Write all ones to each register and read it back
    $display("tb_evb_regs_header: writing all ones to %0d registers", count);
    for (int i = 0; i < count; i++) begin
      void'(regs_header_entry(i, addr, reset_value, after_ones));
      apb(1'b1, 12'(addr), '1, rdata, error);
      checks++;
      if (error) fail($sformatf("write of all ones to 0x%03h returned pslverr", addr));
      read_expect(12'(addr), after_ones, "after all ones");
    end
    repeat (5) @(posedge clk);

    // Compare the header's offsets and reset values with the package
    $display("tb_evb_regs_header: checking the header against the package");
    begin
      int unsigned package_values[$];
      package_values = '{
          int'(RegMonCharged),
          int'(RegMonDest),
          int'(RegMonCells),
          int'(RegMonQuantum),
          int'(RegClassBase + ClassMonPrescale),
          int'(RegClassBase + ClassStride + ClassMonPrescale),
          int'(RegMonStatBase),
          int'(RegMonStatBase + MonStatStride),
          MonCellsReset,
          MonQuantumReset,
          int'(RegIdWindow),
          int'(RegClassBase + ClassQuantum),
          int'(RegGlobalStatBase + 12'h28),
          int'(RegErrHead),
          int'(RegBusyTimeBase),
          int'(RegSpyCtrl),
          int'(RegSpyMatch),
          int'(RegSpyStatus),
          int'(RegSpyCharged),
          int'(RegSpyEventId),
          int'(RegSpyEventInfo),
          int'(RegSpyPorts),
          int'(RegSpySelect),
          int'(RegSpyFragLen),
          int'(RegSpyFragInfo),
          int'(RegSpyWord),
          int'(RegSpyData),
          int'(RegSpyCells),
          SpyCellsReset,
          int'(RegGlobalStatBase + 12'h2C),
          SpyWaitLimit,
          1 << IrqSpyFrozen,
          (1 << NumIrqCauses) - 1,
          1 << SpyCtrlArm,
          1 << SpyCtrlDisarm,
          1 << SpyCtrlRelease,
          SpyCtrlModeLow,
          int'(SpyMatchId),
          int'(SpyMatchClass),
          int'(SpyMatchDest),
          int'(SpyMatchNone),
          1 << SpyStatusArmed,
          1 << SpyStatusFrozen,
          1 << SpyStatusDataError,
          1 << SpyStatusLinkError,
          1 << SpyStatusTimeout,
          (1 << SpySelectW) - 1,
          (1 << SpyWordW) - 1
      };
      foreach (package_values[i]) begin
        checks++;
        if (regs_header_package_value(i) != package_values[i]) begin
          fail($sformatf(
               "header value %0d is 0x%0h, the package gives 0x%0h",
               i,
               regs_header_package_value(
                   i
               ),
               package_values[i]
               ));
        end
      end
      checks++;
      if (regs_header_package_value(package_values.size()) != -1) begin
        fail("the header lists more package values than the testbench");
      end
    end

    // Compare the header's record types with the ones the block writes
    $display("tb_evb_regs_header: checking the error record types");
    begin
      error_type_e types[6];
      int header_type;
      types = '{
          ErrTimeoutDiscarded,
          ErrTimeoutForwarded,
          ErrTruncated,
          ErrOrphan,
          ErrAcceptRejected,
          ErrOutOfWindow
      };
      foreach (types[i]) begin
        checks++;
        header_type = regs_header_error_type(i);
        if (header_type != int'(types[i])) begin
          fail($sformatf("record type %s is %0d in the header", types[i].name(), header_type));
        end
      end
      checks++;
      if (regs_header_error_type(6) != 0) fail("the header lists more record types than six");
    end

    $display("tb_evb_regs_header: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 2 * count && count > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
