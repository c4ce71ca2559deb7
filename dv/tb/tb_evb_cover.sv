// Top-level cover points

`include "evb_assert.svh"

module tb_evb_cover
  import evb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input port_mask_t                    frag_tvalid_i,
    input port_mask_t                    frag_tready_i,
    input beat_t         [NumDests-1:0]  evt_tdata_i,
    input logic          [NumDests-1:0]  evt_tlast_i,
    input logic          [NumDests-1:0]  evt_tvalid_i,
    input logic          [NumDests-1:0]  evt_tready_i,
    input busy_mask_t                    busy_cause_i,
    input logic          [ApbAddrW-1:0]  paddr_i,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic          [ApbDataW-1:0]  prdata_i,
    input logic                          pready_i,
    input longint                        timeout_checked_i
);

  // A port counts as held once it has offered a word for this many cycles
  // without a transfer. Trailer holds and staging stalls end far sooner.
  localparam int unsigned HoldCycles = 128;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  localparam logic [ApbAddrW-1:0] RegErrRecordsLost = RegGlobalStatBase + 12'h010;
  localparam logic [ApbAddrW-1:0] RegOutOfOrderOpens = RegGlobalStatBase + 12'h020;
  localparam logic [ApbAddrW-1:0] RegOutOfOrderFull = RegGlobalStatBase + 12'h024;
  localparam logic [ApbAddrW-1:0] ClassStatRefused = 12'h00C;

  logic read_done;
  logic [NumPorts-1:0] port_held;
  logic all_ports_held;
  logic [HoldW-1:0] all_held_cycles_q;
  logic [NumPorts-1:0][HoldW-1:0] port_held_cycles_q;
  logic [NumPorts-1:0] port_long_held;
  logic long_hold_seen_q;
  logic error_queue_full_seen_q;
  logic [NumDests-1:0] in_event_q;
  logic [NumClasses-1:0] class_sent_q;
  logic refused_read_sent;
  logic first_event_seen_q;
  logic far_event_seen_q;
  event_id_t first_event_id_q;
  event_id_t header_id;
  logic [NumDests-1:0] header_beat;
  logic first_id_again;

  assign read_done = psel_i && penable_i && pready_i && !pwrite_i;
  assign port_held = frag_tvalid_i & ~frag_tready_i;
  assign all_ports_held = &port_held;

  // Count the cycles each port is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_held_cycles_q <= '0;
      all_held_cycles_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!port_held[p]) port_held_cycles_q[p] <= '0;
        else if (!port_long_held[p]) port_held_cycles_q[p] <= port_held_cycles_q[p] + 1'b1;
      end
      if (!all_ports_held) all_held_cycles_q <= '0;
      else if (all_held_cycles_q != HoldW'(HoldCycles))
        all_held_cycles_q <= all_held_cycles_q + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_long_held[p] = port_held_cycles_q[p] == HoldW'(HoldCycles);
    end
  end

  // Remember what the run has shown so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_hold_seen_q <= 1'b0;
      error_queue_full_seen_q <= 1'b0;
      in_event_q <= '0;
      class_sent_q <= '0;
    end else begin
      if (|port_long_held) long_hold_seen_q <= 1'b1;
      if (busy_cause_i[BusyErrorQueue]) error_queue_full_seen_q <= 1'b1;
      for (int d = 0; d < NumDests; d++) begin
        if (evt_tvalid_i[d] && evt_tready_i[d]) begin
          if (!in_event_q[d]) class_sent_q[class_t'(evt_tdata_i[d])] <= 1'b1;
          in_event_q[d] <= !evt_tlast_i[d];
        end
      end
    end
  end

  // Remember the first event ID since reset and whether an ID 2^31 or more
  // past it has left, so that the first ID leaving again has come round
  // after the wrap
  always_comb begin
    header_id = '0;
    first_id_again = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      header_beat[d] = evt_tvalid_i[d] && evt_tready_i[d] && !in_event_q[d];
      if (header_beat[d]) begin
        header_id = evt_tdata_i[d][63:32];
        if (first_event_seen_q && far_event_seen_q && header_id == first_event_id_q) begin
          first_id_again = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_event_seen_q <= 1'b0;
      far_event_seen_q <= 1'b0;
      first_event_id_q <= '0;
    end else if (|header_beat) begin
      if (!first_event_seen_q) begin
        first_event_seen_q <= 1'b1;
        first_event_id_q <= header_id;
      end else if (header_id - first_event_id_q >= 32'h8000_0000) begin
        far_event_seen_q <= 1'b1;
      end
    end
  end

  // Find a read of EVENTS_REFUSED that is not zero for a class with events sent
  always_comb begin
    refused_read_sent = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (read_done && paddr_i == RegClassStatBase + ApbAddrW'(ClassStatStride * c) +
          ClassStatRefused && prdata_i != '0 && class_sent_q[c]) begin
        refused_read_sent = 1'b1;
      end
    end
  end

  // Cover points of the test plan
  `EVB_COVER(table_pressure, busy_cause_i[BusyTablePressure])
  `EVB_COVER(trigger_fifo_full, busy_cause_i[BusyTrigFifoFull])
  `EVB_COVER(handles_low, busy_cause_i[BusyHandlesLow])
  `EVB_COVER(error_records_lost,
             error_queue_full_seen_q && read_done && paddr_i == RegErrRecordsLost &&
             prdata_i != '0)
  `EVB_COVER(lossy_refused_class_sent, refused_read_sent)
  `EVB_COVER(every_port_held, all_held_cycles_q == HoldW'(HoldCycles) && all_ports_held)
  `EVB_COVER(buffer_full_outputs_stalled,
             busy_cause_i[BusyBufferSpace] && evt_tready_i == '0 && |port_long_held)
  // Compare sampled values only, because the testbench counts a checked
  // record in a task that runs at the clock edge.
  `EVB_COVER(timeout_record_checked, timeout_checked_i != $past(timeout_checked_i))
  `EVB_COVER(out_of_order_open, read_done && paddr_i == RegOutOfOrderOpens && prdata_i != '0)
  `EVB_COVER(event_id_wrapped, first_id_again)
  `EVB_COVER(out_of_order_retry_held,
             long_hold_seen_q && read_done && paddr_i == RegOutOfOrderFull && prdata_i != '0)

endmodule

bind tb_evb_top tb_evb_cover u_cover (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .frag_tvalid_i    (frag_tvalid),
    .frag_tready_i    (frag_tready),
    .evt_tdata_i      (evt_tdata),
    .evt_tlast_i      (evt_tlast),
    .evt_tvalid_i     (evt_tvalid),
    .evt_tready_i     (evt_tready),
    .busy_cause_i     (busy_cause),
    .paddr_i          (paddr),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .prdata_i         (prdata),
    .pready_i         (pready),
    .timeout_checked_i(timeout_checked)
);
