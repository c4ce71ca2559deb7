// Register block testbench

module tb_evb_csr;
  import evb_pkg::*;

  // Sizes written from the specification, not taken from the design
  localparam int unsigned CellBits = $clog2(NumCells + 1);
  localparam int unsigned HandleBits = $clog2(NumHandles + 1);
  localparam int unsigned CamBits = $clog2(NumCamEntries + 1);
  // Count fields have the widths of the full build in every build
  localparam int unsigned CellFieldBits = 16;
  localparam int unsigned HandleFieldBits = 10;
  localparam int unsigned CamFieldBits = 4;
  localparam int unsigned MapPorts = 16;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned GlobalStats = 12;
  localparam int unsigned WindowAddr = 12'h130;
  localparam int unsigned WindowReset = 65536;
  localparam int unsigned WindowMax = 1 << 29;
  localparam int unsigned OutOfWindowAddr = 12'h5A8;
  localparam int unsigned MonDestAddr = 12'h134;
  localparam int unsigned MonCellsAddr = 12'h138;
  localparam int unsigned MonQuantumAddr = 12'h13C;
  localparam int unsigned MonChargedAddr = 12'h040;
  localparam int unsigned MonStatBase = 12'h5C0;
  localparam int unsigned MonStatCount = 3;
  localparam int unsigned SpyCellsAddr = 12'h140;
  localparam int unsigned SpyMissesAddr = 12'h5AC;
  localparam int unsigned SpyMissesIndex = 11;
  localparam int unsigned WaitLimit = 1024;
  localparam int unsigned NumCauses = 8;
  localparam int unsigned SpyFrozenCause = 7;
  localparam int DataCauses[5] = '{1, 2, 3, 6, 7};
  localparam int unsigned NumStats = 4 * NumPorts + 8 * NumClasses + 8;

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

  // Unit side
  cfg_t cfg;
  logic run_start;
  logic busy_force;
  logic stats_clear;
  handle_count_t free_handles;
  port_mask_t in_fragment;
  logic trig_fifo_empty;
  logic [NumDests-1:0] egress_idle;
  logic walker_idle;
  logic alloc_idle;
  logic sched_idle;
  logic drained;
  logic leak_check;
  logic leak;
  cell_count_t leak_cells;
  cell_count_t free_cells;
  cam_count_t cam_used;
  logic busy;
  busy_mask_t busy_cause;
  stat_t [NumBusyCauses-1:0] busy_time;
  ingress_stat_t [NumPorts-1:0] ingress_stat;
  table_stat_t table_stat;
  ecc_stat_t buffer_ecc;
  ecc_stat_t link_ecc;
  logic [2:0] double_free;
  egress_stat_t [NumDests-1:0] egress_stat;
  mon_stat_t mon_stat;
  cell_count_t mon_charged;
  logic [NumErrorSlots-1:0] err_valid;
  error_rec_t [NumErrorSlots-1:0] err;
  logic error_queue_full;

  // Spy side
  cell_count_t spy_charged;
  spy_ctrl_t spy_ctrl;
  logic spy_armed;
  logic spy_frozen;
  logic spy_freeze;
  logic spy_miss;
  event_rec_t spy_record;
  spy_flags_t spy_flags;
  logic spy_req_valid;
  spy_req_t spy_req;
  logic spy_rsp_valid;
  spy_rsp_t spy_rsp;

  // Model state
  logic [31:0] shadow_model[int];
  logic [31:0] shadow_model_saved[int];
  logic [31:0] port_model[NumPorts][4];
  logic [31:0] class_model[NumClasses][8];
  logic [31:0] global_model[GlobalStats];
  logic [31:0] mon_model[NumClasses][MonStatCount];
  logic [31:0] queue_model[$][4];
  logic [NumCauses-1:0] irq_model;
  logic [NumCauses-1:0] irq_enable_model;
  logic busy_force_model;
  longint unsigned edges;
  int errors;
  int checks;
  bit pulses_on;
  bit records_on;
  int record_percent;
  int lost_model;
  int run_starts_seen;
  int leak_checks_seen;
  bit drained_prev;

  // Spy model state
  spy_req_t spy_requests[$];
  spy_rsp_t last_answer;
  int spy_answers;
  int spy_delay_fixed;
  int spy_error_percent;
  int last_delay;
  int last_access_cycles;
  bit spy_pending;
  int spy_countdown;
  logic [1:0] spy_mode_model;
  logic [31:0] spy_match_model;
  logic [3:0] spy_select_model;
  logic [11:0] spy_word_model;
  int arm_pulses;
  int disarm_pulses;
  int unfreeze_pulses;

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
      .free_handles_i    (free_handles),
      .in_fragment_i     (in_fragment),
      .trig_fifo_empty_i (trig_fifo_empty),
      .egress_idle_i     (egress_idle),
      .walker_idle_i     (walker_idle),
      .alloc_idle_i      (alloc_idle),
      .sched_idle_i      (sched_idle),
      .drained_o         (drained),
      .leak_check_o      (leak_check),
      .leak_i            (leak),
      .leak_cells_i      (leak_cells),
      .free_cells_i      (free_cells),
      .cam_used_i        (cam_used),
      .mon_charged_i     (mon_charged),
      .spy_charged_i     (spy_charged),
      .busy_i            (busy),
      .busy_cause_i      (busy_cause),
      .busy_time_i       (busy_time),
      .ingress_stat_i    (ingress_stat),
      .table_stat_i      (table_stat),
      .buffer_ecc_i      (buffer_ecc),
      .link_ecc_i        (link_ecc),
      .double_free_i     (double_free),
      .egress_stat_i     (egress_stat),
      .mon_stat_i        (mon_stat),
      .err_valid_i       (err_valid),
      .err_i             (err),
      .error_queue_full_o(error_queue_full),
      .spy_ctrl_o        (spy_ctrl),
      .spy_armed_i       (spy_armed),
      .spy_frozen_i      (spy_frozen),
      .spy_freeze_i      (spy_freeze),
      .spy_miss_i        (spy_miss),
      .spy_record_i      (spy_record),
      .spy_flags_i       (spy_flags),
      .spy_req_valid_o   (spy_req_valid),
      .spy_req_o         (spy_req),
      .spy_rsp_valid_i   (spy_rsp_valid),
      .spy_rsp_i         (spy_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Draw the spy's answer delay, counted from the request, mostly short
  function automatic int draw_delay();
    if (spy_delay_fixed > 0) return spy_delay_fixed;
    case ($urandom_range(
        19
    ))
      0: return 1;
      1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12: return $urandom_range(1, 16);
      13, 14, 15, 16, 17: return $urandom_range(17, 200);
      default: return $urandom_range(201, WaitLimit - 1);
    endcase
  endfunction

  // Spy model: take each request and answer it once, after the drawn delay,
  // with a random word or an error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_rsp_valid <= 1'b0;
      spy_rsp <= '0;
      spy_pending = 0;
      spy_requests.delete();
    end else begin
      spy_rsp_valid <= 1'b0;
      if (spy_req_valid) begin
        if (spy_pending) fail("spy request while another is open");
        spy_requests.push_back(spy_req);
        spy_pending = 1;
        spy_countdown = draw_delay();
        last_delay = spy_countdown;
      end
      if (spy_pending) begin
        if (spy_countdown == 1) begin
          spy_rsp_t answer;
          answer.data  = $urandom();
          answer.error = ($urandom_range(99) < spy_error_percent);
          spy_rsp <= answer;
          spy_rsp_valid <= 1'b1;
          last_answer = answer;
          spy_answers++;
          spy_pending = 0;
        end else begin
          spy_countdown--;
        end
      end
    end
  end

  // End the freeze at the end of each release pulse, as the scheduler does, and
  // freeze the next event in the cycle after that when asked to
  bit follow_release = 1'b0;
  bit freeze_after_release = 1'b0;
  bit freeze_next = 1'b0;

  always @(posedge clk) begin
    if (follow_release && spy_ctrl.unfreeze) begin
      spy_frozen <= 1'b0;
      freeze_next = freeze_after_release;
    end else if (freeze_next) begin
      spy_frozen <= 1'b1;
      freeze_next = 1'b0;
    end
  end

  // Count the spy command pulses; each lasts one cycle
  always @(posedge clk) begin
    static spy_ctrl_t last_ctrl;
    if (rst_n) begin
      arm_pulses += spy_ctrl.arm;
      disarm_pulses += spy_ctrl.disarm;
      unfreeze_pulses += spy_ctrl.unfreeze;
      if ((spy_ctrl.arm && last_ctrl.arm) || (spy_ctrl.disarm && last_ctrl.disarm) ||
          (spy_ctrl.unfreeze && last_ctrl.unfreeze)) begin
        fail("spy command held for two cycles");
      end
      last_ctrl = spy_ctrl;
    end else begin
      last_ctrl = '0;
    end
  end

  // Check the request and answer behind a finished transfer
  task automatic check_spy_transfer(bit spy_read, logic [11:0] addr, logic [31:0] rdata, bit error,
                                    int answers_before);
    spy_req_t request;
    spy_op_e  expected_op;
    checks++;
    if (!spy_read) begin
      if (spy_requests.size() != 0) begin
        fail($sformatf("spy request for a transfer at 0x%0h that is not a spy read", addr));
      end
      if (spy_answers != answers_before) fail("spy answer outside a spy read");
      spy_requests.delete();
      return;
    end
    if (spy_requests.size() != 1) begin
      fail($sformatf("%0d spy requests for one read of 0x%0h", spy_requests.size(), addr));
      spy_requests.delete();
      return;
    end
    request = spy_requests.pop_front();
    expected_op = (addr == 12'h0A0) ? SpyOpLength : ((addr == 12'h0A4) ? SpyOpInfo : SpyOpData);
    expect_equal($sformatf("operation of a read of 0x%0h", addr), request.op, expected_op);
    expect_equal("port of a spy request", request.port, spy_select_model);
    expect_equal("word of a spy request", request.word, spy_word_model);
    expect_equal("spy answers for one read", spy_answers - answers_before, 1);
    expect_equal($sformatf("pslverr of a read of 0x%0h", addr), error, last_answer.error);
    expect_equal($sformatf("data of a read of 0x%0h", addr), rdata,
                 last_answer.error ? 0 : last_answer.data);
    // The answer is registered, so pready follows it by one cycle
    expect_equal("access cycles of a spy read", last_access_cycles, last_delay + 1);
    if (expected_op == SpyOpData && !last_answer.error) spy_word_model = spy_word_model + 1'b1;
  endtask

  // Report a mismatch
  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: tb_evb_csr: edge %0d: %s", edges, what);
    end
  endtask

  task automatic expect_equal(string what, longint unsigned seen, longint unsigned expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: read 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  // Register map of the specification
  function automatic logic [31:0] class_addr(int c, int offset);
    return 32'h200 + 32'h20 * c + offset;
  endfunction

  // Field mask of each writable shadowed register
  function automatic logic [31:0] shadow_mask(logic [11:0] addr);
    logic [31:0] ports;
    ports = (NumPorts == 32) ? '1 : ((32'd1 << NumPorts) - 1);
    case (addr)
      12'h100: return ports;
      12'h104: return 32'h1;
      12'h108: return 32'hF;
      12'h10C: return 32'hFFFF;
      12'h110: return 32'hFFF;
      12'h114, 12'h118, 12'h11C: return (32'd1 << CellFieldBits) - 1;
      12'h120: return 32'hFFFF;
      12'h124, 12'h128: return (32'd1 << HandleFieldBits) - 1;
      12'h12C: return (32'd1 << CamFieldBits) - 1;
      12'h130: return 32'h7FFF_FFFF;
      12'h134: return 32'h3;
      12'h138: return (32'd1 << CellFieldBits) - 1;
      12'h13C: return 32'hFFFF;
      12'h140: return (32'd1 << CellFieldBits) - 1;
      default: ;
    endcase
    if (addr >= 12'h200 && addr < 12'h280) begin
      case (addr & 12'h1F)
        12'h00:  return 32'h71F;
        12'h04:  return ports;
        12'h08:  return 32'h3FF_FFFF;
        12'h0C:  return 32'h1FF;
        12'h10:  return (32'd1 << CellFieldBits) - 1;
        12'h14:  return 32'hFFFF;
        12'h18:  return 32'hFFFF;
        default: return 32'h0;
      endcase
    end
    return 32'h0;
  endfunction

  // Reset values of the shadowed registers
  task automatic reset_model();
    reset_model_shadow();
    foreach (port_model[p, k]) port_model[p][k] = 0;
    foreach (class_model[c, k]) class_model[c][k] = 0;
    foreach (global_model[k]) global_model[k] = 0;
    foreach (mon_model[c, k]) mon_model[c][k] = 0;
    queue_model.delete();
    irq_model = '0;
    irq_enable_model = '0;
    busy_force_model = 0;
    lost_model = 0;
  endtask

  task automatic reset_model_shadow();
    int frag_max;
    frag_max = NumCells / (8 * NumPorts);
    if (frag_max > 256) frag_max = 256;
    shadow_model.delete();
    shadow_model[12'h100] = shadow_mask(12'h100);
    shadow_model[12'h104] = 1;
    shadow_model[12'h108] = 32'hF;
    shadow_model[12'h10C] = 1024;
    shadow_model[12'h110] = 3563;
    shadow_model[12'h114] = NumCells / 8;
    shadow_model[12'h118] = NumCells / 4;
    shadow_model[12'h11C] = NumCells / 8;
    shadow_model[12'h120] = 64;
    shadow_model[12'h124] = NumHandles / 8;
    shadow_model[12'h128] = NumHandles / 4;
    shadow_model[12'h12C] = NumCamEntries - 1;
    shadow_model[12'h130] = WindowReset;
    shadow_model[MonDestAddr] = 0;
    shadow_model[MonCellsAddr] = NumCells / 8;
    shadow_model[MonQuantumAddr] = 16384;
    shadow_model[SpyCellsAddr] = NumCells / 8;
    for (int c = 0; c < NumClasses; c++) begin
      shadow_model[class_addr(c, 'h00)] = 32'h15;
      shadow_model[class_addr(c, 'h04)] = shadow_mask(12'h100);
      shadow_model[class_addr(c, 'h08)] = 60000;
      shadow_model[class_addr(c, 'h0C)] = frag_max;
      shadow_model[class_addr(c, 'h10)] = 0;
      shadow_model[class_addr(c, 'h14)] = 16384;
      shadow_model[class_addr(c, 'h18)] = 0;
    end
  endtask

  // Drained as the specification defines it
  function automatic bit drained_inputs();
    return free_handles == NumHandles && in_fragment == '0 && trig_fifo_empty &&
        egress_idle == '1 && walker_idle && alloc_idle && sched_idle;
  endfunction

  task automatic set_drained(bit value);
    @(negedge clk);
    free_handles = NumHandles;
    in_fragment = '0;
    trig_fifo_empty = 1'b1;
    egress_idle = '1;
    walker_idle = 1'b1;
    alloc_idle = 1'b1;
    sched_idle = 1'b1;
    if (!value) begin
      case ($urandom_range(
          6
      ))
        0: free_handles = NumHandles - 1 - $urandom_range(NumHandles - 1);
        1: in_fragment[$urandom_range(NumPorts-1)] = 1'b1;
        2: trig_fifo_empty = 1'b0;
        3: egress_idle[$urandom_range(NumDests-1)] = 1'b0;
        4: walker_idle = 1'b0;
        5: alloc_idle = 1'b0;
        default: sched_idle = 1'b0;
      endcase
    end
  endtask

  // Reads of the spy's descriptor and data words, the only ones that can wait
  function automatic bit is_spy_read(bit write, logic [11:0] addr);
    return !write && (addr == 12'h0A0 || addr == 12'h0A4 || addr == 12'h0AC);
  endfunction

  // One APB transfer; sample the response in the access phase, after any
  // wait states, and check a spy read against the request and answer of the
  // spy model
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                     output logic [31:0] rdata, output bit error);
    int cycles;
    int answers_before;
    bit spy_read;
    spy_read = is_spy_read(write, addr);
    answers_before = spy_answers;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    cycles  = 1;
    #1;
    while (!pready && cycles <= WaitLimit) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    last_access_cycles = cycles;
    if (!spy_read && cycles != 1) begin
      fail($sformatf("%0d wait states at 0x%0h", cycles - 1, addr));
    end
    if (spy_read && cycles > WaitLimit) begin
      fail($sformatf("spy read at 0x%0h took %0d access cycles", addr, cycles));
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    check_spy_transfer(spy_read, addr, rdata, error, answers_before);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                           bit expect_error);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, strobe, rdata, error);
    checks++;
    if (error != expect_error) begin
      fail($sformatf(
           "write 0x%0h to 0x%0h: pslverr %0b, expected %0b", data, addr, error, expect_error));
    end
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit error);
    apb(1'b0, addr, '0, '0, data, error);
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    bit error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("read of %s at 0x%0h returned pslverr", what, addr));
    expect_equal($sformatf("%s at 0x%0h", what, addr), data, expected);
  endtask

  // Step the statistics and error-record model at each clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      edges = 0;
    end else begin
      if (stats_clear) begin
        foreach (port_model[p, k]) port_model[p][k] = 0;
        foreach (class_model[c, k]) class_model[c][k] = 0;
        foreach (global_model[k]) global_model[k] = 0;
        foreach (mon_model[c, k]) mon_model[c][k] = 0;
      end else begin
        count_pulses();
      end
      take_records();
      if (buffer_ecc.uncorrectable != 0 || link_ecc.uncorrectable != 0) irq_model[1] = 1'b1;
      if (double_free != 0) irq_model[2] = 1'b1;
      if (leak) irq_model[3] = 1'b1;
      if (buffer_ecc.corrected != 0 || link_ecc.corrected != 0) irq_model[6] = 1'b1;
      if (spy_freeze) irq_model[SpyFrozenCause] = 1'b1;
      if (run_start) run_starts_seen++;
      if (leak_check) begin
        leak_checks_seen++;
        if (!drained_prev) fail("leak check while not drained");
      end
      drained_prev = drained_inputs();
      edges++;
    end
  end

  task automatic count_pulses();
    int lost_now;
    for (int p = 0; p < NumPorts; p++) begin
      port_model[p][0] += ingress_stat[p].accepted;
      port_model[p][1] += ingress_stat[p].dropped;
      port_model[p][2] += ingress_stat[p].flagged && ingress_stat[p].accepted;
      port_model[p][3] += ingress_stat[p].framing_error;
      class_model[ingress_stat[p].cls][6] += ingress_stat[p].duplicate;
      global_model[6] += ingress_stat[p].truncated && ingress_stat[p].accepted;
    end
    if (table_stat.opened) class_model[table_stat.opened_cls][0]++;
    for (int d = 0; d < NumDests; d++) begin
      if (egress_stat[d].sent && !egress_stat[d].copy) class_model[egress_stat[d].cls][1]++;
    end
    for (int s = 0; s < NumCommitSlots; s++) begin
      mon_model[mon_stat.cls[s]][0] += mon_stat.copied[s];
      mon_model[mon_stat.cls[s]][1] += mon_stat.skip_queue[s];
      mon_model[mon_stat.cls[s]][2] += mon_stat.skip_charge[s];
    end
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (table_stat.timed_out[s]) class_model[table_stat.timed_out_cls[s]][2]++;
    end
    if (table_stat.refused) class_model[table_stat.header_cls][3]++;
    if (table_stat.late) class_model[table_stat.header_cls][4]++;
    if (table_stat.orphan) class_model[table_stat.header_cls][5]++;
    if (table_stat.accept_rejected) class_model[table_stat.accept_cls][7]++;
    global_model[0] += $countones({buffer_ecc.corrected, link_ecc.corrected});
    global_model[1] += $countones({buffer_ecc.uncorrectable, link_ecc.uncorrectable});
    global_model[2] += double_free;
    if (leak) global_model[3] += leak_cells;
    lost_now = 0;
    for (int s = 0; s < NumErrorSlots; s++) begin
      if (err_valid[s] && queue_model.size() + s >= QueueDepth + lost_now + s) lost_now++;
    end
    global_model[7] += table_stat.accept_received;
    global_model[8] += table_stat.out_of_order_open;
    global_model[9] += table_stat.out_of_order_full;
    global_model[10] += table_stat.out_of_window;
    global_model[SpyMissesIndex] += spy_miss;
  endtask

  // Queue records in slot order, losing those that find the queue full
  task automatic take_records();
    for (int s = 0; s < NumErrorSlots; s++) begin
      if (err_valid[s]) begin
        if (queue_model.size() < QueueDepth) begin
          logic [31:0] words[4];
          words[0] = {16'(err[s].missing), 4'b0, 4'(err[s].port), 2'b0, err[s].cls, err[s].kind};
          words[1] = err[s].event_id;
          words[2] = {16'(err[s].received), 4'b0, err[s].bcid};
          words[3] = 32'(edges);
          queue_model.push_back(words);
        end else begin
          lost_model++;
          if (!stats_clear) global_model[4]++;
          irq_model[5] = 1'b1;
        end
      end
    end
  endtask

  // Drive random statistics pulses and records between the edges
  initial begin
    ingress_stat = '0;
    table_stat = '0;
    buffer_ecc = '0;
    link_ecc = '0;
    double_free = '0;
    egress_stat = '0;
    mon_stat = '0;
    mon_charged = '0;
    leak = 1'b0;
    leak_cells = '0;
    err_valid = '0;
    err = '0;
    spy_charged = '0;
    spy_armed = 1'b0;
    spy_frozen = 1'b0;
    spy_freeze = 1'b0;
    spy_miss = 1'b0;
    spy_record = '0;
    spy_flags = '0;
    forever begin
      @(negedge clk);
      if (pulses_on) begin
        for (int p = 0; p < NumPorts; p++) begin
          ingress_stat[p] = '0;
          case ($urandom_range(
              5
          ))
            0: ingress_stat[p].accepted = 1'b1;
            1: ingress_stat[p].dropped = 1'b1;
            2: ingress_stat[p].framing_error = 1'b1;
            default: ;
          endcase
          ingress_stat[p].flagged = $urandom_range(1);
          ingress_stat[p].truncated = $urandom_range(1);
          ingress_stat[p].duplicate = ingress_stat[p].dropped && $urandom_range(1);
          ingress_stat[p].cls = class_t'($urandom_range(NumClasses - 1));
        end
        table_stat = table_stat_t'({$urandom(), $urandom()});
        egress_stat = egress_stat_t'({$urandom(), $urandom()});
        mon_stat = random_choices();
        buffer_ecc = ecc_stat_t'($urandom());
        link_ecc = ecc_stat_t'($urandom());
        double_free = 3'($urandom_range(NumFreeSlots));
        leak = ($urandom_range(9) == 0);
        leak_cells = cell_count_t'($urandom_range(NumCells));
        spy_miss = ($urandom_range(3) == 0);
        spy_freeze = ($urandom_range(29) == 0);
      end else begin
        ingress_stat = '0;
        table_stat = '0;
        egress_stat = '0;
        mon_stat = '0;
        buffer_ecc = '0;
        link_ecc = '0;
        double_free = '0;
        leak = 1'b0;
        spy_miss = 1'b0;
        spy_freeze = 1'b0;
      end
      if (records_on) begin
        for (int s = 0; s < NumErrorSlots; s++) begin
          err_valid[s] = ($urandom_range(99) < record_percent);
          err[s] = error_rec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
          err[s].kind = error_type_e'($urandom_range(1, 6));
        end
      end else begin
        err_valid = '0;
      end
    end
  end

  // Each slot of a close is copied, skipped for one reason, or not chosen
  function automatic mon_stat_t random_choices();
    mon_stat_t choices;
    choices = '0;
    for (int s = 0; s < NumCommitSlots; s++) begin
      case ($urandom_range(
          4
      ))
        0: choices.copied[s] = 1'b1;
        1: choices.skip_queue[s] = 1'b1;
        2: choices.skip_charge[s] = 1'b1;
        default: ;
      endcase
      choices.cls[s] = class_t'($urandom_range(NumClasses - 1));
    end
    return choices;
  endfunction

  // A count above what the build can hold acts as the largest value it holds
  function automatic logic [31:0] fitted(logic [31:0] value, int bits);
    return (value >= (32'd1 << bits)) ? (32'd1 << bits) - 1 : value;
  endfunction

  // ID_WINDOW holds 1 to 2^29
  function automatic bit window_valid(logic [31:0] value);
    return value >= 1 && value <= WindowMax;
  endfunction

  // Monitoring needs an enabled MON_DEST once a class has a prescale, and a
  // cap of at most the buffer
  function automatic bit monitor_valid();
    bit monitored;
    logic [3:0] dests;
    monitored = 0;
    for (int c = 0; c < NumClasses; c++) begin
      if (shadow_model[class_addr(c, 'h18)] != 0) monitored = 1;
    end
    dests = 4'(shadow_model[12'h108]);
    if (dests == 0) dests = 4'b0001;
    if (monitored && !dests[shadow_model[MonDestAddr]]) return 0;
    return shadow_model[MonCellsAddr] <= NumCells && shadow_model[SpyCellsAddr] <= NumCells;
  endfunction

  // Check the active copy against a derivation written from the specification
  task automatic check_active(string when);
    logic [NumPorts-1:0] port_enable;
    int total;
    bit invalid;
    dest_mask_t dests;
    port_enable = NumPorts'(shadow_model[12'h100]);
    total = 0;
    dests = dest_mask_t'(shadow_model[12'h108]);
    if (dests == 0) dests = 1;
    expect_equal({when, " port_enable"}, cfg.port_enable, port_enable);
    expect_equal({when, " mode"}, cfg.mode, shadow_model[12'h104]);
    expect_equal({when, " dest_enable"}, cfg.dest_enable, dests);
    expect_equal({when, " num_dests"}, cfg.num_dests, $countones(dests));
    expect_equal({when, " orphan_wait"}, cfg.orphan_wait, shadow_model[12'h10C]);
    expect_equal({when, " bcid_max"}, cfg.bcid_max, shadow_model[12'h110]);
    expect_equal({when, " xoff"}, cfg.xoff_cells, fitted(shadow_model[12'h114], CellBits));
    expect_equal({when, " xon"}, cfg.xon_cells, fitted(shadow_model[12'h118], CellBits));
    expect_equal({when, " headroom"}, cfg.headroom_cells, fitted(shadow_model[12'h11C], CellBits));
    expect_equal({when, " busy_min_time"}, cfg.busy_min_time, shadow_model[12'h120]);
    expect_equal({when, " handles_xoff"}, cfg.handles_xoff, fitted(shadow_model[12'h124], HandleBits
                 ));
    expect_equal({when, " handles_xon"}, cfg.handles_xon, fitted(shadow_model[12'h128], HandleBits
                 ));
    expect_equal({when, " cam_xoff"}, cfg.cam_xoff, fitted(shadow_model[12'h12C], CamBits));
    expect_equal({when, " id_window"}, cfg.id_window, shadow_model[12'h130]);
    expect_equal({when, " mon_dest"}, cfg.mon_dest, shadow_model[MonDestAddr]);
    expect_equal({when, " mon_cells"}, cfg.mon_cells, fitted(shadow_model[MonCellsAddr], CellBits));
    expect_equal({when, " mon_quantum"}, cfg.mon_quantum, shadow_model[MonQuantumAddr]);
    expect_equal({when, " spy_cells"}, cfg.spy_cells, fitted(shadow_model[SpyCellsAddr], CellBits));
    for (int c = 0; c < NumClasses; c++) begin
      logic [31:0] ctrl;
      logic [NumPorts-1:0] expected_enabled;
      int ports;
      int max_event;
      int effective;
      ctrl = shadow_model[class_addr(c, 'h00)];
      expected_enabled = NumPorts'(shadow_model[class_addr(c, 'h04)]) & port_enable;
      ports = $countones(expected_enabled);
      max_event = shadow_model[class_addr(c, 'h0C)] * ports;
      effective = shadow_model[class_addr(c, 'h10)];
      if (ctrl[0] && ports != 0 && max_event > effective) effective = max_event;
      total += effective;
      expect_equal($sformatf("%s class %0d lossless", when, c), cfg.cls[c].lossless, ctrl[0]);
      expect_equal($sformatf("%s class %0d ordered", when, c), cfg.cls[c].id_ordered, ctrl[1]);
      expect_equal($sformatf("%s class %0d policy", when, c), cfg.cls[c].policy, ctrl[3:2]);
      expect_equal($sformatf("%s class %0d forward", when, c), cfg.cls[c].forward_partial, ctrl[4]);
      expect_equal($sformatf("%s class %0d alpha", when, c), cfg.cls[c].alpha_log2, ctrl[10:8]);
      expect_equal($sformatf("%s class %0d expected", when, c), cfg.cls[c].expected,
                   shadow_model[class_addr(c, 'h04)]);
      expect_equal($sformatf("%s class %0d timeout", when, c), cfg.cls[c].timeout,
                   shadow_model[class_addr(c, 'h08)]);
      expect_equal($sformatf("%s class %0d share", when, c), cfg.cls[c].frag_max_cells,
                   shadow_model[class_addr(c, 'h0C)]);
      expect_equal($sformatf("%s class %0d reserved", when, c), cfg.cls[c].reserved_cells, fitted(
                   shadow_model[class_addr(c, 'h10)], CellBits));
      expect_equal($sformatf("%s class %0d quantum", when, c), cfg.cls[c].quantum,
                   shadow_model[class_addr(c, 'h14)]);
      expect_equal($sformatf("%s class %0d prescale", when, c), cfg.cls[c].mon_prescale,
                   shadow_model[class_addr(c, 'h18)]);
      expect_equal($sformatf("%s class %0d expected_enabled", when, c), cfg.cls[c].expected_enabled,
                   expected_enabled);
      if (max_event < (1 << CellBits)) begin
        expect_equal($sformatf("%s class %0d max_event", when, c), cfg.cls[c].max_event_cells,
                     max_event);
      end
      if (effective < (1 << CellBits)) begin
        expect_equal($sformatf("%s class %0d effective", when, c), cfg.cls[c].effective_reserved,
                     effective);
      end
    end
    invalid = total > NumCells || !window_valid(shadow_model[12'h130]) || !monitor_valid();
    expect_equal({when, " invalid"}, cfg.invalid, invalid);
  endtask

  // Watch that the active copy only changes after drained cycles
  always @(posedge clk) begin
    static cfg_t last_cfg;
    static bit   last_drained;
    static bit   started;
    if (rst_n) begin
      if (started && cfg != last_cfg && !last_drained) begin
        fail("active configuration changed after a cycle that was not drained");
      end
      started = 1;
      last_cfg = cfg;
      last_drained = drained_inputs();
    end else begin
      started = 0;
    end
  end

  // Reset values of every register
  task automatic test_reset_values();
    logic [31:0] data;
    bit error;
    $display("tb_evb_csr: reset values");
    read_expect(12'h000, 32'hEB0C_0001, "ID");
    read_expect(12'h004, 0, "CTRL");
    read_expect(12'h008, 32'h1 | (busy << 2), "STATUS");
    read_expect(12'h00C, 0, "IRQ_STATUS");
    read_expect(12'h010, 0, "IRQ_ENABLE");
    read_expect(12'h024, 0, "ERR_COUNT");
    for (int w = 0; w < 4; w++) read_expect(12'h030 + 4 * w, 0, "ERR_HEAD");
    foreach (shadow_model[addr]) read_expect(12'(addr), shadow_model[addr], "shadow reset");
    for (int p = 0; p < MapPorts; p++) begin
      for (int k = 0; k < 4; k++) read_expect(12'h400 + 16 * p + 4 * k, 0, "port statistic");
    end
    for (int a = 12'h500; a < 12'h580 + 4 * GlobalStats; a += 4)
      read_expect(12'(a), 0, "statistic");
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < MonStatCount; k++)
      read_expect(12'(MonStatBase + 16 * c + 4 * k), 0, "monitoring statistic");
    end
    read_expect(MonChargedAddr, 0, "MON_CHARGED");
    check_active("reset");
    if (!drained) fail("drained_o low after reset with drained inputs");
    apb_read(12'h008, data, error);
  endtask

  // Random writes with strobes while drained, read back, and the load
  task automatic test_read_write(int count);
    int keys[$];
    $display("tb_evb_csr: read and write with strobes");
    foreach (shadow_model[addr]) keys.push_back(addr);
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [ 3:0] strobe;
      logic [31:0] merged;
      addr   = 12'(keys[$urandom_range(keys.size()-1)]);
      data   = $urandom();
      strobe = 4'($urandom());
      // Keep most writes to sane values so the configuration stays valid often
      if ($urandom_range(3) != 0 && addr >= 12'h200) data = data & 32'h0000_001F;
      if ($urandom_range(3) != 0 && addr == WindowAddr) data = data >> $urandom_range(2, 31);
      if ($urandom_range(3) != 0 && (addr == MonCellsAddr || addr == SpyCellsAddr)) begin
        data = data >> $urandom_range(17, 31);
      end
      for (int b = 0; b < 4; b++) begin
        merged[8*b+:8] = strobe[b] ? data[8*b+:8] : shadow_model[addr][8*b+:8];
      end
      apb_write(addr, data, strobe, 1'b0);
      shadow_model[addr] = merged & shadow_mask(addr);
      read_expect(addr, shadow_model[addr], "shadow after write");
      // The load follows in the next drained cycle
      @(posedge clk);
      #1;
      check_active("after load");
    end
    repeat (8) @(posedge clk);
    #1;
    check_active("after writes");
  endtask

  // Count fields keep the full-build widths, and the active copy saturates
  task automatic test_count_widths();
    logic [11:0] addrs[$];
    $display("tb_evb_csr: count field widths");
    addrs = '{12'h114, 12'h118, 12'h11C, 12'h124, 12'h128, 12'h12C, MonCellsAddr};
    for (int c = 0; c < NumClasses; c++) addrs.push_back(12'(class_addr(c, 'h10)));
    foreach (addrs[i]) begin
      logic [31:0] held;
      held = shadow_model[addrs[i]];
      apb_write(addrs[i], 32'hFFFF_FFFF, 4'hF, 1'b0);
      shadow_model[addrs[i]] = shadow_mask(addrs[i]);
      read_expect(addrs[i], shadow_model[addrs[i]], "count field of all ones");
      @(posedge clk);
      #1;
      check_active("count field of all ones");
      apb_write(addrs[i], shadow_mask(addrs[i]) & ~32'h1, 4'h3, 1'b0);
      shadow_model[addrs[i]] = shadow_mask(addrs[i]) & ~32'h1;
      read_expect(addrs[i], shadow_model[addrs[i]], "count field with its top bit set");
      apb_write(addrs[i], held, 4'hF, 1'b0);
      shadow_model[addrs[i]] = held;
      read_expect(addrs[i], held, "count field restored");
      @(posedge clk);
      #1;
      check_active("count field restored");
    end

    // Status counts at the largest values of the build
    @(negedge clk);
    free_cells = NumCells;
    free_handles = NumHandles;
    cam_used = NumCamEntries;
    read_expect(12'h018, NumCells, "FREE_CELLS");
    read_expect(12'h01C, NumHandles, "FREE_HANDLES");
    read_expect(12'h020, NumCamEntries, "CAM_USED");
    @(negedge clk);
    cam_used = '0;

    // Statistics of ports the build lacks read zero without an error
    for (int p = NumPorts; p < MapPorts; p++) begin
      for (int k = 0; k < 4; k++) read_expect(12'h400 + 16 * p + 4 * k, 0, "absent port statistic");
    end
  endtask

  // Addresses outside the map
  task automatic test_unmapped(int count);
    int hits;
    $display("tb_evb_csr: unmapped addresses");
    hits = 0;
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      bit error;
      bit mapped;
      addr = 12'($urandom());
      if (i < 8) begin
        addr = (i < 4) ? 12'h02C : 12'h101 + 12'(i);
      end else if (i < 16) begin
        addr = 12'(MonStatBase + 16 * (i % 4) + 12);
      end else if (i < 20) begin
        addr = (i < 18) ? 12'h044 : 12'h144;
      end else if (i < 28) begin
        addr = (i < 26) ? 12'h0B0 : 12'h0BC;
      end else if (i < 24) begin
        addr = 12'(class_addr(i % 4, 'h1C));
      end
      mapped = is_mapped(addr);
      if (mapped) continue;
      hits++;
      apb_read(addr, data, error);
      expect_equal($sformatf("pslverr of a read at 0x%0h", addr), 64'(error), 1);
      expect_equal($sformatf("data of a read at 0x%0h", addr), data, 0);
      apb_write(addr, $urandom(), 4'hF, 1'b1);
    end
    if (hits < count / 4) fail("too few unmapped addresses drawn");
  endtask

  function automatic bit is_mapped(logic [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= 12'h028 || (addr >= 12'h030 && addr <= 12'h03C) || addr == MonChargedAddr) return 1;
    if (addr >= 12'h080 && addr <= 12'h0AC) return 1;
    if (addr >= 12'h100 && addr <= SpyCellsAddr) return 1;
    if (addr >= 12'h200 && addr < 12'h280 && (addr & 12'h1F) <= 12'h18) return 1;
    if (addr >= MonStatBase && addr < 12'h600 && (addr & 12'hC) != 12'hC) return 1;
    if (addr >= 12'h400 && addr < 12'h400 + 16 * MapPorts) return 1;
    if (addr >= 12'h500 && addr < 12'h580 + 4 * GlobalStats) return 1;
    if (addr >= 12'h600 && addr < 12'h618) return 1;
    return 0;
  endfunction

  // Shadowed writes and run starts while not drained
  task automatic test_reject(int count);
    int keys[$];
    int count_before;
    $display("tb_evb_csr: rejected writes while not drained");
    foreach (shadow_model[addr]) keys.push_back(addr);
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr;
      cfg_t held;
      addr = 12'(keys[$urandom_range(keys.size()-1)]);
      set_drained(0);
      repeat (2) @(posedge clk);
      held = cfg;
      if ($urandom_range(3) == 0) begin
        count_before = run_starts_seen;
        apb_write(12'h004, 32'h1, 4'h1, 1'b1);
        repeat (2) @(posedge clk);
        if (run_starts_seen != count_before) fail("run start pulsed while not drained");
      end else begin
        apb_write(addr, $urandom(), 4'hF, 1'b1);
      end
      global_model[5]++;
      irq_model[0] = 1'b1;
      read_expect(addr, shadow_model[addr], "shadow after rejected write");
      if (cfg != held) fail("active configuration changed while not drained");
      // Live registers stay writable
      apb_write(12'h010, 32'hFF, 4'h1, 1'b0);
      irq_enable_model = 8'hFF;
      set_drained(1);
      repeat (3) @(posedge clk);
    end
    read_expect(12'h594, global_model[5], "CFG_REJECTS");
    read_expect(12'h00C, 32'(irq_model), "IRQ_STATUS after rejects");
    if (!irq) fail("irq_o low with CFG_REJECT enabled");
    apb_write(12'h00C, 32'h1, 4'h1, 1'b0);
    irq_model[0] = 1'b0;
    read_expect(12'h00C, 32'(irq_model), "IRQ_STATUS after W1C");
    count_before = run_starts_seen;
    apb_write(12'h004, 32'h1, 4'h1, 1'b0);
    repeat (2) @(posedge clk);
    if (run_starts_seen != count_before + 1) fail("run start did not pulse once while drained");
  endtask

  // The active copy keeps its value until the block is drained again
  task automatic test_load_timing();
    logic [11:0] addr;
    cfg_t held;
    int waited;
    $display("tb_evb_csr: load timing");
    addr = class_addr($urandom_range(NumClasses - 1), 'h0C);
    apb_write(addr, 32'h1, 4'hF, 1'b0);
    shadow_model[addr] = 32'h1;
    set_drained(0);
    held = cfg;
    repeat (20) @(posedge clk);
    if (cfg != held) fail("active configuration loaded while not drained");
    set_drained(1);
    waited = 0;
    while (cfg.cls[addr[6:5]].frag_max_cells != 1 && waited < 20) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited > 1) fail($sformatf("load took %0d cycles after the block drained", waited));
    check_active("after drained again");
    apb_write(addr, 32'h10, 4'hF, 1'b0);
    shadow_model[addr] = 32'h10;
    repeat (8) @(posedge clk);
    #1;
    check_active("restored");
  endtask

  // Counters, busy time, clear and leak checks
  task automatic test_counters(int cycles);
    $display("tb_evb_csr: statistics counters and clear");
    pulses_on = 1;
    repeat (cycles) @(posedge clk);
    pulses_on = 0;
    repeat (4) @(posedge clk);
    read_counters("counting");
    for (int k = 0; k < NumBusyCauses; k++) begin
      @(negedge clk);
      busy_time[k] = $urandom();
      read_expect(12'h600 + 4 * k, busy_time[k], "BUSY_TIME");
    end
    // Clear while pulses go on
    pulses_on = 1;
    repeat (50) @(posedge clk);
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (30) @(posedge clk);
    pulses_on = 0;
    repeat (4) @(posedge clk);
    read_counters("after clear");
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_counters("after quiet clear");
  endtask

  task automatic read_counters(string when);
    for (int p = 0; p < MapPorts; p++) begin
      for (int k = 0; k < 4; k++) begin
        logic [31:0] expected;
        expected = 0;
        if (p < NumPorts) expected = port_model[p][k];
        read_expect(12'h400 + 16 * p + 4 * k, expected, {when, " port statistic"});
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < 8; k++) begin
        read_expect(12'h500 + 32 * c + 4 * k, class_model[c][k], {when, " class statistic"});
      end
    end
    for (int k = 0; k < GlobalStats; k++) begin
      read_expect(12'h580 + 4 * k, global_model[k], {when, " global statistic"});
    end
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < MonStatCount; k++) begin
        read_expect(12'(MonStatBase + 16 * c + 4 * k), mon_model[c][k], {
                    when, " monitoring statistic"});
      end
    end
  endtask

  // Fill the error queue past full, then empty it
  task automatic test_error_queue();
    logic [31:0] data;
    bit error;
    int count;
    $display("tb_evb_csr: error queue");
    record_percent = 60;
    records_on = 1;
    while (queue_model.size() < QueueDepth || lost_model < 5) @(posedge clk);
    records_on = 0;
    repeat (2) @(posedge clk);
    read_expect(12'h024, QueueDepth, "ERR_COUNT when full");
    if (!error_queue_full) fail("error_queue_full_o low with a full queue");
    read_expect(12'h590, global_model[4], "ERR_RECORDS_LOST");
    read_expect(12'h00C, 32'(irq_model) | 32'h10, "IRQ_STATUS with records");
    // Pop in order while new records arrive now and then
    record_percent = 3;
    records_on = 1;
    count = 0;
    while (queue_model.size() > 0 && count < 400) begin
      logic [31:0] words[4];
      if (count == 200) records_on = 0;
      for (int w = 0; w < 4; w++) begin
        apb_read(12'h030 + 4 * w, data, error);
        if (queue_model.size() == 0) break;
        expect_equal($sformatf("ERR_HEAD%0d", w), data, queue_model[0][w]);
      end
      apb_write(12'h028, 32'h0, 4'h0, 1'b0);
      void'(queue_model.pop_front());
      count++;
    end
    records_on = 0;
    repeat (2) @(posedge clk);
    while (queue_model.size() > 0) begin
      apb_write(12'h028, 32'h0, 4'h0, 1'b0);
      void'(queue_model.pop_front());
    end
    read_expect(12'h024, 0, "ERR_COUNT when empty");
    for (int w = 0; w < 4; w++) read_expect(12'h030 + 4 * w, 0, "ERR_HEAD when empty");
    apb_write(12'h028, 32'h0, 4'hF, 1'b0);
    read_expect(12'h024, 0, "ERR_COUNT after a pop of an empty queue");
    if (error_queue_full) fail("error_queue_full_o high with an empty queue");
  endtask

  // Interrupt causes, enables and W1C
  task automatic test_interrupts();
    $display("tb_evb_csr: interrupts");
    apb_write(12'h00C, 32'hFF, 4'h1, 1'b0);
    irq_model = '0;
    apb_write(12'h010, 32'h0, 4'h1, 1'b0);
    irq_enable_model = '0;
    read_expect(12'h00C, 0, "IRQ_STATUS cleared");
    for (int cause = 0; cause < NumCauses; cause++) begin
      if (cause == 0 || cause == 4 || cause == 5) continue;
      // Drive after the stimulus process, which also writes at the falling edge
      @(negedge clk);
      #2;
      case (cause)
        1: buffer_ecc.uncorrectable = 2'b01;
        2: double_free = 3'd1;
        3: begin
          leak = 1'b1;
          leak_cells = 3;
        end
        SpyFrozenCause: spy_freeze = 1'b1;
        default: link_ecc.corrected = 2'b10;
      endcase
      @(negedge clk);
      #2;
      buffer_ecc = '0;
      link_ecc = '0;
      double_free = '0;
      leak = 1'b0;
      spy_freeze = 1'b0;
      irq_model[cause] = 1'b1;
      #1;
      if (irq) fail($sformatf("irq_o high with cause %0d not enabled", cause));
      apb_write(12'h010, 32'(1 << cause), 4'h1, 1'b0);
      #1;
      if (!irq) fail($sformatf("irq_o low with cause %0d enabled", cause));
      read_expect(12'h00C, 32'(irq_model), "IRQ_STATUS");
      apb_write(12'h00C, 32'(1 << cause), 4'h1, 1'b0);
      irq_model[cause] = 1'b0;
      #1;
      if (irq) fail($sformatf("irq_o high after cause %0d was cleared", cause));
      apb_write(12'h010, 32'h0, 4'h1, 1'b0);
    end
    // The record cause follows the queue
    apb_write(12'h010, 32'h10, 4'h1, 1'b0);
    @(negedge clk);
    err_valid = 2'b01;
    err = '0;
    @(negedge clk);
    err_valid = '0;
    #1;
    if (!irq) fail("irq_o low with a record queued");
    apb_write(12'h00C, 32'h10, 4'h1, 1'b0);
    read_expect(12'h00C, 32'h10, "ERR_RECORD is a level");
    apb_write(12'h028, 32'h0, 4'h0, 1'b0);
    void'(queue_model.pop_front());
    #1;
    if (irq) fail("irq_o high after the queue emptied");
    // BUSY_FORCE and strobes on live registers
    apb_write(12'h004, 32'h2, 4'h2, 1'b0);
    if (busy_force) fail("BUSY_FORCE set with its byte strobe clear");
    apb_write(12'h004, 32'h2, 4'h1, 1'b0);
    if (!busy_force) fail("BUSY_FORCE not set");
    read_expect(12'h004, 32'h2, "CTRL");
    apb_write(12'h004, 32'h0, 4'h1, 1'b0);
    apb_write(12'h000, 32'h0, 4'hF, 1'b0);
    read_expect(12'h000, 32'hEB0C_0001, "ID after a write");
    read_counters("after interrupts");
  endtask

  // Drive one cause for the cycle in which the write to IRQ_STATUS takes effect
  task automatic raise_in_clear_cycle(int cause, logic [31:0] clear_bits);
    bit meet;
    fork
      apb_write(12'h00C, clear_bits, 4'h1, 1'b0);
      begin
        // Drive after the stimulus process, which also writes at the falling edge
        @(negedge clk);
        @(negedge clk);
        #2;
        case (cause)
          1: buffer_ecc.uncorrectable = 2'b10;
          2: double_free = 3'd2;
          3: begin
            leak = 1'b1;
            leak_cells = 5;
          end
          4, 5: begin
            err_valid = 1;
            err = '0;
            err[0].kind = error_type_e'(1);
          end
          SpyFrozenCause: spy_freeze = 1'b1;
          default: link_ecc.corrected = 2'b01;
        endcase
        #2;
        meet = dut.write_commit && (dut.addr_q == 12'h00C);
        @(negedge clk);
        #2;
        buffer_ecc = '0;
        link_ecc = '0;
        double_free = '0;
        leak = 1'b0;
        err_valid = '0;
        spy_freeze = 1'b0;
      end
    join
    checks++;
    if (!meet) fail($sformatf("cause %0d was not raised in the cycle of its clear", cause));
  endtask

  // A cause raised in the cycle of the write that clears it stays set
  task automatic test_interrupt_meets_clear();
    $display("tb_evb_csr: interrupt causes raised as they are cleared");
    apb_write(12'h00C, 32'hFF, 4'h1, 1'b0);
    irq_model = '0;
    read_expect(12'h00C, 0, "IRQ_STATUS before the meets");

    // Data causes, once already pending and once not
    foreach (DataCauses[i]) begin
      for (int pending = 0; pending < 2; pending++) begin
        int cause;
        cause = DataCauses[i];
        apb_write(12'h010, 32'(1 << cause), 4'h1, 1'b0);
        irq_enable_model = 8'(1 << cause);
        if (pending != 0) begin
          raise_in_clear_cycle(cause, 32'h0);
          read_expect(12'h00C, 32'(1 << cause), "IRQ_STATUS with the cause pending");
        end
        raise_in_clear_cycle(cause, 32'hFF);
        irq_model = 8'(1 << cause);
        read_expect(12'h00C, 32'(irq_model), $sformatf(
                    "IRQ_STATUS after cause %0d met its clear", cause));
        #1;
        if (!irq) fail($sformatf("irq_o low after cause %0d met its clear", cause));
        apb_write(12'h00C, 32'(1 << cause), 4'h1, 1'b0);
        irq_model = '0;
        read_expect(12'h00C, 0, $sformatf("IRQ_STATUS after cause %0d was cleared alone", cause));
      end
    end
    apb_write(12'h010, 32'h0, 4'h1, 1'b0);
    irq_enable_model = '0;

    // ERR_RECORD: a record queued in the cycle of a write of 1 keeps the level
    raise_in_clear_cycle(4, 32'h10);
    read_expect(12'h00C, 32'h10, "IRQ_STATUS after a record met the write of ERR_RECORD");
    read_expect(12'h024, 1, "ERR_COUNT after a record met the write of ERR_RECORD");
    apb_write(12'h028, 32'h0, 4'h0, 1'b0);
    void'(queue_model.pop_front());
    read_expect(12'h00C, 0, "IRQ_STATUS after the record was taken");

    // ERR_RECORD_LOST: a record lost to a full queue in the cycle of the clear
    record_percent = 100;
    records_on = 1;
    while (queue_model.size() < QueueDepth) @(posedge clk);
    records_on = 0;
    repeat (2) @(posedge clk);
    apb_write(12'h00C, 32'h20, 4'h1, 1'b0);
    irq_model[5] = 1'b0;
    read_expect(12'h00C, 32'h10, "IRQ_STATUS with a full queue");
    raise_in_clear_cycle(5, 32'h20);
    read_expect(12'h00C, 32'h30, "IRQ_STATUS after a lost record met its clear");
    apb_write(12'h00C, 32'h20, 4'h1, 1'b0);
    irq_model[5] = 1'b0;
    while (queue_model.size() > 0) begin
      apb_write(12'h028, 32'h0, 4'h0, 1'b0);
      void'(queue_model.pop_front());
    end
    read_expect(12'h00C, 0, "IRQ_STATUS after the queue emptied");
    read_expect(12'h590, global_model[4], "ERR_RECORDS_LOST");

    // CFG_REJECT is raised by a write, so the nearest clear is the next transfer
    set_drained(0);
    repeat (2) @(posedge clk);
    apb_write(12'h100, 32'h1, 4'hF, 1'b1);
    global_model[5]++;
    apb_write(12'h00C, 32'h1, 4'h1, 1'b0);
    read_expect(12'h00C, 0, "IRQ_STATUS after a reject and the clear that follows it");
    set_drained(1);
    repeat (3) @(posedge clk);
    read_expect(12'h594, global_model[5], "CFG_REJECTS");
  endtask

  // Read STATUS and compare its CFG_INVALID bit
  task automatic status_expect(bit invalid, string what);
    logic [31:0] data;
    bit error;
    apb_read(12'h008, data, error);
    if (error) fail($sformatf("read of STATUS %s returned pslverr", what));
    expect_equal($sformatf("STATUS.CFG_INVALID %s", what), data[1], invalid);
  endtask

  // Write ID_WINDOW while drained and check the copy loaded in the next cycle
  task automatic window_write(logic [31:0] data, logic [3:0] strobe, logic [31:0] stored);
    apb_write(WindowAddr, data, strobe, 1'b0);
    shadow_model[WindowAddr] = stored;
    read_expect(WindowAddr, stored, "ID_WINDOW read back");
    @(posedge clk);
    #1;
    check_active($sformatf("ID_WINDOW 0x%0h", stored));
  endtask

  // ID_WINDOW reset value, read back, range and rejected writes
  task automatic test_id_window();
    logic [31:0] values[8];
    bit invalid[8];
    logic [31:0] data;
    bit error;
    cfg_t held;
    $display("tb_evb_csr: ID_WINDOW");

    // Reset value
    read_expect(WindowAddr, WindowReset, "ID_WINDOW after reset");
    expect_equal("id_window after reset", cfg.id_window, WindowReset);
    status_expect(1'b0, "after reset");

    // Values around the range, with the validity the range gives
    values = '{
        32'd1,
        32'h2000_0000,
        32'h2000_0001,
        32'd0,
        32'h1FFF_FFFF,
        32'h7FFF_FFFF,
        32'h4000_0000,
        32'd65536
    };
    invalid = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0};
    foreach (values[i]) begin
      $display("tb_evb_csr: ID_WINDOW of 0x%08h", values[i]);
      window_write(values[i], 4'hF, values[i]);
      expect_equal($sformatf("invalid with ID_WINDOW 0x%0h", values[i]), cfg.invalid, invalid[i]);
      status_expect(invalid[i], $sformatf("with ID_WINDOW 0x%0h", values[i]));
    end

    // Bit 31 is not stored, and byte strobes merge
    window_write(32'hFFFF_FFFF, 4'hF, 32'h7FFF_FFFF);
    status_expect(1'b1, "with all ones written");
    window_write(32'hA000_0000, 4'h8, 32'h20FF_FFFF);
    status_expect(1'b1, "with 0x20FFFFFF");
    window_write(32'h0000_0000, 4'h7, 32'h2000_0000);
    status_expect(1'b0, "with 2^29 left by byte writes");
    window_write(32'h0000_1200, 4'hA, 32'h0000_1200);
    status_expect(1'b0, "with 0x1200");

    // The word above the global shadowed block is not mapped
    apb_read(12'h144, data, error);
    expect_equal("pslverr of a read at 0x144", 64'(error), 1);
    expect_equal("data of a read at 0x144", data, 0);

    // Writes under traffic are rejected and leave both copies
    foreach (values[i]) begin
      if (i > 3) break;
      set_drained(0);
      repeat (2) @(posedge clk);
      held = cfg;
      apb_write(WindowAddr, values[i], 4'hF, 1'b1);
      global_model[5]++;
      irq_model[0] = 1'b1;
      read_expect(WindowAddr, 32'h0000_1200, "ID_WINDOW after a rejected write");
      repeat (2) @(posedge clk);
      if (cfg != held) fail("active configuration changed by a rejected ID_WINDOW write");
      expect_equal("id_window after a rejected write", cfg.id_window, 32'h1200);
      set_drained(1);
      repeat (3) @(posedge clk);
      #1;
      check_active("after a rejected ID_WINDOW write");
      status_expect(1'b0, "after a rejected ID_WINDOW write");
    end
    read_expect(12'h594, global_model[5], "CFG_REJECTS after ID_WINDOW writes");

    // Back to the reset value
    window_write(WindowReset, 4'hF, WindowReset);
    status_expect(1'b0, "with the reset value written back");
    apb_write(12'h00C, 32'h1, 4'h1, 1'b0);
    irq_model[0] = 1'b0;

    // Leave the statistics as reset left them for the tests that follow
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_expect(12'h594, 0, "CFG_REJECTS after the clear");
  endtask

  // Raise the out-of-window pulse for the next cycles given, one bit a cycle
  task automatic out_of_window_pulses(int count, int gap_percent);
    int raised;
    raised = 0;
    while (raised < count) begin
      // Drive after the stimulus process, which also writes at the falling edge
      @(negedge clk);
      #2;
      table_stat = '0;
      if ($urandom_range(99) >= gap_percent) begin
        table_stat.out_of_window = 1'b1;
        table_stat.header_cls = class_t'($urandom_range(NumClasses - 1));
        raised++;
      end
    end
    @(negedge clk);
    #2;
    table_stat = '0;
  endtask

  // OUT_OF_WINDOW_FRAGS counts each pulse, clears, and loses the one that meets the clear
  task automatic test_out_of_window();
    bit meet;
    $display("tb_evb_csr: OUT_OF_WINDOW_FRAGS");
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_expect(OutOfWindowAddr, 0, "OUT_OF_WINDOW_FRAGS after a clear");

    // Single and back-to-back pulses
    out_of_window_pulses(25, 50);
    out_of_window_pulses(12, 0);
    repeat (4) @(posedge clk);
    read_expect(OutOfWindowAddr, 37, "OUT_OF_WINDOW_FRAGS after 37 pulses");
    expect_equal("model OUT_OF_WINDOW_FRAGS", global_model[10], 37);
    read_expect(12'h5A4, 0, "OUT_OF_ORDER_FULL beside OUT_OF_WINDOW_FRAGS");
    read_expect(12'h514, 0, "ORPHAN_FRAGS of class 0 beside OUT_OF_WINDOW_FRAGS");

    // A clear empties it
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_expect(OutOfWindowAddr, 0, "OUT_OF_WINDOW_FRAGS after the clear");
    out_of_window_pulses(5, 0);
    repeat (4) @(posedge clk);
    read_expect(OutOfWindowAddr, 5, "OUT_OF_WINDOW_FRAGS counting after the clear");

    // Pulses in the cycle before the clear, in its cycle and in the cycle after:
    // the first two are cleared and only the last one counts
    meet = 1'b0;
    fork
      apb_write(12'h004, 32'h4, 4'h1, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        for (int k = 0; k < 3; k++) begin
          #2;
          table_stat = '0;
          table_stat.out_of_window = 1'b1;
          if (k == 1) meet = stats_clear;
          @(negedge clk);
        end
        #2;
        table_stat = '0;
      end
    join
    checks++;
    if (!meet) fail("out-of-window pulse did not meet the clear");
    repeat (4) @(posedge clk);
    read_expect(OutOfWindowAddr, 1, "OUT_OF_WINDOW_FRAGS after a pulse met the clear");
    expect_equal("model OUT_OF_WINDOW_FRAGS after the meet", global_model[10], 1);
    read_counters("after the out-of-window clear");
  endtask

  // Write a shadowed register while drained and check the copy loaded next
  task automatic shadow_write(logic [11:0] addr, logic [31:0] data);
    apb_write(addr, data, 4'hF, 1'b0);
    shadow_model[addr] = data & shadow_mask(addr);
    read_expect(addr, shadow_model[addr], "shadow read back");
    @(posedge clk);
    #1;
    check_active($sformatf("0x%0h written with 0x%0h", addr, data));
  endtask

  // Write one monitoring setting and compare CFG_INVALID with the rule
  task automatic monitor_case(logic [11:0] addr, logic [31:0] data, bit invalid, string what);
    $display("tb_evb_csr: monitoring setting: %s", what);
    shadow_write(addr, data);
    expect_equal({"invalid with ", what}, cfg.invalid, invalid);
    status_expect(invalid, what);
  endtask

  // Send one set of choices through both slots and wait for the counters
  task automatic choice_pulse(mon_stat_t choices);
    @(negedge clk);
    #2;
    mon_stat = choices;
    @(negedge clk);
    #2;
    mon_stat = '0;
  endtask

  // Monitoring registers, their validity rules and their statistics
  task automatic test_monitor();
    logic [31:0] data;
    bit error;
    mon_stat_t choices;
    $display("tb_evb_csr: monitoring registers");

    // Start from the reset values, which the tests before may have changed
    begin
      logic [31:0] reset_values[int];
      shadow_model_saved = shadow_model;
      reset_model_shadow();
      reset_values = shadow_model;
      shadow_model = shadow_model_saved;
      foreach (reset_values[addr]) begin
        if (shadow_model[addr] != reset_values[addr]) shadow_write(12'(addr), reset_values[addr]);
      end
    end
    read_expect(MonDestAddr, 0, "MON_DEST at its reset value");
    read_expect(MonCellsAddr, NumCells / 8, "MON_CELLS at its reset value");
    read_expect(MonQuantumAddr, 16384, "MON_QUANTUM at its reset value");
    for (int c = 0; c < NumClasses; c++) begin
      read_expect(12'(class_addr(c, 'h18)), 0, "MON_PRESCALE at its reset value");
    end
    check_active("monitoring reset");
    status_expect(1'b0, "with the reset values");
    foreach (mon_model[c, k]) begin
      read_expect(12'(MonStatBase + 16 * c + 4 * k), mon_model[c][k], "monitoring statistic");
    end
    foreach (DataCauses[i]) begin
      @(negedge clk);
      mon_charged = cell_count_t'((i == 0) ? NumCells : $urandom_range(NumCells));
      read_expect(MonChargedAddr, 32'(mon_charged), "MON_CHARGED");
    end
    apb_write(MonChargedAddr, 32'hFFFF_FFFF, 4'hF, 1'b0);
    read_expect(MonChargedAddr, 32'(mon_charged), "MON_CHARGED after a write");
    @(negedge clk);
    mon_charged = '0;

    // Destination rule, which applies only once a class is monitored
    monitor_case(12'h108, 32'h6, 1'b0, "DEST_ENABLE 0x6 and no prescale");
    monitor_case(12'(class_addr(2, 'h18)), 32'd5, 1'b1, "prescale 5 and MON_DEST 0 disabled");
    monitor_case(MonDestAddr, 32'd1, 1'b0, "MON_DEST 1 enabled");
    monitor_case(MonDestAddr, 32'd3, 1'b1, "MON_DEST 3 disabled");
    monitor_case(MonDestAddr, 32'hFFFF_FFFE, 1'b0, "MON_DEST 2 from the low bits");
    monitor_case(12'h108, 32'h0, 1'b1, "DEST_ENABLE zero and MON_DEST 2");
    monitor_case(MonDestAddr, 32'd0, 1'b0, "DEST_ENABLE zero and MON_DEST 0");
    monitor_case(12'(class_addr(2, 'h18)), 32'h0, 1'b0, "prescale back to 0");
    monitor_case(MonDestAddr, 32'd3, 1'b0, "MON_DEST 3 with no prescale");
    monitor_case(12'(class_addr(0, 'h18)), 32'hFFFF, 1'b1, "prescale 0xFFFF and MON_DEST 3");
    monitor_case(12'h108, 32'hF, 1'b0, "every destination enabled");
    monitor_case(MonQuantumAddr, 32'h1234_5678, 1'b0, "MON_QUANTUM written");

    // Cap rule
    monitor_case(MonCellsAddr, NumCells, 1'b0, "MON_CELLS equal to the cells");
    monitor_case(MonCellsAddr, NumCells + 1, 1'b1, "MON_CELLS one above the cells");
    monitor_case(MonCellsAddr, 32'hFFFF, 1'b1, "MON_CELLS of all ones");
    monitor_case(MonCellsAddr, 0, 1'b0, "MON_CELLS zero");

    // Rejected while not drained
    set_drained(0);
    repeat (2) @(posedge clk);
    apb_write(MonCellsAddr, NumCells + 1, 4'hF, 1'b1);
    apb_write(12'(class_addr(1, 'h18)), 32'h7, 4'hF, 1'b1);
    global_model[5] += 2;
    irq_model[0] = 1'b1;
    read_expect(MonCellsAddr, 0, "MON_CELLS after a rejected write");
    set_drained(1);
    repeat (3) @(posedge clk);
    #1;
    check_active("after rejected monitoring writes");

    // Back to the reset values
    monitor_case(MonCellsAddr, NumCells / 8, 1'b0, "MON_CELLS reset value");
    monitor_case(12'(class_addr(0, 'h18)), 0, 1'b0, "prescale of class 0 back to 0");
    monitor_case(MonDestAddr, 0, 1'b0, "MON_DEST back to 0");
    monitor_case(MonQuantumAddr, 16384, 1'b0, "MON_QUANTUM back");
    apb_write(12'h00C, 32'h1, 4'h1, 1'b0);
    irq_model[0] = 1'b0;

    // Statistics of the choices, two slots of one class included
    $display("tb_evb_csr: monitoring statistics");
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    choices = '0;
    choices.copied = 2'b11;
    choices.cls = {class_t'(1), class_t'(1)};
    choice_pulse(choices);
    choices = '0;
    choices.copied[0] = 1'b1;
    choices.skip_charge[1] = 1'b1;
    choices.cls = {class_t'(3), class_t'(3)};
    choice_pulse(choices);
    choices = '0;
    choices.skip_queue = 2'b11;
    choices.cls = {class_t'(0), class_t'(2)};
    choice_pulse(choices);
    repeat (4) @(posedge clk);
    read_expect(12'(MonStatBase + 16 * 1), 2, "MON_COPIES of class 1");
    read_expect(12'(MonStatBase + 16 * 3), 1, "MON_COPIES of class 3");
    read_expect(12'(MonStatBase + 16 * 3 + 8), 1, "MON_SKIPS_CHARGE of class 3");
    read_expect(12'(MonStatBase + 16 * 0 + 4), 1, "MON_SKIPS_QUEUE of class 0");
    read_expect(12'(MonStatBase + 16 * 2 + 4), 1, "MON_SKIPS_QUEUE of class 2");
    read_expect(12'(MonStatBase + 16 * 2), 0, "MON_COPIES of class 2");
    for (int c = 0; c < NumClasses; c++) begin
      apb_read(12'(MonStatBase + 16 * c + 12), data, error);
      expect_equal($sformatf("pslverr of a read at 0x%0h", MonStatBase + 16 * c + 12), 64'(error),
                   1);
    end

    // Copies sent are not events sent
    $display("tb_evb_csr: EVENTS_SENT without copies");
    @(negedge clk);
    #2;
    for (int d = 0; d < NumDests; d++) begin
      egress_stat[d] = '0;
      egress_stat[d].sent = 1'b1;
      egress_stat[d].cls = class_t'(2);
      egress_stat[d].copy = (d != 1);
    end
    @(negedge clk);
    #2;
    egress_stat = '0;
    egress_stat[3].sent = 1'b1;
    egress_stat[3].copy = 1'b1;
    egress_stat[3].cls = class_t'(0);
    @(negedge clk);
    #2;
    egress_stat = '0;
    repeat (4) @(posedge clk);
    read_expect(12'h500 + 32 * 2 + 4, 1, "EVENTS_SENT of class 2 with three copies beside it");
    read_expect(12'h500 + 4, 0, "EVENTS_SENT of class 0 after a copy alone");

    // Random choices, then a clear
    pulses_on = 1;
    repeat (500) @(posedge clk);
    pulses_on = 0;
    repeat (4) @(posedge clk);
    read_counters("monitoring counting");
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_counters("monitoring after clear");
  endtask

  // Expected read value of a spy register from the model and the spy's inputs
  function automatic logic [31:0] spy_expected(logic [11:0] addr);
    logic [31:0] value;
    value = 0;
    case (addr)
      12'h080: value[5:4] = spy_mode_model;
      12'h084: value = spy_match_model;
      12'h088:
      value[4:0] = {
        spy_flags.timeout, spy_flags.link_error, spy_flags.data_error, spy_frozen, spy_armed
      };
      12'h08C: value = 32'(spy_charged);
      12'h090: value = spy_record.event_id;
      12'h094: begin
        value[11:0] = spy_record.bcid;
        value[17:16] = spy_record.cls;
        value[21:20] = spy_record.dest;
        value[28:24] = {
          spy_record.status.partial,
          spy_record.status.truncated,
          spy_record.status.bcid_mismatch,
          spy_record.status.fragment_error,
          spy_record.status.data_error
        };
      end
      12'h098: value = {16'(spy_record.expected), 16'(spy_record.received)};
      12'h09C: value[3:0] = spy_select_model;
      12'h0A8: value[11:0] = spy_word_model;
      default: ;
    endcase
    return value;
  endfunction

  // Merge written bytes into a model value
  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  // Write a spy register, update the model, and check the commands and the
  // arming values in the cycle after the access phase. A release pulses only
  // when FROZEN, held steady here, was set at the write's setup phase.
  task automatic spy_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    bit arm;
    bit disarm;
    bit unfreeze;
    arm = 0;
    disarm = 0;
    unfreeze = 0;
    apb_write(addr, data, strobe, 1'b0);
    case (addr)
      12'h080: begin
        if (strobe[0]) begin
          arm = data[0] && !data[1];
          disarm = data[1];
          unfreeze = data[2] && spy_frozen;
          if (data[0]) spy_mode_model = data[5:4];
        end
      end
      12'h084: spy_match_model = merge_bytes(spy_match_model, data, strobe);
      12'h09C: spy_select_model = 4'(merge_bytes(32'(spy_select_model), data, strobe));
      12'h0A8: spy_word_model = 12'(merge_bytes(32'(spy_word_model), data, strobe));
      default: ;
    endcase
    expect_equal($sformatf("arm pulse after 0x%0h written with 0x%0h", addr, data), spy_ctrl.arm,
                 arm);
    expect_equal("disarm pulse", spy_ctrl.disarm, disarm);
    expect_equal("unfreeze pulse", spy_ctrl.unfreeze, unfreeze);
    expect_equal("mode after a write", spy_ctrl.mode, spy_mode_model);
    expect_equal("match after a write", spy_ctrl.match, spy_match_model);
    @(posedge clk);
    #1;
    if (spy_ctrl.arm || spy_ctrl.disarm || spy_ctrl.unfreeze) begin
      fail("spy command still high two cycles after the write");
    end
  endtask

  task automatic spy_read_expect(logic [11:0] addr, string what);
    read_expect(addr, spy_expected(addr), what);
  endtask

  // Drive the spy's state and record with random values
  task automatic spy_random_state();
    @(negedge clk);
    spy_armed   = $urandom_range(1);
    spy_frozen  = $urandom_range(1);
    spy_flags   = spy_flags_t'($urandom());
    spy_charged = cell_count_t'($urandom_range(NumCells));
    spy_record  = event_rec_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // Reset values, masks, strobes and commands of the live spy registers
  task automatic test_spy_registers(int count);
    logic [11:0] writable[4];
    logic [11:0] read_only[8];
    int arms;
    int disarms;
    int unfreezes;
    $display("tb_evb_csr: spy registers after reset");
    for (int a = 12'h080; a <= 12'h09C; a += 4) read_expect(12'(a), 0, "spy register after reset");
    read_expect(12'h0A8, 0, "SPY_WORD after reset");
    read_expect(SpyCellsAddr, NumCells / 8, "SPY_CELLS after reset");
    read_expect(SpyMissesAddr, global_model[SpyMissesIndex], "SPY_MISSES");
    expect_equal("spy mode after reset", spy_ctrl.mode, 0);
    expect_equal("spy match after reset", spy_ctrl.match, 0);

    $display("tb_evb_csr: spy register writes with strobes");
    writable = '{12'h080, 12'h084, 12'h09C, 12'h0A8};
    read_only = '{12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h0A0, 12'h0A4, 12'h0AC};
    arms = arm_pulses;
    disarms = disarm_pulses;
    unfreezes = unfreeze_pulses;
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [ 3:0] strobe;
      if ($urandom_range(3) == 0) begin
        addr = read_only[$urandom_range(7)];
        if ($urandom_range(1) == 0) spy_random_state();
      end else begin
        addr = writable[$urandom_range(3)];
      end
      data   = $urandom();
      strobe = ($urandom_range(2) == 0) ? 4'($urandom()) : 4'hF;
      spy_write(addr, data, strobe);
      if (addr == 12'h080 && strobe[0]) begin
        arms += data[0] && !data[1];
        disarms += data[1];
        unfreezes += data[2] && spy_frozen;
      end
      if (is_spy_read(1'b0, addr)) begin
        spy_read_expect(writable[$urandom_range(3)], "spy register after a write");
      end else begin
        spy_read_expect(addr, "spy register after a write");
      end
    end
    repeat (2) @(posedge clk);
    expect_equal("arm pulses", arm_pulses, arms);
    expect_equal("disarm pulses", disarm_pulses, disarms);
    expect_equal("unfreeze pulses", unfreeze_pulses, unfreezes);

    // Each command alone and with the others, MODE only with ARM
    spy_write(12'h080, 32'h31, 4'h1);
    spy_read_expect(12'h080, "SPY_CTRL after ARM with mode 3");
    spy_write(12'h080, 32'h24, 4'hF);
    spy_read_expect(12'h080, "SPY_CTRL after RELEASE with mode 2 written");
    spy_write(12'h080, 32'h12, 4'hF);
    spy_read_expect(12'h080, "SPY_CTRL after DISARM with mode 1 written");
    spy_write(12'h080, 32'h23, 4'hF);
    spy_read_expect(12'h080, "SPY_CTRL after ARM and DISARM with mode 2");
    spy_write(12'h080, 32'h07, 4'hE);
    spy_read_expect(12'h080, "SPY_CTRL after a write without its byte strobe");
    spy_write(12'h080, 32'h05, 4'h1);
    spy_read_expect(12'h080, "SPY_CTRL after ARM and RELEASE with mode 0");

    // State and record registers as the spy drives them
    $display("tb_evb_csr: spy status and record registers");
    for (int i = 0; i < count / 4; i++) begin
      spy_random_state();
      for (int a = 12'h088; a <= 12'h098; a += 4) spy_read_expect(12'(a), "spy state register");
    end
    @(negedge clk);
    spy_armed   = 1'b0;
    spy_frozen  = 1'b0;
    spy_flags   = '0;
    spy_charged = '0;
  endtask

  // Descriptor and data reads with wait states, answered after random delays
  task automatic test_spy_reads(int count);
    logic [11:0] reads[3];
    logic [31:0] data;
    bit error;
    int waited;
    $display("tb_evb_csr: spy reads with wait states");
    reads = '{12'h0A0, 12'h0A4, 12'h0AC};
    spy_error_percent = 20;
    waited = 0;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          9
      ))
        0: spy_write(12'h09C, $urandom(), 4'hF);
        1: spy_write(12'h0A8, $urandom(), 4'($urandom()));
        2: spy_read_expect(12'h0A8, "SPY_WORD between spy reads");
        default: ;
      endcase
      apb_read(reads[$urandom_range(2)], data, error);
      if (last_access_cycles > 2) waited++;
    end
    checks++;
    if (waited < count / 4) fail($sformatf("only %0d spy reads had more than one wait", waited));
    spy_read_expect(12'h0A8, "SPY_WORD after the reads");

    // The longest answer the spy may give, and the shortest
    $display("tb_evb_csr: spy reads at the wait limit");
    spy_error_percent = 0;
    spy_delay_fixed   = WaitLimit - 1;
    apb_read(12'h0AC, data, error);
    expect_equal("access cycles at the wait limit", last_access_cycles, WaitLimit);
    spy_error_percent = 100;
    apb_read(12'h0A4, data, error);
    expect_equal("access cycles of an error at the wait limit", last_access_cycles, WaitLimit);
    spy_delay_fixed = 1;
    apb_read(12'h0A0, data, error);
    expect_equal("access cycles of the quickest answer", last_access_cycles, 2);

    // SPY_WORD wraps after its last value, and an error leaves it
    $display("tb_evb_csr: SPY_WORD steps");
    spy_write(12'h0A8, 32'hFFFF_FFFE, 4'h3);
    spy_error_percent = 0;
    for (int i = 0; i < 3; i++) apb_read(12'h0AC, data, error);
    expect_equal("SPY_WORD model after the wrap", spy_word_model, 1);
    spy_read_expect(12'h0A8, "SPY_WORD after the wrap");
    spy_error_percent = 100;
    apb_read(12'h0AC, data, error);
    spy_read_expect(12'h0A8, "SPY_WORD after a data read with an error");
    spy_error_percent = 0;
    apb_read(12'h0A0, data, error);
    apb_read(12'h0A4, data, error);
    spy_read_expect(12'h0A8, "SPY_WORD after descriptor reads");
    spy_delay_fixed   = 0;
    spy_error_percent = 20;
  endtask

  // Live spy writes are taken while the block is not drained, and a write of
  // SPY_CELLS is rejected
  task automatic test_spy_not_drained();
    logic [31:0] data;
    bit error;
    $display("tb_evb_csr: spy writes while not drained");
    set_drained(0);
    repeat (2) @(posedge clk);
    spy_write(12'h084, $urandom(), 4'hF);
    spy_write(12'h09C, $urandom(), 4'hF);
    spy_write(12'h0A8, $urandom(), 4'hF);
    spy_write(12'h080, 32'h21, 4'hF);
    spy_write(12'h080, 32'h04, 4'hF);
    for (int a = 12'h080; a <= 12'h09C; a += 4) spy_read_expect(12'(a), "spy register");
    apb_read(12'h0A0, data, error);
    apb_read(12'h0A4, data, error);
    apb_read(12'h0AC, data, error);
    apb_write(SpyCellsAddr, 32'h1, 4'hF, 1'b1);
    global_model[5]++;
    irq_model[0] = 1'b1;
    read_expect(SpyCellsAddr, shadow_model[SpyCellsAddr], "SPY_CELLS after a rejected write");
    set_drained(1);
    repeat (3) @(posedge clk);
    #1;
    check_active("after a rejected SPY_CELLS write");
    read_expect(12'h594, global_model[5], "CFG_REJECTS after a rejected SPY_CELLS write");
    apb_write(12'h00C, 32'h1, 4'h1, 1'b0);
    irq_model[0] = 1'b0;
  endtask

  // SPY_CELLS is shadowed, saturates into the build and makes the
  // configuration invalid above the number of cells
  task automatic test_spy_cells();
    $display("tb_evb_csr: SPY_CELLS");
    read_expect(SpyCellsAddr, shadow_model[SpyCellsAddr], "SPY_CELLS");
    monitor_case(SpyCellsAddr, NumCells, 1'b0, "SPY_CELLS equal to the cells");
    monitor_case(SpyCellsAddr, NumCells + 1, 1'b1, "SPY_CELLS one above the cells");
    monitor_case(SpyCellsAddr, 32'hFFFF_FFFF, 1'b1, "SPY_CELLS of all ones");
    monitor_case(MonCellsAddr, NumCells + 1, 1'b1, "MON_CELLS and SPY_CELLS both above");
    monitor_case(SpyCellsAddr, 0, 1'b1, "SPY_CELLS zero and MON_CELLS above");
    monitor_case(MonCellsAddr, NumCells / 8, 1'b0, "MON_CELLS back");
    monitor_case(SpyCellsAddr, 32'h0001_0000, 1'b0, "SPY_CELLS of bit 16 alone");
    apb_write(SpyCellsAddr, 32'h0000_1234, 4'h2, 1'b0);
    shadow_model[SpyCellsAddr] = 32'h1200;
    read_expect(SpyCellsAddr, 32'h1200, "SPY_CELLS after a byte write");
    @(posedge clk);
    #1;
    check_active("SPY_CELLS after a byte write");
    monitor_case(SpyCellsAddr, NumCells / 8, 1'b0, "SPY_CELLS reset value");
  endtask

  // SPY_MISSES counts each miss pulse and clears with the statistics
  task automatic test_spy_misses();
    bit meet;
    $display("tb_evb_csr: SPY_MISSES");
    apb_write(12'h004, 32'h4, 4'h1, 1'b0);
    repeat (4) @(posedge clk);
    read_expect(SpyMissesAddr, 0, "SPY_MISSES after a clear");
    for (int i = 0; i < 23; i++) begin
      @(negedge clk);
      #2;
      spy_miss = 1'b1;
      @(negedge clk);
      #2;
      spy_miss = 1'b0;
      repeat ($urandom_range(2)) @(posedge clk);
    end
    repeat (4) @(posedge clk);
    read_expect(SpyMissesAddr, 23, "SPY_MISSES after 23 misses");
    expect_equal("model SPY_MISSES", global_model[SpyMissesIndex], 23);
    read_expect(12'h5A8, global_model[10], "OUT_OF_WINDOW_FRAGS beside SPY_MISSES");

    // Misses before, in and after the cycle of the clear: only the last counts
    meet = 1'b0;
    fork
      apb_write(12'h004, 32'h4, 4'h1, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        for (int k = 0; k < 3; k++) begin
          #2;
          spy_miss = 1'b1;
          if (k == 1) meet = stats_clear;
          @(negedge clk);
        end
        #2;
        spy_miss = 1'b0;
      end
    join
    checks++;
    if (!meet) fail("spy miss did not meet the clear");
    repeat (4) @(posedge clk);
    read_expect(SpyMissesAddr, 1, "SPY_MISSES after a miss met the clear");
    expect_equal("model SPY_MISSES after the meet", global_model[SpyMissesIndex], 1);
  endtask

  // SPY_FROZEN interrupt cause
  task automatic test_spy_interrupt();
    $display("tb_evb_csr: SPY_FROZEN interrupt");
    apb_write(12'h00C, 32'hFF, 4'h1, 1'b0);
    irq_model = '0;
    apb_write(12'h010, 32'h80, 4'h1, 1'b0);
    irq_enable_model = 8'h80;
    read_expect(12'h010, 32'h80, "IRQ_ENABLE with SPY_FROZEN");
    #1;
    if (irq) fail("irq_o high before a freeze");
    @(negedge clk);
    #2;
    spy_freeze = 1'b1;
    @(negedge clk);
    #2;
    spy_freeze = 1'b0;
    #1;
    if (!irq) fail("irq_o low after a freeze with SPY_FROZEN enabled");
    read_expect(12'h00C, 32'h80, "IRQ_STATUS after a freeze");
    apb_write(12'h00C, 32'h7F, 4'h1, 1'b0);
    read_expect(12'h00C, 32'h80, "IRQ_STATUS after clearing the other causes");
    apb_write(12'h00C, 32'h80, 4'h2, 1'b0);
    read_expect(12'h00C, 32'h80, "IRQ_STATUS after a write without its byte strobe");
    apb_write(12'h00C, 32'h80, 4'h1, 1'b0);
    irq_model = '0;
    read_expect(12'h00C, 0, "IRQ_STATUS after SPY_FROZEN was cleared");
    #1;
    if (irq) fail("irq_o high after SPY_FROZEN was cleared");
    apb_write(12'h010, 32'h0, 4'h1, 1'b0);
    irq_enable_model = '0;
  endtask

  // Reset in the wait states of a spy read, then an access in the first
  // cycle after the reset
  task automatic test_spy_reset();
    logic [31:0] data;
    bit error;
    $display("tb_evb_csr: reset during a spy read");
    spy_write(12'h0A8, 32'h0000_0123, 4'hF);
    spy_write(12'h09C, 32'h0000_0002, 4'hF);
    spy_write(12'h080, 32'h0000_0021, 4'hF);
    spy_delay_fixed = 500;
    fork
      begin : read_under_reset
        apb_read(12'h0AC, data, error);
      end
      begin
        repeat (100) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    #1;
    if (pready || pslverr || irq) fail("APB outputs not idle in reset");
    if (spy_req_valid) fail("spy request in reset");
    reset_model();
    spy_reset_model();
    repeat (3) @(posedge clk);
    spy_delay_fixed = 0;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      read_expect(12'h0A8, 0, "SPY_WORD in the first cycle after reset");
    join
    for (int a = 12'h080; a <= 12'h09C; a += 4) spy_read_expect(12'(a), "spy register after reset");
    read_expect(SpyCellsAddr, NumCells / 8, "SPY_CELLS after reset");
    read_expect(12'h00C, 0, "IRQ_STATUS after reset");
    spy_error_percent = 0;
    apb_read(12'h0AC, data, error);
    spy_read_expect(12'h0A8, "SPY_WORD after a read following the reset");
    spy_error_percent = 20;
  endtask

  task automatic spy_reset_model();
    spy_mode_model   = 0;
    spy_match_model  = 0;
    spy_select_model = 0;
    spy_word_model   = 0;
  endtask

  // Transfers set up in the cycle of a release pulse see FROZEN clear, so a
  // second release ends no freeze that follows the first
  task automatic test_spy_release();
    logic [31:0] data;
    bit error;
    int unfreezes;
    $display("tb_evb_csr: transfers set up in the cycle of a release");
    @(negedge clk);
    spy_frozen = 1'b1;
    follow_release = 1'b1;
    unfreezes = unfreeze_pulses;
    apb_write(12'h080, 32'h4, 4'hF, 1'b0);
    apb_read(12'h088, data, error);
    expect_equal("FROZEN read in the release pulse cycle", data[1], 0);
    expect_equal("FROZEN after the release", spy_frozen, 0);
    read_expect(12'h088, spy_expected(12'h088), "SPY_STATUS after the release");

    $display("tb_evb_csr: a second release, and a freeze right after the first");
    @(negedge clk);
    spy_frozen = 1'b1;
    freeze_after_release = 1'b1;
    apb_write(12'h080, 32'h4, 4'hF, 1'b0);
    apb_write(12'h080, 32'h4, 4'hF, 1'b0);
    repeat (3) @(posedge clk);
    expect_equal("release pulses of two releases around a freeze",
                 unfreeze_pulses - unfreezes, 2);
    expect_equal("FROZEN of the event frozen after the first release", spy_frozen, 1);

    $display("tb_evb_csr: a release of the new freeze once FROZEN reads set");
    freeze_after_release = 1'b0;
    apb_write(12'h080, 32'h4, 4'hF, 1'b0);
    repeat (3) @(posedge clk);
    expect_equal("release pulses after the third release", unfreeze_pulses - unfreezes, 3);
    expect_equal("FROZEN after the third release", spy_frozen, 0);
    follow_release = 1'b0;
  endtask

  task automatic test_spy();
    test_spy_registers(200);
    test_spy_reads(300);
    test_spy_not_drained();
    test_spy_cells();
    test_spy_misses();
    test_spy_interrupt();
    test_spy_release();
  endtask

  // Leak check pulses once on each entry to drained
  task automatic test_leak_check();
    int count_before;
    $display("tb_evb_csr: leak check");
    count_before = leak_checks_seen;
    for (int i = 0; i < 10; i++) begin
      set_drained(0);
      repeat ($urandom_range(1, 4)) @(posedge clk);
      set_drained(1);
      repeat ($urandom_range(2, 6)) @(posedge clk);
    end
    repeat (2) @(posedge clk);
    expect_equal("leak checks", leak_checks_seen - count_before, 10);
  endtask

  initial begin
    string test;
    errors = 0;
    checks = 0;
    pulses_on = 0;
    records_on = 0;
    record_percent = 0;
    run_starts_seen = 0;
    leak_checks_seen = 0;
    drained_prev = 0;
    spy_answers = 0;
    spy_delay_fixed = 0;
    spy_error_percent = 20;
    arm_pulses = 0;
    disarm_pulses = 0;
    unfreeze_pulses = 0;
    spy_reset_model();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    free_handles = NumHandles;
    in_fragment = '0;
    trig_fifo_empty = 1'b1;
    egress_idle = '1;
    walker_idle = 1'b1;
    alloc_idle = 1'b1;
    sched_idle = 1'b1;
    free_cells = NumCells;
    cam_used = '0;
    busy = 1'b0;
    busy_cause = '0;
    busy_time = '0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    reset_model();
    repeat (3) @(posedge clk);
    #1;
    if (pready || irq || pslverr) fail("APB outputs not idle in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // An access in the first cycle after reset
    read_expect(12'h000, 32'hEB0C_0001, "ID in the first cycle");
    if (test == "all" || test == "window") begin
      test_id_window();
    end
    if (test == "all" || test == "regs") begin
      test_reset_values();
      test_read_write(300);
      test_count_widths();
      test_unmapped(300);
      test_load_timing();
    end
    if (test == "all" || test == "reject") begin
      test_reject(40);
      test_leak_check();
    end
    if (test == "all" || test == "stats") begin
      test_counters(2000);
    end
    if (test == "all" || test == "window") begin
      test_out_of_window();
    end
    if (test == "all" || test == "monitor") begin
      test_monitor();
    end
    if (test == "all" || test == "errq") begin
      test_error_queue();
      test_interrupts();
      test_interrupt_meets_clear();
    end
    if (test == "all" || test == "spy") begin
      test_spy();
      test_spy_reset();
    end
    repeat (5) @(posedge clk);

    $display("tb_evb_csr: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
