// Statistics counters

`include "evb_assert.svh"

module evb_csr_stats
  import evb_pkg::*;
#(
    localparam int unsigned PortStats = 4,
    localparam int unsigned ClassStats = 8,
    localparam int unsigned GlobalStats = 12,
    localparam int unsigned MonStats = 3,
    localparam int unsigned LostW = $clog2(NumErrorSlots + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Pulses from the units
    input ingress_stat_t [NumPorts-1:0] ingress_stat_i,
    // The ingress reports both kinds of duplicate, so the table's own
    // duplicate pulse would count the looked-up ones twice.
    /* verilator lint_off UNUSEDSIGNAL */
    input table_stat_t                  table_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ecc_stat_t                    buffer_ecc_i,
    input ecc_stat_t                    link_ecc_i,
    input logic          [         2:0] double_free_i,
    input logic                         leak_i,
    input cell_count_t                  leak_cells_i,
    // Uncorrectable data is counted where it is read, not per event
    /* verilator lint_off UNUSEDSIGNAL */
    input egress_stat_t  [NumDests-1:0] egress_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mon_stat_t                    mon_stat_i,
    input logic          [   LostW-1:0] records_lost_i,
    input logic                         cfg_reject_i,
    input logic                         spy_miss_i,

    // Counters
    output stat_t [NumPorts-1:0][PortStats-1:0] port_stat_o,
    output stat_t [NumClasses-1:0][ClassStats-1:0] class_stat_o,
    output stat_t [GlobalStats-1:0] global_stat_o,
    output stat_t [NumClasses-1:0][MonStats-1:0] mon_stat_o
);

  // Counter indices within each group
  localparam int unsigned PortAccepted = 0;
  localparam int unsigned PortDropped = 1;
  localparam int unsigned PortFlagged = 2;
  localparam int unsigned PortFraming = 3;
  localparam int unsigned ClassOpened = 0;
  localparam int unsigned ClassSent = 1;
  localparam int unsigned ClassTimedOut = 2;
  localparam int unsigned ClassRefused = 3;
  localparam int unsigned ClassLate = 4;
  localparam int unsigned ClassOrphan = 5;
  localparam int unsigned ClassDuplicate = 6;
  localparam int unsigned ClassRejected = 7;
  localparam int unsigned GlobalCorrected = 0;
  localparam int unsigned GlobalUncorrectable = 1;
  localparam int unsigned GlobalDoubleFree = 2;
  localparam int unsigned GlobalLeaked = 3;
  localparam int unsigned GlobalLost = 4;
  localparam int unsigned GlobalRejects = 5;
  localparam int unsigned GlobalTruncated = 6;
  localparam int unsigned GlobalAccepts = 7;
  localparam int unsigned GlobalOutOfOrderOpens = 8;
  localparam int unsigned GlobalOutOfOrderFull = 9;
  localparam int unsigned GlobalOutOfWindow = 10;
  localparam int unsigned GlobalSpyMisses = 11;
  localparam int unsigned MonCopies = 0;
  localparam int unsigned MonSkipsQueue = 1;
  localparam int unsigned MonSkipsCharge = 2;
  localparam int unsigned MonStepW = $clog2(NumCommitSlots + 1);

  localparam int unsigned StepW = CellCountW;

  typedef logic [StepW-1:0] step_t;
  typedef logic [MonStepW-1:0] mon_step_t;

  // Registered input pulses
  ingress_stat_t [NumPorts-1:0] ingress_q;
  /* verilator lint_off UNUSEDSIGNAL */
  table_stat_t table_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ecc_stat_t buffer_ecc_q;
  ecc_stat_t link_ecc_q;
  logic [2:0] double_free_q;
  logic leak_q;
  cell_count_t leak_cells_q;
  /* verilator lint_off UNUSEDSIGNAL */
  egress_stat_t [NumDests-1:0] egress_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LostW-1:0] lost_q;
  logic reject_q;
  logic spy_miss_q;
  mon_stat_t mon_q;

  // Increments per counter
  logic [NumPorts-1:0][PortStats-1:0] port_step_d;
  logic [NumPorts-1:0][PortStats-1:0] port_step_q;
  step_t [NumClasses-1:0][ClassStats-1:0] class_step_d;
  step_t [NumClasses-1:0][ClassStats-1:0] class_step_q;
  step_t [GlobalStats-1:0] global_step_d;
  step_t [GlobalStats-1:0] global_step_q;

  stat_t [NumPorts-1:0][PortStats-1:0] port_count_q;
  stat_t [NumClasses-1:0][ClassStats-1:0] class_count_q;
  stat_t [GlobalStats-1:0] global_count_q;
  mon_step_t [NumClasses-1:0][MonStats-1:0] mon_step_d;
  mon_step_t [NumClasses-1:0][MonStats-1:0] mon_step_q;
  stat_t [NumClasses-1:0][MonStats-1:0] mon_count_q;

  // Register the pulses; a clear drops them with the counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_q     <= '0;
      table_q       <= '0;
      buffer_ecc_q  <= '0;
      link_ecc_q    <= '0;
      double_free_q <= '0;
      leak_q        <= 1'b0;
      leak_cells_q  <= '0;
      egress_q      <= '0;
      lost_q        <= '0;
      reject_q      <= 1'b0;
      spy_miss_q    <= 1'b0;
      mon_q         <= '0;
    end else if (clear_i) begin
      ingress_q     <= '0;
      table_q       <= '0;
      buffer_ecc_q  <= '0;
      link_ecc_q    <= '0;
      double_free_q <= '0;
      leak_q        <= 1'b0;
      leak_cells_q  <= '0;
      egress_q      <= '0;
      lost_q        <= '0;
      reject_q      <= 1'b0;
      spy_miss_q    <= 1'b0;
      mon_q         <= '0;
    end else begin
      ingress_q     <= ingress_stat_i;
      table_q       <= table_stat_i;
      buffer_ecc_q  <= buffer_ecc_i;
      link_ecc_q    <= link_ecc_i;
      double_free_q <= double_free_i;
      leak_q        <= leak_i;
      leak_cells_q  <= leak_cells_i;
      egress_q      <= egress_stat_i;
      lost_q        <= records_lost_i;
      reject_q      <= cfg_reject_i;
      spy_miss_q    <= spy_miss_i;
      mon_q         <= mon_stat_i;
    end
  end

  // Sort the port pulses
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_step_d[p][PortAccepted] = ingress_q[p].accepted;
      port_step_d[p][PortDropped]  = ingress_q[p].dropped;
      port_step_d[p][PortFlagged]  = ingress_q[p].flagged && ingress_q[p].accepted;
      port_step_d[p][PortFraming]  = ingress_q[p].framing_error;
    end
  end

  // Sum the class pulses of all sources
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      step_t sent;
      step_t timed_out;
      step_t duplicate;
      sent = '0;
      for (int unsigned d = 0; d < NumDests; d++) begin
        sent = sent +
            step_t'(egress_q[d].sent && !egress_q[d].copy && egress_q[d].cls == class_t'(c));
      end
      timed_out = '0;
      for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
        timed_out = timed_out +
            step_t'(table_q.timed_out[slot] && table_q.timed_out_cls[slot] == class_t'(c));
      end
      duplicate = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        duplicate = duplicate + step_t'(ingress_q[p].duplicate && ingress_q[p].cls == class_t'(c));
      end
      class_step_d[c][ClassOpened] = step_t'(table_q.opened && table_q.opened_cls == class_t'(c));
      class_step_d[c][ClassSent] = sent;
      class_step_d[c][ClassTimedOut] = timed_out;
      class_step_d[c][ClassRefused] = step_t'(table_q.refused && table_q.header_cls == class_t'(c));
      class_step_d[c][ClassLate] = step_t'(table_q.late && table_q.header_cls == class_t'(c));
      class_step_d[c][ClassOrphan] = step_t'(table_q.orphan && table_q.header_cls == class_t'(c));
      class_step_d[c][ClassDuplicate] = duplicate;
      class_step_d[c][ClassRejected] =
          step_t'(table_q.accept_rejected && table_q.accept_cls == class_t'(c));
    end
  end

  // Sum the monitoring choices of both slots
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      mon_step_d[c] = '0;
      for (int unsigned slot = 0; slot < NumCommitSlots; slot++) begin
        if (mon_q.cls[slot] == class_t'(c)) begin
          mon_step_d[c][MonCopies] = mon_step_d[c][MonCopies] + mon_step_t'(mon_q.copied[slot]);
          mon_step_d[c][MonSkipsQueue] = mon_step_d[c][MonSkipsQueue] +
              mon_step_t'(mon_q.skip_queue[slot]);
          mon_step_d[c][MonSkipsCharge] = mon_step_d[c][MonSkipsCharge] +
              mon_step_t'(mon_q.skip_charge[slot]);
        end
      end
    end
  end

  // Sum the block-wide pulses
  always_comb begin
    step_t truncated;
    truncated = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      truncated = truncated + step_t'(ingress_q[p].truncated && ingress_q[p].accepted);
    end
    global_step_d[GlobalCorrected] = '0;
    global_step_d[GlobalUncorrectable] = '0;
    for (int unsigned k = 0; k < NumEccFlags; k++) begin
      global_step_d[GlobalCorrected] = global_step_d[GlobalCorrected] +
          step_t'(buffer_ecc_q.corrected[k]) + step_t'(link_ecc_q.corrected[k]);
      global_step_d[GlobalUncorrectable] = global_step_d[GlobalUncorrectable] +
          step_t'(buffer_ecc_q.uncorrectable[k]) + step_t'(link_ecc_q.uncorrectable[k]);
    end
    global_step_d[GlobalDoubleFree] = step_t'(double_free_q);
    global_step_d[GlobalLeaked] = leak_q ? step_t'(leak_cells_q) : '0;
    global_step_d[GlobalLost] = step_t'(lost_q);
    global_step_d[GlobalRejects] = step_t'(reject_q);
    global_step_d[GlobalTruncated] = truncated;
    global_step_d[GlobalAccepts] = step_t'(table_q.accept_received);
    global_step_d[GlobalOutOfOrderOpens] = step_t'(table_q.out_of_order_open);
    global_step_d[GlobalOutOfOrderFull] = step_t'(table_q.out_of_order_full);
    global_step_d[GlobalOutOfWindow] = step_t'(table_q.out_of_window);
    global_step_d[GlobalSpyMisses] = step_t'(spy_miss_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_step_q   <= '0;
      class_step_q  <= '0;
      global_step_q <= '0;
      mon_step_q    <= '0;
    end else if (clear_i) begin
      port_step_q   <= '0;
      class_step_q  <= '0;
      global_step_q <= '0;
      mon_step_q    <= '0;
    end else begin
      port_step_q   <= port_step_d;
      class_step_q  <= class_step_d;
      global_step_q <= global_step_d;
      mon_step_q    <= mon_step_d;
    end
  end

  // Add the steps; a clear wins over them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_count_q   <= '0;
      class_count_q  <= '0;
      global_count_q <= '0;
      mon_count_q    <= '0;
    end else if (clear_i) begin
      port_count_q   <= '0;
      class_count_q  <= '0;
      global_count_q <= '0;
      mon_count_q    <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned k = 0; k < PortStats; k++) begin
          port_count_q[p][k] <= port_count_q[p][k] + stat_t'(port_step_q[p][k]);
        end
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        for (int unsigned k = 0; k < ClassStats; k++) begin
          class_count_q[c][k] <= class_count_q[c][k] + stat_t'(class_step_q[c][k]);
        end
      end
      for (int unsigned k = 0; k < GlobalStats; k++) begin
        global_count_q[k] <= global_count_q[k] + stat_t'(global_step_q[k]);
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        for (int unsigned k = 0; k < MonStats; k++) begin
          mon_count_q[c][k] <= mon_count_q[c][k] + stat_t'(mon_step_q[c][k]);
        end
      end
    end
  end

  assign port_stat_o   = port_count_q;
  assign class_stat_o  = class_count_q;
  assign global_stat_o = global_count_q;
  assign mon_stat_o    = mon_count_q;

  // Check the inputs and the clear
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `EVB_ASSERT(
        OneEndPerPort, $onehot0(
        {ingress_stat_i[p].accepted, ingress_stat_i[p].dropped, ingress_stat_i[p].framing_error}))
  end
  for (genvar slot = 0; slot < NumCommitSlots; slot++) begin : gen_mon_checks
    logic [2:0] outcome;
    assign outcome = {
      mon_stat_i.copied[slot], mon_stat_i.skip_queue[slot], mon_stat_i.skip_charge[slot]
    };
    `EVB_ASSERT(OneChoiceOutcome, $onehot0(outcome))
  end
  `EVB_ASSERT(ClearEmptiesCounts,
              clear_i |=> (global_count_q == '0) && (class_count_q == '0) && (mon_count_q == '0))
  `EVB_ASSERT(DoubleFreesBounded, double_free_i <= 3'(NumFreeSlots))
  `EVB_ASSERT_KNOWN(StepsKnown, {port_step_q, class_step_q, global_step_q, mon_step_q})
  `EVB_ASSERT_INIT(StepWideEnough, StepW >= $clog2(NumPorts + 2))

endmodule
