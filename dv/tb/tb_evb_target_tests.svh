// Output rate and interrupt clear tests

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
longint rate_idle_between[NumDests];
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
        if (!rate_in_event[d]) rate_idle_between[d]++;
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
    rate_idle_between[d] = 0;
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
       "%s dest %0d: %0d beats from %0d to %0d, %0d idle with work (%0d between events), %0d payload bytes",
       run,
       dest,
       rate_beats[dest],
       rate_first[dest],
       rate_last[dest],
       rate_idle[dest],
       rate_idle_between[dest],
       rate_payload[dest]
       ));
  if (rate_beats[dest] == 0) tb_fail($sformatf("%s dest %0d sent no beat", run, dest));
  print_rate_figure($sformatf("egress_%s_dest%0d_bytes_per_cycle", run, dest), rate,
                    $sformatf("target>=%0.4f", target), rate_beats[dest] > 0 && rate >= target);
  print_rate_figure($sformatf("egress_%s_dest%0d_idle_cycles", run, dest), real'(rate_idle[dest]),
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

  // Size the fragments by the build: the reset share for one output, and for
  // four outputs a length at which all events fill the buffer (16 KiB and
  // 4 KiB at the full build)
  if (!$value$plusargs("events=%d", events)) events = 16;
  if (!$value$plusargs("length=%d", length)) length = int'(FragMaxCellsReset * CellWords);
  if (!$value$plusargs("wide_events=%d", wide_events)) wide_events = 32;
  if (!$value$plusargs("wide_length=%d", wide_length))
    wide_length = int'(NumCells) / (wide_events * NumPorts) * int'(CellWords);
  if (!$value$plusargs("wide_held=%d", held_events)) held_events = 3 * wide_events / 4;
  if (!FullBuild) note("the output rate targets hold for the full build, so figures are for information");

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
  print_rate_figure("egress_four_total_bytes_per_cycle", total_rate,
                    $sformatf("target>=%0.4f", total_target), total_rate >= total_target);
endtask

// Interrupt cause raised in the cycle of the write that clears it
localparam int unsigned RaceLead = 40;
localparam int unsigned RaceSettle = 400;
localparam int unsigned RaceTrials = 6;

longint race_rise;
longint race_fall;
longint race_watch_from = 64'h7FFF_FFFF_FFFF;
int race_orphan_id;
longint race_last_start;

// First cycle with irq_o high, and the first low cycle after it
always @(posedge clk) begin
  if (rst_n && cycle >= race_watch_from) begin
    if (irq && race_rise < 0) race_rise = cycle;
    else if (!irq && race_rise >= 0 && race_fall < 0) race_fall = cycle;
  end
end

// Post a write whose access cycle is the given cycle, and wait for it
task automatic apb_write_at(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                            input longint access, output bit err, output longint seen);
  apb_lock();
  if (access - 2 <= cycle) tb_fail($sformatf("write at %0d posted too late, at %0d", access, cycle));
  apb_request_write = 1'b1;
  apb_request_addr = addr;
  apb_request_data = data;
  apb_request_strb = 4'hF;
  apb_request_start = access - 2;
  apb_done = 1'b0;
  apb_request = 1'b1;
  while (!apb_done) @(posedge clk);
  err  = apb_result_err;
  seen = apb_done_cycle;
  apb_locked = 1'b0;
endtask

// Side effect that shows a cause was raised
function automatic logic [ApbAddrW-1:0] race_counter(int cause);
  case (cause)
    IrqEccCorrected: return AddrEccCorrected;
    IrqEccUncorrectable: return AddrEccUncorrectable;
    IrqLeak: return AddrLeakedCells;
    IrqErrRecordLost: return AddrRecordsLost;
    default: return RegErrCount;
  endcase
endfunction

// Store one 16-cell fragment of port 0 behind stalled outputs and damage it
task automatic race_damage(int cause, int event_id);
  tb_frag frag;
  cell_place_t place;
  cell_place_t next;
  bit found;
  bit done;
  int bits[$];
  int first_bit;
  plan_stall_outputs();
  frag = plan_fragment(0, 32'(event_id), 0, event_id % 3000, FaultFragWords);
  for (int i = 0; i < int'(FaultFragWords); i++) frag.words[3+i] = fault_word(event_id, i);
  frag.words[3+FaultFragWords] = crc32_words(frag.words, 0, 3 + FaultFragWords);
  wait_links_idle();
  wait_cycles(100);
  case (cause)
    IrqEccCorrected: begin
      find_cell(event_id, 9, place, found);
      first_bit = rng.range(0, 31);
      if (found) begin
        flip_cell_bit(place, word_bit(3) + first_bit);
        void'(evb_model_memory_fault(1, 0, event_id, 9 * int'(CellWords) + 3, 0));
      end
    end
    IrqEccUncorrectable: begin
      find_cell(event_id, 10, place, found);
      if (found) begin
        flip_cell_bit(place, word_bit(6) + 2);
        flip_cell_bit(place, word_bit(6) + 21);
        void'(evb_model_memory_fault(2, 0, event_id, 10 * int'(CellWords) + 6,
                                     (1 << 2) | (1 << 21)));
      end
    end
    default: begin
      find_cell(event_id, 9, place, found);
      if (found) find_cell(event_id, 13, next, found);
      if (found) begin
        bits = '{0, 3};
        flip_link(place, next, bits, done);
        if (done) void'(evb_model_memory_fault(3, 0, event_id, 9, 0));
      end
    end
  endcase
endtask

// Plan the stimulus of one cause so that it starts at the returned cycle
task automatic race_arm(int cause, output longint start);
  tb_frag frag;
  case (cause)
    IrqErrRecord, IrqErrRecordLost: begin
      start = cycle + RaceLead;
      frag = plan_fragment(race_orphan_id % NumPorts, 32'(race_orphan_id), 0, 3, 0);
      frag.not_before = start;
      race_orphan_id++;
    end
    default: begin
      race_damage(cause, 200 + race_orphan_id);
      race_orphan_id++;
      start = cycle + RaceLead;
      foreach (stall_until[d]) stall_until[d] = start;
    end
  endcase
endtask

// One trial: raise the cause once, with its clearing write at start + offset
// when offset is given. Return the cycle the cause was raised, -1 if unseen.
task automatic race_trial(int cause, string name, bit place_write, int offset,
                          output longint raised, output bit same_cycle);
  longint start;
  longint access;
  bit err;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  bit level;
  level = cause == IrqErrRecord;
  same_cycle = 1'b0;

  // Start with the cause clear and the interrupt low
  if (!level) cfg_write(RegIrqStatus, 32'h1 << cause);
  reg_read(race_counter(cause), count_before);
  wait_cycles(4);
  if (irq) tb_fail($sformatf("%s: irq_o high before the trial", name));
  race_rise = -1;
  race_fall = -1;
  race_watch_from = cycle;
  race_arm(cause, start);
  race_last_start = start;

  // Place the write and let the cause settle
  access = -1;
  if (place_write) apb_write_at(RegIrqStatus, 32'h1 << cause, start + offset, err, access);
  if (place_write && err) tb_fail($sformatf("%s: IRQ_STATUS write rejected", name));
  if (place_write && access != start + offset)
    tb_fail($sformatf("%s: write access at %0d, planned %0d", name, access, start + offset));
  wait_links_idle();
  wait_cycles(RaceSettle);
  if (cause == IrqLeak) wait_drained();
  reg_read(race_counter(cause), count_after);
  reg_read(RegIrqStatus, status);
  race_watch_from = 64'h7FFF_FFFF_FFFF;
  raised = race_rise >= 0 ? race_rise - 1 : -1;

  // Judge the outcome against the cycle of the raise
  if (count_after == count_before && !level) begin
    tb_fail($sformatf("%s: the stimulus did not raise the cause (counter stays %0d)", name, count_after));
  end else if (!place_write) begin
    note($sformatf("%s: raised at start + %0d", name, raised - start));
    if (raised < 0) tb_fail($sformatf("%s: irq_o never rose", name));
  end else if (raised < 0) begin
    tb_fail($sformatf(
            "%s: counter %0d to %0d but irq_o never rose and IRQ_STATUS is 0x%02h, so the write at %0d cleared a cause raised in its own cycle",
            name,
            count_before,
            count_after,
            status,
            access
            ));
  end else if (access <= raised || level) begin
    same_cycle = access == raised;
    note($sformatf("%s: write at raise %0d cycles, cause %s", name, access - raised,
                   status[cause] ? "set" : "clear"));
    if (!status[cause] || race_fall >= 0) begin
      tb_fail($sformatf(
              "%s: write at %0d, raised at %0d, IRQ_STATUS 0x%02h, irq_o fell at %0d: the cause must stay set",
              name,
              access,
              raised,
              status,
              race_fall
              ));
    end
  end else begin
    note($sformatf("%s: write %0d cycles after the raise, cause %s", name, access - raised,
                   status[cause] ? "set" : "clear"));
    if (status[cause] || race_fall != access + 1) begin
      tb_fail($sformatf(
              "%s: write at %0d after the raise at %0d, IRQ_STATUS 0x%02h, irq_o fell at %0d",
              name,
              access,
              raised,
              status,
              race_fall
              ));
    end
  end
  if (level) begin
    int popped;
    drain_records(popped);
  end
endtask

// Trials around the raise of one cause until the write has met it in its
// own cycle, once before it and once after it
task automatic race_cause(int cause, string name);
  longint raised;
  int raise_offset;
  int offset;
  bit same_cycle;
  bit hit_same;
  bit hit_before;
  bit hit_after;
  int errors_before;
  note($sformatf("%s: raise without a clear to find its cycle", name));
  cfg_write(AddrIrqEnable, 32'h1 << cause);
  errors_before = errors;
  race_trial(cause, name, 1'b0, 0, raised, same_cycle);
  if (raised < 0 || errors != errors_before) return;
  raise_offset = int'(raised - race_last_start);
  hit_same = 1'b0;
  hit_before = 1'b0;
  hit_after = 1'b0;
  for (int t = 0; t < int'(RaceTrials); t++) begin
    if (!hit_same) offset = raise_offset;
    else if (!hit_after) offset = raise_offset + 1;
    else if (!hit_before) offset = raise_offset - 1;
    else break;
    errors_before = errors;
    race_trial(cause, name, 1'b1, offset, raised, same_cycle);
    if (errors != errors_before) return;
    if (raised >= 0) begin
      raise_offset = int'(raised - race_last_start);
      if (same_cycle) hit_same = 1'b1;
      else if (offset > raise_offset) hit_after = 1'b1;
      else hit_before = 1'b1;
    end
  end
  if (!hit_same) tb_fail($sformatf("%s: no trial placed the write in the cycle of the raise", name));
  if (!hit_before || !hit_after)
    note($sformatf("%s: trials before %0b, after %0b the raise", name, hit_before, hit_after));
  cfg_write(AddrIrqEnable, 32'h0);
endtask

// Every cause the top level can raise on demand, each against its clear
task automatic test_irq_clear_race();
  localparam int unsigned OpenId = 100_000;
  bit leak_only;
  int index;
  bit err;
  logic [31:0] value;

  // Keep the register port to the test
  stop_error_poller();
  race_orphan_id = 1;
  leak_only = $test$plusargs("leak");
  if (!leak_only) begin
    // Open one event by an accept and keep it open, so older IDs are orphans
    note("trigger-driven: an accept opens an event that stays open");
    cfg_write(RegMode, 32'h0);
    set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 1_000_000);
    wait_cycles(8);
    index = add_accept(32'(OpenId), 0, 5);
    wait_active = 1'b1;
    while (!accept_sent.exists(index)) @(posedge clk);
    wait_active = 1'b0;
    wait_cycles(40);
    race_cause(IrqErrRecord, "ERR_RECORD");

    // Fill the error queue, so that each further orphan loses its record
    note("filling the error queue");
    for (int k = 0; k < int'(ErrorQueueDepth); k++) begin
      void'(plan_fragment(race_orphan_id % NumPorts, 32'(race_orphan_id), 0, 3, 0));
      race_orphan_id++;
    end
    wait_links_idle();
    wait_cycles(200);
    reg_read(RegErrCount, value);
    if (value != ErrorQueueDepth) tb_fail($sformatf("ERR_COUNT reads %0d, expected full", value));
    race_cause(IrqErrRecordLost, "ERR_RECORD_LOST");

    // Reset, because the model keeps no lost records
    plan_reset();
    stop_error_poller();
  end

  // Memory errors in one fragment of port 0 at a time. A broken link also
  // counts an uncorrectable error, so the leak runs as a test of its own.
  note("memory errors on port 0 and destination 0");
  map_cell_tiles();
  cfg_write(RegPortEnable, 32'h1);
  cfg_write(RegDestEnable, 32'h1);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h1, 60_000);
  if (leak_only) begin
    race_cause(IrqLeak, "LEAK");
  end else begin
    race_cause(IrqEccCorrected, "ECC_CORRECTED");
    race_cause(IrqEccUncorrectable, "ECC_UNCORRECTABLE");
  end
  plan_release_outputs();
  wait_drained();
  reg_write(RegIrqStatus, 32'h7F, err);
  err_poll_enable = 1'b1;
endtask

// Latency of one event from its last trailer to its first beat, at most the target
task automatic latency_expect(bit [31:0] event_id, inout longint worst);
  longint latency;
  wait_active = 1'b1;
  while (!emitted.exists(event_id)) @(posedge clk);
  wait_active = 1'b0;
  if (!last_tlast.exists(event_id)) begin
    tb_fail($sformatf("event 0x%08h was sent with no trailer taken", event_id));
    return;
  end
  latency = emitted_cycle[event_id] - last_tlast[event_id];
  note($sformatf(
       "event 0x%08h: last trailer at %0d, header beat at %0d, %0d cycles",
       event_id,
       last_tlast[event_id],
       emitted_cycle[event_id],
       latency
       ));
  if (emitted_partial[event_id]) tb_fail($sformatf("event 0x%08h left partial", event_id));
  if (latency > worst) worst = latency;
endtask

// Every port ends a fragment with cells in the same cycles
task automatic test_latency_cells();
  localparam int Trials = 4;
  int lengths[3];
  tb_frag frag;
  bit [31:0] event_id;
  longint start;
  longint worst;
  int bcid;
  lengths = '{33, 17, 100};
  start_run_agreed(32'd10, 0, AllPorts);
  event_id = 32'd20;
  foreach (lengths[i]) begin
    note($sformatf(
         "%0d ports with %0d payload words each, word 0 in one cycle", NumPorts, lengths[i]));
    worst = 0;
    for (int t = 0; t < Trials; t++) begin
      wait_cycles(40);
      start = cycle + 20;
      bcid  = random_bcid();
      for (int p = 0; p < NumPorts; p++) begin
        frag = plan_fragment(p, event_id, 0, bcid, lengths[i]);
        frag.not_before = start;
      end
      latency_expect(event_id, worst);

      // Check that every port took word 0 in the planned cycle
      for (int p = 0; p < NumPorts; p++) begin
        if (link_first_cycle(p) != start)
          tb_fail($sformatf(
                  "port %0d took word 0 of event 0x%08h at %0d, offered at %0d",
                  p,
                  event_id,
                  link_first_cycle(
                      p
                  ),
                  start
                  ));
      end
      event_id++;
    end
    print_figure($sformatf("latency_cells_%0d_words", lengths[i]), real'(worst), "target<=24",
                 worst <= LatencyTarget, 1'b1);
  end
endtask

// A short or empty fragment of the next event right behind one with many cells
task automatic test_latency_follow();
  localparam int Trials = 2;
  int long_words;
  int follow_lengths[2];
  tb_frag frag;
  bit [31:0] event_id;
  longint worst;
  int port;
  int bcid;
  int bcid_next;
  // End the long fragments one word into a cell, so that every port writes a
  // full cell and then flushes a partial one in the next cycle
  long_words = int'(FragMaxCellsReset) - 1;
  if (long_words > 64) long_words = 64;
  long_words = long_words * int'(CellWords) + 1;
  follow_lengths = '{0, 2};
  start_run_agreed(32'd10, 0, AllPorts);
  event_id = 32'd20;
  foreach (follow_lengths[i]) begin
    // One long fragment on one port
    worst = 0;
    for (int t = 0; t < Trials; t++) begin
      port = rng.range(0, int'(NumPorts) - 1);
      note($sformatf(
           "port %0d: %0d words of 0x%08h, then %0d words of 0x%08h",
           port,
           long_words,
           event_id,
           follow_lengths[i],
           event_id + 1
           ));
      wait_cycles(40);
      bcid = random_bcid();
      bcid_next = random_bcid();
      for (int p = 0; p < NumPorts; p++) begin
        void'(plan_fragment(p, event_id, 0, bcid, p == port ? long_words : 4));
        void'(plan_fragment(p, event_id + 1, 0, bcid_next, p == port ? follow_lengths[i] : 4));
      end
      latency_expect(event_id, worst);
      latency_expect(event_id + 1, worst);
      event_id += 2;
    end
    print_figure($sformatf("latency_follow_one_port_%0d_words", follow_lengths[i]), real'(worst),
                 "target<=24", worst <= LatencyTarget, 1'b1);

    // Long fragments on every port
    worst = 0;
    for (int t = 0; t < Trials; t++) begin
      note($sformatf(
           "every port: %0d words of 0x%08h, then %0d words of 0x%08h",
           long_words,
           event_id,
           follow_lengths[i],
           event_id + 1
           ));
      wait_cycles(40);
      bcid = random_bcid();
      bcid_next = random_bcid();
      for (int p = 0; p < NumPorts; p++) begin
        void'(plan_fragment(p, event_id, 0, bcid, long_words));
        void'(plan_fragment(p, event_id + 1, 0, bcid_next, follow_lengths[i]));
      end
      latency_expect(event_id, worst);
      latency_expect(event_id + 1, worst);
      event_id += 2;
    end
    print_figure($sformatf("latency_follow_all_ports_%0d_words", follow_lengths[i]), real'(worst),
                 "target<=24", worst <= LatencyTarget, 1'b1);
  end
endtask

// Four outputs released together on identical stored events
task automatic test_egress_rate_lockstep();
  localparam int Events = 12;
  int length;
  int frag_cells;
  longint release_cycle;
  longint sent_before;
  longint span;
  longint total_bytes;
  longint total_first;
  longint total_last;
  real rate;

  // Size the fragments by the build, 4 KiB at the full build
  length = int'(NumCells) / (2 * Events * int'(NumPorts)) * int'(CellWords);
  if (length > 1024) length = 1024;
  frag_cells = (length + int'(CellWords) - 1) / int'(CellWords);
  note($sformatf(
       "%0d events of %0d fragments of %0d words stored behind stalled outputs",
       Events,
       NumPorts,
       length
       ));
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 0, TimeoutReset);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, TimeoutReset, frag_cells,
            int'(NumCells));

  // Store every event, then release the outputs in one cycle
  plan_stall_outputs();
  sent_before = events_out;
  for (int e = 0; e < Events; e++) plan_event(32'(400 + e), 0, AllPorts, length, length, 70 + e);
  wait_links_idle();
  wait_cycles(300);
  if (events_out != sent_before) tb_fail("an event left a stalled output");
  foreach (payload_bytes_dest[d]) begin
    payload_bytes_dest[d] = 0;
    first_beat_dest[d] = -1;
  end
  release_cycle = cycle + 1;
  plan_release_outputs();
  wait_events(sent_before + Events);

  // Report the payload rate of each output and of all four
  total_bytes = 0;
  total_first = -1;
  total_last  = 0;
  for (int d = 0; d < NumDests; d++) begin
    expect_event_count(d, Events / NumDests);
    span = last_beat_dest[d] - first_beat_dest[d] + 1;
    rate = real'(payload_bytes_dest[d]) / real'(span);
    note($sformatf(
         "dest %0d: first beat %0d cycles after the release, %0d payload bytes in %0d cycles",
         d,
         first_beat_dest[d] - release_cycle,
         payload_bytes_dest[d],
         span
         ));
    $display("FIGURE egress_lockstep_dest%0d_bytes_per_cycle %0.4f info", d, rate);
    total_bytes += payload_bytes_dest[d];
    if (total_first < 0 || first_beat_dest[d] < total_first) total_first = first_beat_dest[d];
    if (last_beat_dest[d] > total_last) total_last = last_beat_dest[d];
  end
  rate = real'(total_bytes) / real'(total_last - total_first + 1);
  $display("FIGURE egress_lockstep_total_bytes_per_cycle %0.4f info", rate);
endtask
