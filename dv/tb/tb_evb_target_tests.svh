// Output rate tests

// Output rate monitor
bit rate_watch = 1'b0;
int rate_frags_per_event;
int rate_dest_count;
int rate_word_index[NumPorts];
bit [31:0] rate_port_event[NumPorts];
int rate_frag_count[bit [31:0]];
longint rate_closed[bit [31:0]];
bit rate_in_event[NumDests];
longint rate_first[NumDests];
longint rate_last[NumDests];
longint rate_beats[NumDests];
longint rate_idle[NumDests];
longint rate_payload[NumDests];
int rate_payload_left[NumDests];

// An event counts as work for its output from LatencyTarget cycles after its
// last trailer was taken. The wait from the close to the first header beat is
// held to the latency target, so it is kept out of the rate.
function automatic bit rate_has_work(int dest);
  if (rate_in_event[dest]) return 1'b1;
  foreach (rate_closed[id]) begin
    if (int'(id % rate_dest_count) == dest && cycle >= rate_closed[id] + LatencyTarget) return 1'b1;
  end
  return 1'b0;
endfunction

always @(posedge clk) begin
  bit [31:0] event_id;
  if (!rst_n || !rate_watch) begin
    foreach (rate_word_index[p]) rate_word_index[p] = 0;
    foreach (rate_in_event[d]) rate_in_event[d] = 1'b0;
  end else begin
    // Close each event at the transfer of its last trailer
    for (int p = 0; p < NumPorts; p++) begin
      if (frag_tvalid[p] && frag_tready[p]) begin
        if (rate_word_index[p] == 1) rate_port_event[p] = frag_tdata[p];
        rate_word_index[p]++;
        if (frag_tlast[p]) begin
          rate_word_index[p] = 0;
          event_id = rate_port_event[p];
          if (rate_frag_count.exists(event_id)) rate_frag_count[event_id]++;
          else rate_frag_count[event_id] = 1;
          if (rate_frag_count[event_id] == rate_frags_per_event) rate_closed[event_id] = cycle;
        end
      end
    end

    // Count beats, and idle cycles with the output ready and work queued
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (rate_first[d] < 0) rate_first[d] = cycle;
        rate_last[d] = cycle;
        rate_beats[d]++;
        if (!rate_in_event[d]) begin
          event_id = evt_tdata[d][63:32];
          rate_payload_left[d] = 0;
          if (rate_closed.exists(event_id)) rate_closed.delete(event_id);
          else tb_fail($sformatf("dest %0d sends event 0x%08h before its close", d, event_id));
        end else if (rate_payload_left[d] > 0) begin
          rate_payload_left[d]--;
        end else if (!evt_tlast[d]) begin
          rate_payload[d] += 4 * longint'(evt_tdata[d][60:48]);
          rate_payload_left[d] = (int'(evt_tdata[d][60:48]) + 7) / 8;
        end
        rate_in_event[d] = !evt_tlast[d];
      end else if (evt_tready[d] && rate_first[d] >= 0 && rate_has_work(d)) begin
        rate_idle[d]++;
        if (verbose) note($sformatf("dest %0d idle with work queued", d));
      end
    end
  end
end

function automatic void rate_start(int dests, int frags_per_event);
  rate_dest_count = dests;
  rate_frags_per_event = frags_per_event;
  rate_frag_count.delete();
  rate_closed.delete();
  foreach (rate_first[d]) begin
    rate_first[d] = -1;
    rate_last[d] = -1;
    rate_beats[d] = 0;
    rate_idle[d] = 0;
    rate_payload[d] = 0;
  end
  rate_watch = 1'b1;
endfunction

// Report one output, and return its payload bytes per beat cycle and its target
function automatic void rate_report(string run, int dest, output real rate, output real target);
  longint cycles;
  cycles = rate_beats[dest] + rate_idle[dest];
  rate = cycles > 0 ? real'(rate_payload[dest]) / real'(cycles) : 0.0;
  target = rate_beats[dest] > 0 ? real'(rate_payload[dest]) / real'(rate_beats[dest]) : 0.0;
  note($sformatf(
       "%s dest %0d: %0d beats from %0d to %0d, %0d idle with work, %0d payload bytes",
       run,
       dest,
       rate_beats[dest],
       rate_first[dest],
       rate_last[dest],
       rate_idle[dest],
       rate_payload[dest]
       ));
  print_figure($sformatf("egress_%s_dest%0d_bytes_per_cycle", run, dest), rate,
               $sformatf("target>=%0.4f", target), rate_beats[dest] > 0 && rate >= target);
  print_figure($sformatf("egress_%s_dest%0d_idle_cycles", run, dest), real'(rate_idle[dest]),
               "target<=0", rate_idle[dest] == 0, 1'b1);
endfunction

// Output rate on one destination, then on four at once
task automatic test_egress_rate();
  int events;
  int length;
  int wide_events;
  int wide_length;
  int held_events;
  real rate;
  real target;
  real total_rate;
  real total_target;
  if (!$value$plusargs("events=%d", events)) events = 16;
  if (!$value$plusargs("length=%d", length)) length = int'(MaxPayloadWords);
  if (!$value$plusargs("wide_events=%d", wide_events)) wide_events = 32;
  if (!$value$plusargs("wide_length=%d", wide_length)) wide_length = 1024;
  held_events = 3 * wide_events / 4;

  // Run one destination, which the ports outpace after the first event
  note($sformatf(
       "%0d events of %0d fragments of %0d words to one destination", events, NumPorts, length));
  cfg_write(RegDestEnable, 32'h1);
  rate_start(1, NumPorts);
  for (int e = 0; e < events; e++) plan_event(32'(1 + e), 0, AllPorts, length, length, 40 + e);
  wait_drained();
  rate_watch = 1'b0;
  rate_report("one", 0, rate, target);
  expect_event_count(0, events);

  // Queue events on four destinations behind stalled outputs, then release
  // them together so that every output has work from its first beat
  note($sformatf(
       "%0d events of %0d fragments of %0d words over four destinations, %0d held back first",
       wide_events,
       NumPorts,
       wide_length,
       held_events
       ));
  cfg_write(RegDestEnable, 32'hF);
  for (int c = 1; c < NumClasses; c++) set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 0, TimeoutReset);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, TimeoutReset,
            (wide_length + int'(CellWords) - 1) / int'(CellWords), int'(NumCells));
  foreach (events_out_dest[d]) events_out_dest[d] = 0;
  rate_start(NumDests, NumPorts);
  plan_stall_outputs();
  for (int e = 0; e < wide_events; e++) begin
    plan_event(32'(100 + e), 0, AllPorts, wide_length, wide_length, 60 + e);
  end
  wait_active = 1'b1;
  while (rate_closed.num() < held_events) @(posedge clk);
  wait_active = 1'b0;
  plan_release_outputs();
  wait_drained();
  rate_watch = 1'b0;
  total_rate = 0.0;
  total_target = 0.0;
  for (int d = 0; d < NumDests; d++) begin
    rate_report("four", d, rate, target);
    total_rate += rate;
    total_target += target;
    expect_event_count(d, wide_events / NumDests);
  end
  print_figure("egress_four_total_bytes_per_cycle", total_rate,
               $sformatf("target>=%0.4f", total_target), total_rate >= total_target);
endtask
