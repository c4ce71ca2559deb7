// Monitoring copy tests

localparam int unsigned MonStatCopies = 'h0;
localparam int unsigned MonStatSkipsQueue = 'h4;
localparam int unsigned MonStatSkipsCharge = 'h8;
localparam logic [ApbAddrW-1:0] MonAddrDoubleFrees = 12'h588;
localparam logic [ApbAddrW-1:0] MonAddrCfgRejects = 12'h594;
localparam int unsigned MonFragMax = 4;
localparam longint MonForever = 64'h7FFF_FFFF_FFFF;

// Events an output takes ahead of their header beats, copies or primaries
localparam int unsigned MonTakenAhead = 6;

// A close can trail the last trailer by the lookup and commit time, so two
// closes are taken as ordered only when their last trailers lie this far apart
localparam int unsigned MonCloseMargin = 48;

// One event as seen at an output
typedef struct {
  bit [31:0] signature;
  int beats;
  int dest;
  int field_dest;
  int cls;
  bit monitored;
  bit partial;
  logic [15:0] received;
  logic [4:0] status;
  longint first;
  longint last;
} mon_event_t;

// Settings the watch checks the outputs against
bit mon_watch = 1'b0;
bit mon_sig_enable = 1'b1;
int mon_dest_now = 0;
int mon_cells_now = int'(MonCellsReset);
int mon_prescale_now[NumClasses];
bit mon_id_ordered[NumClasses];

// Output watch state
bit mon_open[NumDests];
bit mon_current_copy[NumDests];
bit [31:0] mon_current_id[NumDests];
mon_event_t mon_current[NumDests];

// Events seen since the last clear
mon_event_t mon_primary[bit [31:0]];
mon_event_t mon_copy[bit [31:0]];
int mon_primary_times[bit [31:0]];
int mon_copy_times[bit [31:0]];
bit mon_differ_ok[bit [31:0]];
bit [31:0] mon_copy_order[$];
bit [31:0] mon_last_id[NumDests][NumClasses];
bit mon_last_valid[NumDests][NumClasses];
longint mon_copies_class[NumClasses];
longint mon_monitored_class[NumClasses];
longint mon_primaries_class[NumClasses];
longint mon_primaries_dest[NumDests];
longint mon_copies_field[NumDests];

// MON_CHARGED sampler
bit mon_sample_enable = 1'b0;
bit mon_sample_busy = 1'b0;
int mon_sample_gap = 40;
longint mon_charged_max;
longint mon_charged_samples;

function automatic void mon_clear();
  mon_primary.delete();
  mon_copy.delete();
  mon_primary_times.delete();
  mon_copy_times.delete();
  mon_differ_ok.delete();
  mon_copy_order.delete();
  foreach (mon_copies_class[c]) begin
    mon_copies_class[c] = 0;
    mon_monitored_class[c] = 0;
    mon_primaries_class[c] = 0;
  end
  foreach (mon_primaries_dest[d]) begin
    mon_primaries_dest[d] = 0;
    mon_copies_field[d] = 0;
    for (int c = 0; c < NumClasses; c++) mon_last_valid[d][c] = 1'b0;
  end
endfunction

// Check the header bits of one event against the monitoring settings
function automatic void mon_check_header(int dest, bit [31:0] word0, bit [31:0] event_id);
  int field;
  int cls;
  field = int'(word0[3:2]);
  cls = int'(word0[1:0]);
  if (word0[4]) begin
    if (!word0[5]) tb_fail($sformatf("copy of 0x%08h on dest %0d lacks the monitored bit", event_id, dest));
    if (dest != mon_dest_now)
      tb_fail($sformatf("copy of 0x%08h left on dest %0d, MON_DEST is %0d", event_id, dest, mon_dest_now));
    if (field == mon_dest_now)
      tb_fail($sformatf("copy of 0x%08h made though its own destination %0d is MON_DEST", event_id,
                        field));
    if (mon_prescale_now[cls] == 0)
      tb_fail($sformatf("copy of 0x%08h of class %0d, whose prescale is 0", event_id, cls));
  end else if (word0[5]) begin
    if (dest != mon_dest_now)
      tb_fail($sformatf("primary 0x%08h on dest %0d has the monitored bit, MON_DEST is %0d", event_id,
                        dest, mon_dest_now));
    if (mon_prescale_now[cls] == 0)
      tb_fail($sformatf("primary 0x%08h of class %0d is monitored with prescale 0", event_id, cls));
  end
endfunction

// File one finished event
function automatic void mon_close(int dest);
  mon_event_t ev;
  bit [31:0] event_id;
  ev = mon_current[dest];
  event_id = mon_current_id[dest];
  if (mon_current_copy[dest]) begin
    if (mon_copy_times.exists(event_id)) mon_copy_times[event_id]++;
    else mon_copy_times[event_id] = 1;
    mon_copy[event_id] = ev;
    mon_copy_order.push_back(event_id);
    mon_copies_class[ev.cls]++;
    mon_copies_field[ev.field_dest]++;
    return;
  end
  if (mon_primary_times.exists(event_id)) mon_primary_times[event_id]++;
  else mon_primary_times[event_id] = 1;
  mon_primary[event_id] = ev;
  mon_primaries_class[ev.cls]++;
  mon_primaries_dest[dest]++;
  if (ev.monitored) mon_monitored_class[ev.cls]++;

  // Check ID order of the primaries of ID-ordered classes
  if (mon_id_ordered[ev.cls]) begin
    if (mon_last_valid[dest][ev.cls] && !id_newer(event_id, mon_last_id[dest][ev.cls])) begin
      tb_fail($sformatf(
              "primary 0x%08h of ID-ordered class %0d left dest %0d after 0x%08h",
              event_id,
              ev.cls,
              dest,
              mon_last_id[dest][ev.cls]
              ));
    end
    mon_last_valid[dest][ev.cls] = 1'b1;
    mon_last_id[dest][ev.cls] = event_id;
  end
endfunction

// Watch every output beat
always @(posedge clk) begin
  bit [31:0] word;
  mon_event_t ev;
  if (!rst_n) begin
    foreach (mon_open[d]) mon_open[d] = 1'b0;
  end else if (mon_watch) begin
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (!mon_open[d]) begin
          word = evt_tdata[d][31:0];
          ev.signature = 32'hFFFF_FFFF;
          ev.beats = 0;
          ev.dest = d;
          ev.field_dest = int'(word[3:2]);
          ev.cls = int'(word[1:0]);
          ev.monitored = word[5];
          ev.partial = evt_tdata[d][132];
          ev.received = evt_tdata[d][111:96];
          ev.status = '0;
          ev.first = cycle;
          ev.last = -1;
          mon_current[d] = ev;
          mon_current_id[d] = evt_tdata[d][63:32];
          mon_current_copy[d] = word[4];
          mon_open[d] = 1'b1;
          mon_check_header(d, word, evt_tdata[d][63:32]);
        end

        // Sign the beat without the copy bits and the event CRC
        if (mon_sig_enable) begin
          for (int k = 0; k < 8; k++) begin
            word = evt_tdata[d][32*k+:32];
            if (mon_current[d].beats == 0 && k == 0) word[5:4] = 2'b00;
            if (evt_tlast[d] && k == 3) word = '0;
            mon_current[d].signature = crc32_word(mon_current[d].signature, word);
          end
          mon_current[d].signature = crc32_word(mon_current[d].signature, evt_tkeep[d]);
        end
        mon_current[d].beats++;
        if (evt_tlast[d]) begin
          mon_current[d].status = evt_tdata[d][36:32];
          mon_current[d].last = cycle;
          mon_close(d);
          mon_open[d] = 1'b0;
        end
      end
    end
  end
end

// Sample MON_CHARGED against the cap while enabled
initial begin : mon_charged_sampler
  logic [31:0] value;
  forever begin
    @(posedge clk);
    if (mon_sample_enable && rst_n && edges_since_release > 3) begin
      mon_sample_busy = 1'b1;
      reg_read(RegMonCharged, value);
      mon_charged_samples++;
      if (longint'(value) > mon_charged_max) mon_charged_max = value;
      if (int'(value) > mon_cells_now)
        tb_fail($sformatf("MON_CHARGED reads %0d, above MON_CELLS %0d", value, mon_cells_now));
      mon_sample_busy = 1'b0;
      repeat (mon_sample_gap) @(posedge clk);
    end
  end
end

task automatic mon_sampler_start();
  mon_charged_max = 0;
  mon_charged_samples = 0;
  mon_sample_enable = 1'b1;
endtask

task automatic mon_sampler_stop();
  mon_sample_enable = 1'b0;
  while (mon_sample_busy) @(posedge clk);
  note($sformatf("MON_CHARGED sampled %0d times, at most %0d of %0d", mon_charged_samples,
                 mon_charged_max, mon_cells_now));
  if (mon_charged_samples == 0) tb_fail("MON_CHARGED was never sampled");
endtask

// Register helpers
function automatic logic [ApbAddrW-1:0] mon_stat_addr(int cls, int offset);
  return RegMonStatBase + ApbAddrW'(MonStatStride * cls + offset);
endfunction

// Read a register, compare it with the value the specification gives, and
// with the model where the model is exact
task automatic mon_expect(input logic [ApbAddrW-1:0] addr, input longint expected,
                          input string name, input bit statistic = 1'b0);
  logic [31:0] value;
  int model_value;
  int exact;
  int known;
  reg_read(addr, value);
  if (longint'(value) != expected) begin
    tb_fail($sformatf("%s (0x%03h) reads %0d, expected %0d", name, addr, value, expected));
  end else begin
    note($sformatf("%s = %0d as expected", name, value));
  end
  if (statistic) known = evb_model_stat_expect(int'(addr), model_value, exact);
  else known = evb_model_reg_expect(int'(addr), model_value, exact);
  if (known != 0 && exact != 0 && model_value != int'(value)) begin
    tb_fail($sformatf("%s (0x%03h) reads %0d, model expects %0d", name, addr, value, model_value));
  end
endtask

task automatic mon_set_dest(int dest);
  cfg_write(RegMonDest, 32'(dest));
  mon_dest_now = dest;
endtask

task automatic mon_set_cells(int cells);
  cfg_write(RegMonCells, 32'(cells));
  mon_cells_now = cells;
endtask

task automatic mon_set_prescale(int cls, int prescale);
  cfg_write(class_reg(cls, ClassMonPrescale), 32'(prescale));
  mon_prescale_now[cls] = prescale;
endtask

// Start watching with one monitoring destination and cap
task automatic mon_begin(int dest, int cells, int quantum = int'(MonQuantumReset));
  mon_watch = 1'b1;
  mon_clear();
  mon_set_dest(dest);
  mon_set_cells(cells);
  cfg_write(RegMonQuantum, 32'(quantum));
endtask

task automatic mon_class(int cls, bit lossless, bit id_ordered, int policy, logic [31:0] ports,
                         int prescale, int reserved = 0, int frag_max = int'(MonFragMax));
  set_class(cls, class_ctrl(lossless, id_ordered, policy, 1'b1), ports, TimeoutReset, frag_max,
            reserved);
  mon_set_prescale(cls, prescale);
  mon_id_ordered[cls] = id_ordered;
endtask

// Leave the classes that carry no traffic without ports, so that they reserve nothing
task automatic mon_idle_classes(int first);
  for (int c = first; c < NumClasses; c++) begin
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, TimeoutReset);
    mon_set_prescale(c, 0);
    mon_id_ordered[c] = 1'b0;
  end
endtask

function automatic int mon_max_event(int frag_max = int'(MonFragMax));
  return frag_max * int'(NumPorts);
endfunction

function automatic int mon_beats(int lengths[$]);
  int beats;
  beats = 2;
  foreach (lengths[i]) beats += 1 + (lengths[i] + 7) / 8;
  return beats;
endfunction

task automatic mon_wait_primaries(longint count);
  longint total;
  wait_active = 1'b1;
  forever begin
    total = 0;
    foreach (mon_primaries_class[c]) total += mon_primaries_class[c];
    if (total >= count) break;
    @(posedge clk);
  end
  wait_active = 1'b0;
endtask

// Check every copy against its primary, and every primary sent once
function automatic void mon_check_pairs();
  int compared;
  compared = 0;
  foreach (mon_copy_times[id]) begin
    if (mon_copy_times[id] != 1) tb_fail($sformatf("event 0x%08h copied %0d times", id, mon_copy_times[id]));
    if (!mon_primary.exists(id)) begin
      tb_fail($sformatf("copy of event 0x%08h has no primary", id));
      continue;
    end
    if (mon_copy[id].field_dest != mon_primary[id].dest)
      tb_fail($sformatf("copy of 0x%08h names dest %0d, its primary left on %0d", id,
                        mon_copy[id].field_dest, mon_primary[id].dest));
    if (mon_primary[id].monitored)
      tb_fail($sformatf("primary of copied event 0x%08h has the monitored bit", id));
    if (mon_sig_enable && !mon_differ_ok.exists(id) &&
        (mon_copy[id].signature != mon_primary[id].signature ||
         mon_copy[id].beats != mon_primary[id].beats)) begin
      tb_fail($sformatf(
              "copy of 0x%08h (%0d beats) differs from its primary (%0d beats)",
              id,
              mon_copy[id].beats,
              mon_primary[id].beats
              ));
    end
    compared++;
  end
  foreach (mon_primary_times[id]) begin
    if (mon_primary_times[id] != 1)
      tb_fail($sformatf("primary of event 0x%08h sent %0d times", id, mon_primary_times[id]));
  end
  note($sformatf("%0d copies compared with their primaries, %0d primaries", compared,
                 mon_primary_times.num()));
endfunction

// Check that copies left MON_DEST in the order their events closed
function automatic void mon_check_copy_order();
  bit [31:0] earlier;
  bit [31:0] later;
  int checked;
  checked = 0;
  for (int i = 0; i < mon_copy_order.size(); i++) begin
    earlier = mon_copy_order[i];
    if (!last_tlast.exists(earlier) || mon_copy[earlier].partial) continue;
    for (int j = i + 1; j < mon_copy_order.size(); j++) begin
      later = mon_copy_order[j];
      if (!last_tlast.exists(later) || mon_copy[later].partial) continue;
      checked++;
      if (last_tlast[later] + MonCloseMargin < last_tlast[earlier]) begin
        tb_fail($sformatf(
                "copy of 0x%08h (closed by %0d) left after that of 0x%08h (closed by %0d)",
                later,
                last_tlast[later],
                earlier,
                last_tlast[earlier]
                ));
      end
    end
  end
  note($sformatf("copy order checked on %0d pairs", checked));
endfunction

// Check a primary sent once and complete with the ports given
function automatic void mon_expect_primary(bit [31:0] event_id, logic [15:0] received);
  if (!mon_primary_times.exists(event_id)) begin
    tb_fail($sformatf("event 0x%08h was not sent", event_id));
  end else if (mon_primary[event_id].partial || mon_primary[event_id].received != received) begin
    tb_fail($sformatf("event 0x%08h sent with partial %0b and ports %04h, expected %04h", event_id,
                      mon_primary[event_id].partial, mon_primary[event_id].received, received));
  end
endfunction

// Compare the copy statistics of one class with the outputs. The copies, the
// skips and the monitored primaries together are the chosen events.
task automatic mon_check_class(int cls, longint chosen, longint skips_queue = -1,
                               longint skips_charge = -1);
  logic [31:0] copies;
  logic [31:0] queue;
  logic [31:0] charge;
  longint total;
  reg_read(mon_stat_addr(cls, MonStatCopies), copies);
  reg_read(mon_stat_addr(cls, MonStatSkipsQueue), queue);
  reg_read(mon_stat_addr(cls, MonStatSkipsCharge), charge);
  total = longint'(copies) + queue + charge + mon_monitored_class[cls];
  note($sformatf(
       "class %0d: %0d sent, %0d copies (%0d seen), %0d queue skips, %0d charge skips, %0d monitored, %0d chosen expected",
       cls,
       mon_primaries_class[cls],
       copies,
       mon_copies_class[cls],
       queue,
       charge,
       mon_monitored_class[cls],
       chosen
       ));
  if (longint'(copies) != mon_copies_class[cls])
    tb_fail($sformatf("class %0d: MON_COPIES reads %0d, %0d copies left MON_DEST", cls, copies,
                      mon_copies_class[cls]));
  if (total != chosen)
    tb_fail($sformatf("class %0d: copies, skips and monitored primaries make %0d, expected %0d chosen",
                      cls, total, chosen));
  if (skips_queue >= 0 && longint'(queue) != skips_queue)
    tb_fail($sformatf("class %0d: MON_SKIPS_QUEUE reads %0d, expected %0d", cls, queue, skips_queue));
  if (skips_charge >= 0 && longint'(charge) != skips_charge)
    tb_fail($sformatf("class %0d: MON_SKIPS_CHARGE reads %0d, expected %0d", cls, charge,
                      skips_charge));
  for (int k = 0; k < 3; k++) begin
    int model_value;
    int exact;
    int known;
    logic [31:0] value;
    value = k == 0 ? copies : (k == 1 ? queue : charge);
    known = evb_model_stat_expect(int'(mon_stat_addr(cls, 4 * k)), model_value, exact);
    if (known != 0 && exact != 0 && model_value != int'(value)) begin
      tb_fail($sformatf("class %0d monitor statistic +0x%0h reads %0d, model expects %0d", cls, 4 * k,
                        value, model_value));
    end
  end
endtask

// Drain and require every cell and charge back
task automatic mon_finish();
  note("waiting for the drain, then checking cells, charge and copies");
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS");
  mon_expect(RegMonCharged, 0, "MON_CHARGED");
  mon_check_pairs();
endtask

// Clear the statistics and the watch together, while drained
task automatic mon_clear_counts();
  cfg_write(RegCtrl, 32'h1 << CtrlStatsClear);
  mon_clear();
endtask

// Prescales 1 and 3, copies of several destinations, an ID-ordered class
task automatic test_mon_prescale();
  localparam int MonDest = 2;
  int events;
  int cls;
  int bcid;
  bit [31:0] event_id;
  longint off_dest;
  if (!$value$plusargs("events=%d", events)) events = 160;
  note($sformatf("%0d events, prescale 1 on class 0 and 3 on ID-ordered class 1, MON_DEST %0d",
                 events, MonDest));
  mon_begin(MonDest, 32 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_class(1, 1, 1, PolicyModulo, AllPorts, 3);
  mon_class(2, 0, 0, PolicyModulo, AllPorts, 0);
  mon_idle_classes(3);

  // Pace the ports so that MON_DEST keeps up with the copies
  plan_gap_max = 150;
  plan_bubble = 5;
  for (int e = 0; e < events; e++) begin
    event_id = 32'(1000 + e);
    cls = rng.range(0, 99) < 45 ? 0 : (rng.range(0, 99) < 70 ? 1 : 2);
    bcid = random_bcid();
    plan_event(event_id, cls, AllPorts, 0, MonFragMax * int'(CellWords) - 16, bcid);
  end
  mon_finish();

  // Every event once as a primary, and every class 0 event off MON_DEST copied
  for (int e = 0; e < events; e++) mon_expect_primary(32'(1000 + e), 16'(AllPorts));
  off_dest = 0;
  foreach (mon_primary[id]) begin
    if (mon_primary[id].cls != 0) continue;
    if (mon_primary[id].dest == MonDest) begin
      if (!mon_primary[id].monitored)
        tb_fail($sformatf("class 0 event 0x%08h on MON_DEST lacks the monitored bit", id));
    end else begin
      off_dest++;
      if (!mon_copy_times.exists(id)) tb_fail($sformatf("class 0 event 0x%08h was not copied", id));
    end
  end
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  mon_check_class(1, mon_primaries_class[1] / 3, 0, 0);
  mon_check_class(2, 0, 0, 0);
  if (mon_copies_class[0] != off_dest)
    tb_fail($sformatf("%0d class 0 copies for %0d events off MON_DEST", mon_copies_class[0], off_dest));
  for (int c = 0; c < 3; c++) begin
    mon_expect(RegClassStatBase + ApbAddrW'(ClassStatStride * c + ClassStatSent),
               mon_primaries_class[c], $sformatf("EVENTS_SENT of class %0d", c), 1'b1);
  end
  mon_check_copy_order();
  plan_gap_max = 0;
  plan_bubble = 0;
endtask

// One destination stalled for the whole traffic, copies of its events go on
task automatic test_mon_stalled_primary();
  localparam int MonDest = 0;
  localparam int Stalled = 3;
  // Cover the charges that can be held at once: those kept by the primaries
  // the stalled output has taken, and the copies that MON_DEST queues and holds
  localparam int CapEvents = 2 * MonTakenAhead + MonQueueDepth + 4;
  int events;
  int planned_stalled;
  int early;
  longint others;
  logic [31:0] value;
  // Hold more events at the stalled output than the cap covers, so that a
  // charge kept for every held event would show as charge skips
  if (!$value$plusargs("events=%d", events)) events = 4 * (CapEvents + 8);
  note($sformatf("dest %0d stalled while %0d events run, prescale 1, MON_DEST %0d, MON_CELLS of %0d events",
                 Stalled, events, MonDest, CapEvents));
  mon_begin(MonDest, CapEvents * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_idle_classes(1);
  stall_from[Stalled] = cycle;
  stall_until[Stalled] = MonForever;
  plan_gap_max = 120;
  planned_stalled = 0;
  others = 0;
  for (int e = 0; e < events; e++) begin
    plan_event(32'(500 + e), 0, AllPorts, 0, 48, random_bcid());
    if ((500 + e) % NumDests == Stalled) planned_stalled++;
    else others++;
  end

  // Wait for every primary of the other destinations and every copy
  wait_links_idle();
  mon_wait_primaries(others);
  wait_active = 1'b1;
  while (mon_copies_field[Stalled] < planned_stalled && cycle < last_progress + 4000) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(200);
  note($sformatf("before the release: %0d primaries, %0d copies of the stalled destination's %0d events",
                 others, mon_copies_field[Stalled], planned_stalled));
  if (mon_primaries_dest[Stalled] != 0) tb_fail("the stalled destination sent an event");
  if (mon_copies_field[Stalled] != planned_stalled)
    tb_fail($sformatf("%0d copies of the %0d events held at dest %0d left MON_DEST",
                      mon_copies_field[Stalled], planned_stalled, Stalled));

  // A copy that finished before its primary started returns its charge then.
  // Only the primaries the stalled output has taken can still keep one.
  reg_read(RegMonCharged, value);
  note($sformatf("MON_CHARGED = %0d with dest %0d stalled", value, Stalled));
  wait_cycles(1000);
  reg_read(RegMonCharged, value);
  note($sformatf("MON_CHARGED = %0d 1,000 cycles later", value));
  if (int'(value) > MonTakenAhead * mon_max_event())
    tb_fail($sformatf("MON_CHARGED reads %0d with %0d events held, above the %0d cells of the %0d primaries a stalled output can take",
                      value, planned_stalled, MonTakenAhead * mon_max_event(), MonTakenAhead));
  if (int'(value) % mon_max_event() != 0)
    tb_fail($sformatf("MON_CHARGED reads %0d, not a whole number of charges of %0d cells", value,
                      mon_max_event()));

  // Release, then every primary leaves and every cell returns
  stall_until[Stalled] = cycle;
  mon_finish();
  for (int e = 0; e < events; e++) mon_expect_primary(32'(500 + e), 16'(AllPorts));
  early = 0;
  foreach (mon_copy[id]) begin
    if (mon_primary.exists(id) && mon_copy[id].last < mon_primary[id].first) early++;
  end
  note($sformatf("%0d copies finished before their primary started", early));
  if (early < planned_stalled)
    tb_fail($sformatf("only %0d copies of %0d left ahead of their stalled primaries", early,
                      planned_stalled));
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  mon_check_copy_order();
  plan_gap_max = 0;
endtask

// Traffic of one phase of the stalled MON_DEST test, hinted away from MON_DEST
task automatic mon_hinted_phase(bit [31:0] base, int events, int mon_dest, output real duty);
  int index;
  int bcid;
  int hint;
  duty_cycles = 0;
  duty_ready = 0;
  duty_enable = 1'b1;
  for (int e = 0; e < events; e++) begin
    hint = e % (int'(NumDests) - 1);
    if (hint >= mon_dest) hint++;
    bcid = random_bcid();
    index = add_accept(base + 32'(e), 0, bcid, hint, 1'b1);
    plan_event(base + 32'(e), 0, AllPorts, 16, 64, bcid, index);
  end
  wait_links_idle();
  duty_enable = 1'b0;
  duty = real'(duty_ready) / real'(duty_cycles * NumPorts);
endtask

// MON_DEST stalled for ever: skips, full rate elsewhere, no lossless drop
task automatic test_mon_dest_stalled();
  localparam int MonDest = 3;
  int events;
  int max_event;
  real reference;
  real duty;
  logic [31:0] copies;
  logic [31:0] value;
  longint dropped;
  if (!$value$plusargs("events=%d", events)) events = 96;
  max_event = mon_max_event();
  note($sformatf("trigger-driven, hints to dests other than MON_DEST %0d, which is stalled", MonDest));
  cfg_write(RegMode, 32'h0);
  mon_begin(MonDest, (MonQueueDepth + MonTakenAhead + 4) * max_event);
  mon_class(0, 1, 0, PolicyHint, AllPorts, 0);
  mon_idle_classes(1);
  stall_from[MonDest] = cycle;
  stall_until[MonDest] = MonForever;

  // Measure the input with no copy made, then with every event chosen
  note($sformatf("reference phase: %0d events, prescale 0", events));
  mon_hinted_phase(32'd1, events, MonDest, reference);
  wait_drained();
  mon_set_prescale(0, 1);
  note($sformatf("monitored phase: %0d events, prescale 1", events));
  mon_sampler_start();
  mon_hinted_phase(32'(1 + events), events, MonDest, duty);
  mon_wait_primaries(2 * events);
  wait_cycles(200);
  mon_sampler_stop();
  $display("FIGURE mon_dest_stalled_reference_tready_duty %0.4f info", reference);
  $display("FIGURE mon_dest_stalled_tready_duty %0.4f info", duty);
  if (duty < reference - 0.02)
    tb_fail($sformatf("input duty %0.4f with MON_DEST stalled, %0.4f without copies", duty, reference));

  // The queue is full, and the stalled output may hold copies it has taken
  reg_read(mon_stat_addr(0, MonStatCopies), copies);
  if (copies < MonQueueDepth || copies > MonQueueDepth + MonTakenAhead)
    tb_fail($sformatf("MON_COPIES reads %0d with MON_DEST stalled, expected %0d to %0d", copies,
                      MonQueueDepth, MonQueueDepth + MonTakenAhead));
  mon_expect(mon_stat_addr(0, MonStatSkipsQueue), longint'(events) - copies, "MON_SKIPS_QUEUE", 1'b1);
  mon_expect(mon_stat_addr(0, MonStatSkipsCharge), 0, "MON_SKIPS_CHARGE", 1'b1);
  mon_expect(RegMonCharged, longint'(copies) * max_event, "MON_CHARGED with the copies held");
  dropped = 0;
  for (int p = 0; p < NumPorts; p++) begin
    read_port_stat(p, PortStatDropped, value);
    dropped += value;
  end
  $display("FIGURE mon_dest_stalled_lossless_dropped %0d target==0 %s", dropped,
           dropped == 0 ? "PASS" : "FAIL");
  if (dropped != 0) tb_fail($sformatf("%0d fragments dropped", dropped));

  // Release MON_DEST, and the held copies leave
  stall_until[MonDest] = cycle;
  mon_finish();
  mon_check_class(0, events, longint'(events) - copies, 0);
  for (int e = 0; e < 2 * events; e++) mon_expect_primary(32'(1 + e), 16'(AllPorts));
endtask

// Plan events off MON_DEST, modulo over four destinations
function automatic void mon_plan_off_dest(inout bit [31:0] next_id, input int count, input int mon_dest,
                                          input int cls);
  for (int e = 0; e < count; e++) begin
    while (int'(next_id % NumDests) == mon_dest) next_id++;
    plan_event(next_id, cls, AllPorts, 0, 48, random_bcid());
    next_id++;
  end
endfunction

// Every kind of skip, each in its own counter
task automatic test_mon_skips();
  localparam int MonDest = 1;
  localparam int QueueEvents = 24;
  // Stay below the queue places, so that the cap and not the queue decides
  localparam int CapCopies = MonQueueDepth > 5 ? 5 : (MonQueueDepth > 1 ? MonQueueDepth - 1 : 1);
  localparam int CapEvents = 12;
  localparam int LaterEvents = 4;
  localparam int SharedEvents = 12;
  int max_event;
  bit [31:0] next_id;
  logic [31:0] copies;
  longint on_dest;
  max_event = mon_max_event();
  next_id = 32'd100;
  mon_begin(MonDest, 32 * max_event);
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_idle_classes(1);

  // Monitor queue full
  note($sformatf("queue full: MON_DEST %0d stalled, %0d events off it", MonDest, QueueEvents));
  stall_from[MonDest] = cycle;
  stall_until[MonDest] = MonForever;
  mon_plan_off_dest(next_id, QueueEvents, MonDest, 0);
  wait_links_idle();
  mon_wait_primaries(QueueEvents);
  wait_cycles(200);
  reg_read(mon_stat_addr(0, MonStatCopies), copies);
  if (copies < MonQueueDepth || copies > MonQueueDepth + MonTakenAhead)
    tb_fail($sformatf("MON_COPIES reads %0d with the queue full, expected %0d to %0d", copies,
                      MonQueueDepth, MonQueueDepth + MonTakenAhead));
  mon_expect(mon_stat_addr(0, MonStatSkipsQueue), QueueEvents - copies, "MON_SKIPS_QUEUE", 1'b1);
  mon_expect(mon_stat_addr(0, MonStatSkipsCharge), 0, "MON_SKIPS_CHARGE", 1'b1);
  mon_expect(RegMonCharged, longint'(copies) * max_event, "MON_CHARGED with the queue full");
  stall_until[MonDest] = cycle;
  mon_finish();
  mon_check_class(0, QueueEvents, QueueEvents - copies, 0);

  // Cap exactly full
  note($sformatf("cap full: MON_CELLS of %0d events, %0d events off MON_DEST", CapCopies, CapEvents));
  mon_clear_counts();
  mon_set_cells(CapCopies * max_event);
  stall_from[MonDest] = cycle;
  stall_until[MonDest] = MonForever;
  mon_plan_off_dest(next_id, CapEvents, MonDest, 0);
  wait_links_idle();
  mon_wait_primaries(CapEvents);
  wait_cycles(200);
  mon_expect(mon_stat_addr(0, MonStatCopies), CapCopies, "MON_COPIES", 1'b1);
  mon_expect(mon_stat_addr(0, MonStatSkipsCharge), CapEvents - CapCopies, "MON_SKIPS_CHARGE", 1'b1);
  mon_expect(mon_stat_addr(0, MonStatSkipsQueue), 0, "MON_SKIPS_QUEUE", 1'b1);
  mon_expect(RegMonCharged, mon_cells_now, "MON_CHARGED at the cap");
  stall_until[MonDest] = cycle;
  wait_drained();
  mon_expect(RegMonCharged, 0, "MON_CHARGED after the copies left");

  // The returned charge takes new copies, one event at a time so that each
  // charge has returned before the next choice
  note($sformatf("%0d events one at a time with MON_DEST ready after the cap was reached",
                 LaterEvents));
  for (int e = 0; e < LaterEvents; e++) begin
    mon_plan_off_dest(next_id, 1, MonDest, 0);
    wait_drained();
  end
  mon_finish();
  mon_check_class(0, CapEvents + LaterEvents, 0, CapEvents - CapCopies);
  if (mon_copies_class[0] != CapCopies + LaterEvents)
    tb_fail($sformatf("%0d copies after the cap, expected %0d", mon_copies_class[0],
                      CapCopies + LaterEvents));

  // No shared cells
  note($sformatf("no shared cells: class 0 reserves all %0d cells, %0d events", NumCells, SharedEvents));
  mon_clear_counts();
  mon_set_cells(32 * max_event);
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1, int'(NumCells));
  on_dest = 0;
  for (int e = 0; e < SharedEvents; e++) begin
    plan_event(next_id, 0, AllPorts, 0, 48, random_bcid());
    if (int'(next_id % NumDests) == MonDest) on_dest++;
    next_id++;
  end
  mon_finish();
  mon_check_class(0, SharedEvents, 0, SharedEvents - on_dest);
  if (mon_copies_class[0] != 0) tb_fail("a copy was made with no shared cells");
  if (mon_monitored_class[0] != on_dest)
    tb_fail($sformatf("%0d monitored primaries on MON_DEST, expected %0d", mon_monitored_class[0],
                      on_dest));
endtask

// Meetings of a copy and its primary
localparam int MeetMonDest = 0;
localparam int MeetPrimary = 1;
localparam int MeetTrials = 11;
localparam int MeetSweep = 4;

bit [31:0] meet_next_id;
bit [31:0] meet_background_id;

// One trial: a filler event and then the target event of the same class
// queue at the stalled primary output, and their copies at the stalled
// MON_DEST. The two are released so that the target's copy ends offset
// cycles from the planned meeting.
task automatic mon_meet_trial(int goal, int offset, output int miss);
  bit [31:0] filler;
  bit [31:0] target;
  int filler_lengths[$];
  int target_lengths[$];
  int filler_beats;
  int target_beats;
  int bcid;
  longint release_primary;
  longint release_copy;
  tb_frag frag;

  // Pick IDs whose modulo destination is the primary output
  while (int'(meet_next_id % NumDests) != MeetPrimary) meet_next_id++;
  filler = meet_next_id;
  meet_next_id++;
  while (int'(meet_next_id % NumDests) != MeetPrimary) meet_next_id++;
  target = meet_next_id;
  meet_next_id++;

  stall_from[MeetMonDest] = cycle;
  stall_until[MeetMonDest] = MonForever;
  stall_from[MeetPrimary] = cycle;
  stall_until[MeetPrimary] = MonForever;
  bcid = random_bcid();
  for (int p = 0; p < NumPorts; p++) begin
    filler_lengths.push_back(rng.range(4, 40));
    frag = plan_fragment(p, filler, 0, bcid, filler_lengths[p]);
  end
  for (int p = 0; p < NumPorts; p++) begin
    target_lengths.push_back(rng.range(4, 40));
    frag = plan_fragment(p, target, 0, bcid + 1, target_lengths[p]);
  end
  filler_beats = mon_beats(filler_lengths);
  target_beats = mon_beats(target_lengths);

  // Keep other outputs reusing freed cells meanwhile
  for (int k = 0; k < 2; k++) begin
    while (int'(meet_background_id % NumDests) <= MeetPrimary) meet_background_id++;
    plan_event(meet_background_id, 1, AllPorts, 0, 64, random_bcid());
    meet_background_id++;
  end
  wait_links_idle();
  wait_cycles(100);

  // Release the primary output, and MON_DEST at the planned offset. Both
  // outputs send the filler first, its primary and its copy.
  release_primary = cycle + 20 + target_beats;
  if (goal == 0) release_copy = release_primary + offset;
  else release_copy = release_primary - target_beats + 1 + offset;
  if (release_copy < cycle + 4) release_copy = cycle + 4;
  stall_until[MeetPrimary] = release_primary;
  stall_until[MeetMonDest] = release_copy;
  wait_active = 1'b1;
  while (!mon_copy_times.exists(target) || !mon_primary_times.exists(target)) @(posedge clk);
  wait_active = 1'b0;
  if (goal == 0) miss = int'(mon_copy[target].last - mon_primary[target].last);
  else miss = int'(mon_copy[target].last - mon_primary[target].first);
  note($sformatf(
       "%s trial, offset %0d: copy of 0x%08h %0d to %0d, released %0d, primary %0d to %0d after filler %0d to %0d, released %0d, %0d cycles off",
       goal == 0 ? "same end" : "end at start",
       offset,
       target,
       mon_copy[target].first,
       mon_copy[target].last,
       release_copy,
       mon_primary[target].first,
       mon_primary[target].last,
       mon_primary.exists(filler) ? mon_primary[filler].first : -1,
       mon_primary.exists(filler) ? mon_primary[filler].last : -1,
       release_primary,
       miss
       ));
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
  mon_expect(RegMonCharged, 0, "MON_CHARGED after the trial");
endtask

// Fillers for the dispatch meeting: one empty fragment on port 0 of class 2
localparam int MeetFillerClass = 2;
localparam int MeetFillers = MonTakenAhead;
bit [31:0] meet_filler_id;

// One trial of the dispatch meeting. The primary output is stalled with
// fillers ahead of the target, so the target is taken by the output only when
// a place frees there, at the end of one of the fillers. The copy is released
// so that it ends reach cycles after the primary output's release.
task automatic mon_dispatch_trial(int reach, int lead, output int landed, output int filler_end[$]);
  bit [31:0] target;
  bit [31:0] fillers[$];
  int lengths[$];
  int bcid;
  longint release_primary;
  longint release_copy;
  tb_frag frag;

  stall_from[MeetMonDest] = cycle;
  stall_until[MeetMonDest] = MonForever;
  stall_from[MeetPrimary] = cycle;
  stall_until[MeetPrimary] = MonForever;

  // Fillers first, so that they hold the places of the stalled output
  for (int f = 0; f < MeetFillers; f++) begin
    while (int'(meet_filler_id % NumDests) != MeetPrimary) meet_filler_id++;
    fillers.push_back(meet_filler_id);
    frag = plan_fragment(0, meet_filler_id, MeetFillerClass, random_bcid(), 0);
    meet_filler_id++;
  end
  wait_links_idle();
  wait_cycles(100);

  // The target, copied to the stalled MON_DEST
  while (int'(meet_next_id % NumDests) != MeetPrimary) meet_next_id++;
  target = meet_next_id;
  meet_next_id++;
  // Keep the target's length the same in every trial, so that its copy
  // takes the same time after each release
  bcid = random_bcid();
  for (int p = 0; p < NumPorts; p++) begin
    lengths.push_back(8);
    frag = plan_fragment(p, target, 0, bcid, lengths[p]);
  end
  wait_links_idle();
  wait_cycles(100);

  // Release the primary output, and MON_DEST so that the copy ends on time
  release_primary = cycle + 40 + 2 * mon_beats(lengths);
  release_copy = release_primary + reach - lead;
  if (release_copy < cycle + 4) release_copy = cycle + 4;
  stall_until[MeetPrimary] = release_primary;
  stall_until[MeetMonDest] = release_copy;
  wait_active = 1'b1;
  while (!mon_copy_times.exists(target) || !mon_primary_times.exists(target)) @(posedge clk);
  wait_active = 1'b0;
  landed = int'(mon_copy[target].last - release_primary);
  filler_end.delete();
  foreach (fillers[f]) begin
    if (mon_primary.exists(fillers[f])) filler_end.push_back(int'(mon_primary[fillers[f]].last - release_primary));
  end
  note($sformatf("dispatch trial: copy of 0x%08h ends %0d cycles after the release (asked %0d), fillers end at %p",
                 target, landed, reach, filler_end));
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
  mon_expect(RegMonCharged, 0, "MON_CHARGED after the trial");
endtask

// Sweep the end of a copy over every cycle at which its primary can be taken
task automatic mon_meet_dispatch();
  int lead;
  int landed;
  int filler_end[$];
  int first;
  int last;
  int reach;
  int trials;
  bit covered[int];
  int missing;
  meet_filler_id = 32'h2000;
  mon_class(MeetFillerClass, 1, 0, PolicyModulo, 32'h1, 0);

  // Measure how long the copy takes after its release, and where the fillers end
  lead = 0;
  mon_dispatch_trial(0, lead, landed, filler_end);
  if (filler_end.size() != MeetFillers) end_test("the fillers of the dispatch trial were not seen");
  lead = landed;
  first = filler_end[0] - 2;
  last = filler_end[0];
  foreach (filler_end[f]) last = filler_end[f] > last ? filler_end[f] : last;
  last += 4;
  note($sformatf("copy ends %0d cycles after its release, sweeping %0d to %0d", lead, first, last));

  // Aim at every cycle of the span, and aim again at the ones missed
  trials = 0;
  reach = first;
  while (reach <= last && trials < 2 * (last - first + 1)) begin
    mon_dispatch_trial(reach, lead, landed, filler_end);
    trials++;
    covered[landed] = 1'b1;
    lead += landed - reach;
    while (reach <= last && covered.exists(reach)) reach++;
  end
  missing = 0;
  for (int k = first; k <= last; k++) if (!covered.exists(k)) missing++;
  $display("FIGURE mon_meet_dispatch_cycles_missed %0d target==0 %s", missing,
           missing == 0 ? "PASS" : "FAIL");
  if (missing != 0)
    tb_fail($sformatf("%0d cycles of %0d to %0d were not reached by a copy's end in %0d trials", missing,
                      first, last, trials));
endtask

// A copy ending with its primary, and a copy ending as its primary starts
task automatic test_mon_meet();
  int miss;
  int offset;
  int centre;
  int hits[2];
  int sweep;
  bit found;
  note("copy and primary released at computed cycles around each meeting");
  meet_next_id = 32'd5;
  meet_background_id = 32'h1000;
  mon_begin(MeetMonDest, 16 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_class(1, 1, 0, PolicyModulo, AllPorts, 0);
  mon_idle_classes(2);
  if ($test$plusargs("dispatch")) begin
    note("copy ends swept over the cycles at which its stalled primary is taken");
    mon_meet_dispatch();
    mon_finish();
    mon_check_class(0, mon_primaries_class[0], 0, 0);
    mon_expect(MonAddrDoubleFrees, 0, "DOUBLE_FREES", 1'b1);
    mon_expect(AddrLeakedCells, 0, "LEAKED_CELLS", 1'b1);
    return;
  end
  for (int goal = 0; goal < 2; goal++) begin
    offset = 0;
    centre = 0;
    found = 1'b0;
    sweep = 0;
    hits[goal] = 0;
    for (int t = 0; t < MeetTrials; t++) begin
      mon_meet_trial(goal, offset, miss);
      if (miss == 0) begin
        hits[goal]++;
        if (!found) centre = offset;
        found = 1'b1;
      end

      // Steer onto the meeting, then sweep around it
      if (!found) begin
        offset -= miss;
        if (offset > 60) offset = 60;
        if (offset < -60) offset = -60;
      end else begin
        sweep++;
        if (sweep > 2 * MeetSweep) break;
        offset = centre + ((sweep % 2 == 1) ? (sweep + 1) / 2 : -(sweep / 2));
      end
    end
  end
  $display("FIGURE mon_meet_same_end_hits %0d target>=1 %s", hits[0], hits[0] >= 1 ? "PASS" : "FAIL");
  $display("FIGURE mon_meet_end_at_start_hits %0d target>=1 %s", hits[1],
           hits[1] >= 1 ? "PASS" : "FAIL");
  if (hits[0] == 0) tb_fail("no trial ended a copy in the cycle of its primary's end");
  if (hits[1] == 0) tb_fail("no trial ended a copy in the cycle of its primary's first beat");
  mon_finish();
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  mon_expect(MonAddrDoubleFrees, 0, "DOUBLE_FREES", 1'b1);
  mon_expect(AddrLeakedCells, 0, "LEAKED_CELLS", 1'b1);
endtask

// Store one 16-cell fragment of port 0 tagged for the fault finder
task automatic mon_fault_event(int event_id);
  tb_frag frag;
  frag = plan_fragment(0, 32'(event_id), 0, event_id, FaultFragWords);
  for (int i = 0; i < int'(FaultFragWords); i++) frag.words[3+i] = fault_word(event_id, i);
  frag.words[3+FaultFragWords] = crc32_words(frag.words, 0, 3 + FaultFragWords);
endtask

// One port, destinations 0 and 1, MON_DEST 1, so even IDs are copied
task automatic mon_fault_setup();
  check_irq_at_finish = 1'b1;
  map_cell_tiles();
  cfg_write(RegPortEnable, 32'h1);
  cfg_write(RegDestEnable, 32'h3);
  mon_begin(1, 8 * 16);
  mon_class(0, 1, 0, PolicyModulo, 32'h1, 1, 0, 16);
  mon_idle_classes(1);
endtask

task automatic mon_wait_primary(bit [31:0] event_id);
  wait_active = 1'b1;
  while (!mon_primary_times.exists(event_id)) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(50);
endtask

function automatic void mon_expect_status(bit [31:0] event_id, bit copy, bit data_error);
  mon_event_t ev;
  string name;
  name = copy ? "copy" : "primary";
  if (copy ? !mon_copy.exists(event_id) : !mon_primary.exists(event_id)) begin
    tb_fail($sformatf("%s of event %0d not seen", name, event_id));
    return;
  end
  ev = copy ? mon_copy[event_id] : mon_primary[event_id];
  if (ev.status[0] != data_error)
    tb_fail($sformatf("%s of event %0d has data_error %0b, expected %0b", name, event_id, ev.status[0],
                      data_error));
endfunction

// Data errors read by both sends of an event, and by the copy alone
task automatic test_mon_data_error();
  cell_place_t place;
  bit found;
  int word;
  int first_bit;
  int second_bit;
  note("one port, MON_DEST 1: a double and a single data error read by primary and copy");
  mon_fault_setup();

  // Events 2 and 4 with both outputs stalled
  plan_stall_outputs();
  mon_fault_event(2);
  mon_fault_event(4);
  wait_links_idle();
  wait_cycles(100);
  find_cell(2, 10, place, found);
  if (!found) end_test("stored cells not found");
  word = 10 * int'(CellWords) + 6;
  first_bit = rng.range(0, 15);
  second_bit = rng.range(16, 31);
  flip_cell_bit(place, word_bit(6) + first_bit);
  flip_cell_bit(place, word_bit(6) + second_bit);
  void'(evb_model_memory_fault(2, 0, 2, word, (1 << first_bit) | (1 << second_bit)));
  find_cell(4, 9, place, found);
  if (!found) end_test("stored cells not found");
  first_bit = rng.range(0, 31);
  flip_cell_bit(place, word_bit(3) + first_bit);
  void'(evb_model_memory_fault(1, 0, 4, 9 * int'(CellWords) + 3, 0));
  plan_release_outputs();
  wait_drained();

  // Event 6: a double error after the primary, met by the copy alone
  note("event 6: double data error after the primary left, before its copy");
  stall_from[1] = cycle;
  stall_until[1] = MonForever;
  mon_fault_event(6);
  mon_wait_primary(32'd6);
  find_cell(6, 10, place, found);
  if (!found) end_test("stored cells not found");
  word = 10 * int'(CellWords) + 6;
  first_bit = rng.range(0, 15);
  second_bit = rng.range(16, 31);
  flip_cell_bit(place, word_bit(6) + first_bit);
  flip_cell_bit(place, word_bit(6) + second_bit);
  void'(evb_model_memory_fault(2, 0, 6, word, (1 << first_bit) | (1 << second_bit)));
  mon_differ_ok[32'd6] = 1'b1;
  stall_until[1] = cycle;
  mon_finish();

  // Check the trailers and the counts, one per read that met each error
  mon_expect_status(2, 1'b0, 1'b1);
  mon_expect_status(2, 1'b1, 1'b1);
  mon_expect_status(4, 1'b0, 1'b0);
  mon_expect_status(4, 1'b1, 1'b0);
  mon_expect_status(6, 1'b0, 1'b0);
  mon_expect_status(6, 1'b1, 1'b1);
  if (mon_copy.exists(32'd6) && mon_primary.exists(32'd6) &&
      mon_copy[32'd6].signature == mon_primary[32'd6].signature)
    tb_fail("the copy of event 6 does not show the error its read met");
  mon_expect(AddrEccUncorrectable, 3, "ECC_UNCORRECTABLE", 1'b1);
  mon_expect(AddrEccCorrected, 2, "ECC_CORRECTED", 1'b1);
  mon_expect(AddrLeakedCells, 0, "LEAKED_CELLS", 1'b1);
  mon_check_class(0, 3, 0, 0);
endtask

// Settle the model at a drain, as the end of a test does
task automatic mon_settle_model();
  int popped;
  int mismatches;
  err_poll_enable = 1'b0;
  apb_lock();
  apb_locked = 1'b0;
  do drain_records(popped); while (popped > 0);
  flush_stalls();
  mismatches = evb_model_finish();
  if (mismatches != 0)
    tb_fail($sformatf("model at the drain: %0d mismatches, last: %s", mismatches, evb_model_message()));
  err_poll_enable = 1'b1;
  reg_check(RegIrqStatus, "IRQ_STATUS");
endtask

// Read an ECC counter of one link error in a copied event
task automatic mon_expect_link_count(input logic [ApbAddrW-1:0] addr, input string name);
  logic [31:0] value;
  int model_value;
  int exact;
  int known;
  reg_read(addr, value);
  if (value < 2 || value > 3) tb_fail($sformatf("%s reads %0d, expected 2 or 3", name, value));
  else note($sformatf("%s = %0d", name, value));
  known = evb_model_stat_expect(int'(addr), model_value, exact);
  if (known != 0 && exact != 0 && model_value != int'(value))
    tb_fail($sformatf("%s reads %0d, model expects %0d", name, value, model_value));
endtask

// Link errors met by the copy and the freeing, after the primary left
task automatic test_mon_link_error();
  cell_place_t place;
  cell_place_t next;
  bit found;
  bit done;
  int bits[$];
  logic [31:0] value;
  note("one port, MON_DEST 1 stalled: link errors after the primary left, before its copy");
  mon_fault_setup();
  stall_from[1] = cycle;
  stall_until[1] = MonForever;

  // Event 2: two bits of the link of cell 9, which leads to cell 13
  mon_fault_event(2);
  mon_wait_primary(32'd2);
  find_cell(2, 9, place, found);
  if (found) find_cell(2, 13, next, found);
  if (!found) end_test("stored cells not found");
  bits = '{0, 3};
  flip_link(place, next, bits, done);
  if (done) void'(evb_model_memory_fault(3, 0, 2, 9, 0));
  mon_differ_ok[32'd2] = 1'b1;

  // Event 4: one bit of the link of cell 8, which leads to cell 12
  mon_fault_event(4);
  mon_wait_primary(32'd4);
  find_cell(4, 8, place, found);
  if (found) find_cell(4, 12, next, found);
  if (!found) end_test("stored cells not found");
  bits = '{5};
  flip_link(place, next, bits, done);
  if (done) void'(evb_model_memory_fault(4, 0, 4, 8, 0));
  reg_read(RegMonCharged, value);
  note($sformatf("MON_CHARGED = %0d with both copies waiting", value));
  if (value != 2 * 16) tb_fail($sformatf("MON_CHARGED reads %0d, expected %0d", value, 2 * 16));

  // Release the copies, and the drain recovers the cells the freeing missed
  stall_until[1] = cycle;
  mon_finish();
  mon_expect_status(2, 1'b0, 1'b0);
  mon_expect_status(2, 1'b1, 1'b1);
  mon_expect_status(4, 1'b0, 1'b0);
  mon_expect_status(4, 1'b1, 1'b0);
  if (mon_copy.exists(32'd2) && mon_primary.exists(32'd2) &&
      mon_copy[32'd2].signature == mon_primary[32'd2].signature)
    tb_fail("the copy of event 2 does not show the broken link");
  mon_settle_model();

  // Each link was met by the copy and, if the cells were kept for the copy,
  // by the freeing after both. The model holds the exact count.
  mon_expect_link_count(AddrEccUncorrectable, "ECC_UNCORRECTABLE");
  mon_expect_link_count(AddrEccCorrected, "ECC_CORRECTED");
  reg_check(AddrLeakedCells, "LEAKED_CELLS");
  reg_read(AddrLeakedCells, value);
  if (value == 0) tb_fail("no leaked cell was counted");
  reg_read(RegIrqStatus, value);
  if (!value[IrqLeak]) tb_fail("LEAK cause not set at the drain");
  mon_check_class(0, 2, 0, 0);

  // New copies after the recovery
  note("six events after the recovery, with copies");
  reg_write(RegIrqStatus, 32'h7F, found);
  mon_clear();
  for (int e = 10; e < 16; e++) plan_event(32'(e), 0, 32'h1, 0, 300, random_bcid());
  mon_finish();
  if (mon_copies_class[0] != 3) tb_fail($sformatf("%0d copies after the recovery, expected 3",
                                                  mon_copies_class[0]));
endtask

// Reset with copies held, then an access and a fragment in the first cycle
task automatic test_mon_reset();
  localparam int MonDest = 3;
  int events;
  int index;
  int seen;
  bit walk;
  logic [31:0] value;
  if (!$value$plusargs("events=%d", events)) events = 60;
  walk = $test$plusargs("walk");
  note($sformatf("MON_DEST %0d stalled so that copies are held, reset in mid-traffic", MonDest));
  mon_begin(MonDest, 32 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_class(1, 1, 1, PolicyModulo, AllPorts, 2);
  mon_idle_classes(2);
  stall_from[MonDest] = cycle;
  stall_until[MonDest] = MonForever;
  plan_gap_max = 4;
  plan_bubble = 5;
  for (int e = 0; e < events; e++) plan_event(32'(3000 + e), e % 2, AllPorts, 0, 48, random_bcid());
  wait_active = 1'b1;
  while (frags_in < longint'(NumPorts) * 24) @(posedge clk);
  wait_active = 1'b0;
  reg_read(RegMonCharged, value);
  note($sformatf("MON_CHARGED = %0d before the reset", value));
  if (value == 0) tb_fail("no copy held before the reset");

  // Stop the register traffic, then reset, either at a random time or just
  // after a copy whose primary has left, while its cells are being released
  if (walk) begin
    err_poll_enable = 1'b0;
    apb_lock();
    stall_until[MonDest] = cycle;
    seen = mon_copy_order.size();
    wait_active = 1'b1;
    forever begin
      @(posedge clk);
      if (mon_copy_order.size() > seen) begin
        seen = mon_copy_order.size();
        if (mon_primary_times.exists(mon_copy_order[seen-1])) break;
      end
    end
    wait_active = 1'b0;
    note($sformatf("copy of 0x%08h finished after its primary, release walk under way",
                   mon_copy_order[seen-1]));
    repeat (rng.range(1, 6)) @(posedge clk);
  end else begin
    wait_cycles(rng.range(0, 30));
    err_poll_enable = 1'b0;
    apb_lock();
  end
  note($sformatf("asserting reset after %0d fragments and %0d events", frags_in, events_out));
  #2;
  rst_n = 1'b0;
  evb_model_reset();
  foreach (shadow_timeout[c]) shadow_timeout[c] = TimeoutReset;
  shadow_orphan_wait = OrphanWaitReset;
  watchdog_bound = TimeoutReset + OrphanWaitReset + 20_000;
  foreach (links[p]) links[p].frags.delete();
  accept_queue.delete();
  last_accept_cycle = -1000;
  stall_until[MonDest] = cycle;
  mon_clear();
  mon_dest_now = 0;
  mon_cells_now = int'(MonCellsReset);
  foreach (mon_prescale_now[c]) mon_prescale_now[c] = 0;
  repeat (4) @(posedge clk);

  // Offer a fragment on every port, an accept and a read for the first cycle
  plan_gap_max = 0;
  plan_bubble = 0;
  plan_event(32'd7000, 0, AllPorts, 2, 6, 17);
  index = add_accept(32'd7000, 0, 17);
  trig_gap = 0;
  trig_ignore_busy = 1'b1;
  check_first_cycle = 1'b1;
  apb_locked = 1'b0;
  fork
    reg_read(RegMonCharged, first_access_value);
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  note("reset released");
  wait fork;
  if (first_access_value != 0)
    tb_fail($sformatf("MON_CHARGED reads %0d in the first access after reset", first_access_value));
  if (!first_cycle_ok) tb_fail("a transfer offered in the first cycle after reset was not taken");
  check_first_cycle = 1'b0;
  trig_gap = 16;
  trig_ignore_busy = 1'b0;
  err_poll_enable = 1'b1;

  // Registers and statistics at their reset values
  mon_expect(RegMonDest, 0, "MON_DEST after reset");
  mon_expect(RegMonCells, MonCellsReset, "MON_CELLS after reset");
  mon_expect(RegMonQuantum, MonQuantumReset, "MON_QUANTUM after reset");
  for (int c = 0; c < NumClasses; c++) begin
    mon_expect(class_reg(c, ClassMonPrescale), 0, $sformatf("MON_PRESCALE of class %0d", c));
    for (int k = 0; k < 3; k++) begin
      mon_expect(mon_stat_addr(c, 4 * k), 0, $sformatf("monitor statistic %0d of class %0d", k, c),
                 1'b1);
    end
  end
  mon_finish();
  mon_expect_primary(32'd7000, 16'(AllPorts));

  // Traffic with copies again
  note($sformatf("%0d events with copies after the reset", events));
  mon_begin(2, 32 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_class(1, 1, 1, PolicyModulo, AllPorts, 2);
  mon_idle_classes(2);
  plan_gap_max = 120;
  plan_bubble = 5;
  for (int e = 0; e < events; e++) plan_event(32'(8000 + e), e % 2, AllPorts, 0, 48, random_bcid());
  mon_finish();
  for (int e = 0; e < events; e++) mon_expect_primary(32'(8000 + e), 16'(AllPorts));
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  mon_check_class(1, mon_primaries_class[1] / 2, 0, 0);
  plan_gap_max = 0;
  plan_bubble = 0;
endtask

// Send one event and wait until it has left
task automatic mon_send_one(bit [31:0] event_id, int cls);
  longint seen_before;
  seen_before = mon_primary_times.num();
  plan_event(event_id, cls, AllPorts, 0, 32, random_bcid());
  wait_active = 1'b1;
  while (mon_primary_times.num() == seen_before) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(100);
endtask

task automatic mon_expect_invalid(bit invalid, string when);
  logic [31:0] value;
  wait_cycles(8);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid] != invalid)
    tb_fail($sformatf("STATUS.CFG_INVALID is %0b %s", value[StatusCfgInvalid], when));
  else note($sformatf("STATUS.CFG_INVALID is %0b %s", invalid, when));
endtask

// Check that an event was copied or monitored exactly when chosen
function automatic void mon_expect_chosen(bit [31:0] event_id, bit chosen);
  bit seen;
  seen = mon_copy_times.exists(event_id) ||
      (mon_primary.exists(event_id) && mon_primary[event_id].monitored);
  if (seen != chosen)
    tb_fail($sformatf("event 0x%08h chosen %0b, expected %0b", event_id, seen, chosen));
endfunction

// Loads of the monitoring registers, rejected writes and invalid settings
task automatic test_mon_cfg_load();
  logic [31:0] value;
  logic [31:0] rejects;
  logic [31:0] refused;
  bit err;
  bit [31:0] next_id;
  int max_event;
  max_event = mon_max_event();
  next_id = 32'd200;

  // Reset values and a load while drained
  note("reset values, then MON_DEST 1 with prescale 1");
  mon_expect(RegMonDest, 0, "MON_DEST");
  mon_expect(RegMonCells, MonCellsReset, "MON_CELLS");
  mon_expect(RegMonQuantum, MonQuantumReset, "MON_QUANTUM");
  mon_expect(RegMonCharged, 0, "MON_CHARGED");
  for (int c = 0; c < NumClasses; c++)
    mon_expect(class_reg(c, ClassMonPrescale), 0, $sformatf("MON_PRESCALE of class %0d", c));
  mon_begin(1, 16 * max_event, 4096);
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_class(1, 0, 0, PolicyModulo, AllPorts, 0);
  mon_idle_classes(2);
  mon_expect(RegMonDest, 1, "MON_DEST");
  mon_expect(RegMonCells, 16 * max_event, "MON_CELLS");
  mon_expect(RegMonQuantum, 4096, "MON_QUANTUM");
  mon_expect(class_reg(0, ClassMonPrescale), 1, "MON_PRESCALE of class 0");
  plan_gap_max = 60;
  for (int e = 0; e < 16; e++) begin
    plan_event(next_id, 0, AllPorts, 0, 48, random_bcid());
    next_id++;
  end
  mon_finish();
  mon_check_class(0, 16, 0, 0);

  // A new MON_DEST and prescale 5 then 2, one event at a time
  note("MON_DEST 3, prescale 5 for three events, then prescale 2 for five");
  mon_clear_counts();
  mon_set_dest(3);
  mon_set_prescale(0, 5);
  for (int e = 0; e < 3; e++) begin
    mon_send_one(next_id, 0);
    mon_expect_chosen(next_id, 1'b0);
    next_id++;
  end
  wait_drained();
  mon_set_prescale(0, 2);
  for (int e = 0; e < 5; e++) begin
    mon_send_one(next_id, 0);
    mon_expect_chosen(next_id, e % 2 == 0);
    next_id++;
  end
  mon_finish();
  mon_check_class(0, 3, 0, 0);

  // Writes under traffic are rejected and change nothing
  note("monitoring writes while an event is open");
  reg_read(MonAddrCfgRejects, rejects);
  plan_event(next_id, 0, AllPorts & ~(32'h1 << (NumPorts - 1)), 4, 8, 21);
  wait_active = 1'b1;
  while (frags_in < longint'(NumPorts - 1) + 24) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(20);
  reg_write(RegMonDest, 32'h2, err);
  if (!err) tb_fail("MON_DEST write under traffic was not rejected");
  reg_write(RegMonCells, 32'h10, err);
  if (!err) tb_fail("MON_CELLS write under traffic was not rejected");
  reg_write(RegMonQuantum, 32'h100, err);
  if (!err) tb_fail("MON_QUANTUM write under traffic was not rejected");
  reg_write(class_reg(1, ClassMonPrescale), 32'h1, err);
  if (!err) tb_fail("MON_PRESCALE write under traffic was not rejected");
  mon_expect(RegMonDest, 3, "MON_DEST after a rejected write");
  mon_expect(RegMonCells, 16 * max_event, "MON_CELLS after a rejected write");
  mon_expect(RegMonQuantum, 4096, "MON_QUANTUM after a rejected write");
  mon_expect(class_reg(1, ClassMonPrescale), 0, "MON_PRESCALE after a rejected write");
  reg_read(RegIrqStatus, value);
  if (!value[IrqCfgReject]) tb_fail("IRQ_STATUS.CFG_REJECT not set after a rejected write");
  mon_expect(MonAddrCfgRejects, longint'(rejects) + 4, "CFG_REJECTS", 1'b1);
  cfg_write(RegIrqStatus, 32'h1 << IrqCfgReject);
  void'(plan_fragment(NumPorts - 1, next_id, 0, 21, 4));
  next_id++;
  mon_finish();

  // Validity of MON_DEST against DEST_ENABLE, and of MON_CELLS
  note("validity of MON_DEST and MON_CELLS");
  mon_expect_invalid(1'b0, "with MON_DEST 3 enabled");
  cfg_write(RegDestEnable, 32'h3);
  mon_expect_invalid(1'b1, "with prescale 2 and MON_DEST 3 not enabled");
  reg_read(RegClassStatBase + ApbAddrW'(ClassStatStride * 1 + ClassStatRefused), refused);
  plan_event(next_id, 1, AllPorts, 0, 8, random_bcid());
  next_id++;
  wait_drained();
  mon_expect(RegClassStatBase + ApbAddrW'(ClassStatStride * 1 + ClassStatRefused),
             longint'(refused) + 1, "EVENTS_REFUSED of lossy class 1 while invalid", 1'b1);
  mon_set_dest(1);
  mon_expect_invalid(1'b0, "with MON_DEST 1 enabled");
  cfg_write(RegDestEnable, 32'h0);
  mon_expect_invalid(1'b1, "with DEST_ENABLE 0 and MON_DEST 1");
  mon_set_dest(0);
  mon_expect_invalid(1'b0, "with DEST_ENABLE 0 and MON_DEST 0");
  cfg_write(RegDestEnable, 32'h3);
  mon_set_dest(3);
  mon_set_prescale(0, 0);
  mon_expect_invalid(1'b0, "with MON_DEST 3 not enabled and every prescale 0");
  mon_set_cells(int'(NumCells) + 1);
  mon_expect_invalid(1'b1, "with MON_CELLS one above the buffer");
  mon_set_cells(int'(NumCells));
  mon_expect_invalid(1'b0, "with MON_CELLS equal to the buffer");

  // Traffic under the last valid settings
  note("eight events with MON_DEST 1 and prescale 1 on two destinations");
  mon_set_dest(1);
  mon_set_prescale(0, 1);
  mon_clear();
  for (int e = 0; e < 8; e++) begin
    plan_event(next_id, 0, AllPorts, 0, 48, random_bcid());
    next_id++;
  end
  mon_finish();
  if (mon_copies_class[0] + mon_monitored_class[0] != 8)
    tb_fail($sformatf("%0d copies and %0d monitored of 8 events", mon_copies_class[0],
                      mon_monitored_class[0]));
  plan_gap_max = 0;
endtask

// Last cycle with BUSY cause 0 low, for the headroom test
bit mon_space_watch = 1'b0;
longint mon_space_low_cycle;
longint mon_space_high_cycles;

always @(posedge clk) begin
  if (mon_space_watch) begin
    if (!rst_n || !busy_cause[0]) mon_space_low_cycle = cycle;
    else mon_space_high_cycles++;
  end
end

// Copy count sampler: a copy made while BUSY cause 0 stayed asserted fails
bit mon_copy_sample_enable = 1'b0;
bit mon_copy_sample_busy = 1'b0;
longint mon_copy_windows;

// A copy can reach MON_COPIES a few cycles after its choice, so a sample
// window counts as asserted only if cause 0 was high this long before it
localparam int MonCountLag = 16;

initial begin : mon_copy_sampler
  logic [31:0] earlier;
  logic [31:0] later;
  longint start;
  forever begin
    @(posedge clk);
    if (mon_copy_sample_enable && rst_n && edges_since_release > 3) begin
      mon_copy_sample_busy = 1'b1;
      start = cycle;
      reg_read(mon_stat_addr(0, MonStatCopies), earlier);
      repeat (8) @(posedge clk);
      reg_read(mon_stat_addr(0, MonStatCopies), later);
      if (mon_space_low_cycle < start - MonCountLag) begin
        mon_copy_windows++;
        if (later != earlier)
          tb_fail($sformatf("MON_COPIES went from %0d to %0d while BUSY cause 0 was asserted from cycle %0d",
                            earlier, later, mon_space_low_cycle + 1));
      end
      mon_copy_sample_busy = 1'b0;
    end
  end
end

// Lossless trigger-driven traffic with copies while the buffer runs near BUSY
task automatic test_mon_headroom();
  localparam int MonDest = 3;
  int events;
  int frag_max;
  int max_event;
  int max_length;
  int headroom;
  int reservations[2];
  int bcid;
  int index;
  longint stall;
  longint dropped;
  longint event_base;
  logic [31:0] value;
  logic [31:0] copies;
  logic [31:0] charge_skips;
  if (!$value$plusargs("events=%d", events)) events = 120;
  if (!$value$plusargs("latency=%d", accept_latency)) accept_latency = 64;
  if (!$value$plusargs("stall=%d", stall)) stall = 20_000;

  // Size the share and the headroom as the lossless headroom test does
  frag_max = int'(NumCells) / (NumPorts * 32);
  max_event = frag_max * NumPorts;
  max_length = frag_max * int'(CellWords) / 2;
  headroom = (accept_latency / 16 + 1 + int'(TrigFifoDepth)) * max_event;
  reservations = '{0, int'(NumCells) / 2};
  note($sformatf("trigger-driven, accept latency %0d, headroom %0d cells, MON_DEST %0d, prescale 1",
                 accept_latency, headroom, MonDest));
  cfg_write(RegMode, 32'h0);
  cfg_write(RegHeadroomCells, headroom);
  mon_begin(MonDest, int'(NumCells) / 4);
  mon_idle_classes(1);
  event_base = 1;
  foreach (reservations[r]) begin
    mon_class(0, 1, 0, PolicyModulo, AllPorts, 1, reservations[r], frag_max);

    // Set the release level above the assert level in the second run, so that
    // cause 0 also stays asserted while the class is between the two
    if (r == 1) cfg_write(RegXonCells, 32'(int'(NumCells) / 8 + headroom + 2 * max_event));
    mon_clear_counts();
    note($sformatf("reservation %0d cells: dests other than MON_DEST stalled for %0d cycles",
                   reservations[r], stall));

    // Hold the primaries, and let the copies and the MON_DEST events leave
    for (int d = 0; d < NumDests; d++) begin
      if (d == MonDest) continue;
      stall_from[d] = cycle;
      stall_until[d] = cycle + stall;
    end
    mon_space_low_cycle = cycle;
    mon_space_high_cycles = 0;
    mon_copy_windows = 0;
    mon_space_watch = 1'b1;
    mon_copy_sample_enable = 1'b1;
    for (int e = 0; e < events; e++) begin
      bcid = random_bcid();
      index = add_accept(32'(event_base + e), 0, bcid);
      plan_event(32'(event_base + e), 0, AllPorts, max_length / 8, max_length, bcid, index);
    end
    wait_links_idle();
    mon_copy_sample_enable = 1'b0;
    while (mon_copy_sample_busy) @(posedge clk);
    mon_space_watch = 1'b0;
    wait_drained();

    // Nothing lossless dropped, nothing refused
    dropped = 0;
    for (int p = 0; p < NumPorts; p++) begin
      read_port_stat(p, PortStatDropped, value);
      dropped += value;
    end
    read_class_stat(0, 'h14, value);
    dropped += value;
    read_class_stat(0, 'hC, value);
    dropped += value;
    $display("FIGURE mon_headroom_lossless_dropped_reserved_%0d %0d target==0 %s", reservations[r],
             dropped, dropped == 0 ? "PASS" : "FAIL");
    if (dropped != 0) tb_fail($sformatf("%0d lossless fragments or events dropped", dropped));

    // The run must have reached BUSY with copies made around it
    reg_read(mon_stat_addr(0, MonStatCopies), copies);
    reg_read(mon_stat_addr(0, MonStatSkipsCharge), charge_skips);
    note($sformatf("%0d cycles with cause 0, %0d sample windows inside it, %0d copies, %0d charge skips",
                   mon_space_high_cycles, mon_copy_windows, copies, charge_skips));
    if (mon_copy_windows == 0) tb_fail("BUSY cause 0 was never held through a sample of MON_COPIES");
    if (copies == 0) tb_fail("no copy was made");
    mon_expect(RegFreeCells, NumCells, "FREE_CELLS");
    mon_expect(RegMonCharged, 0, "MON_CHARGED");
    mon_check_pairs();
    mon_check_class(0, mon_primaries_class[0], -1, -1);
    event_base += events;
  end
endtask

// Input duty at full rate with monitoring configured
task automatic mon_throughput(bit copies);
  int warmup;
  int measure;
  int next_id[NumPorts];
  int length;
  int top_id;
  int reserved;
  tb_frag frag;
  real duty;
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 20_000;
  if (!$value$plusargs("measure=%d", measure)) measure = copies ? 50_000 : 200_000;
  if (!FullBuild) note("the input duty target holds for the full build, so the figure is for information");
  note($sformatf("full rate on every port, MON_DEST 2, MON_CELLS %0d, prescale %0d, %0d cycles measured",
                 NumCells / 4, copies ? 8 : 0, measure));
  foreach (next_id[p]) next_id[p] = 1;

  // Copies need shared cells and room above the BUSY levels, so the copy
  // run leaves half of the buffer unreserved and clears the space levels
  reserved = copies ? int'(NumCells / 2) : int'(NumCells);
  mon_sig_enable = copies;
  mon_begin(2, int'(NumCells / 4));
  if (copies) begin
    cfg_write(RegXoffCells, 32'h0);
    cfg_write(RegHeadroomCells, 32'h0);
  end
  mon_idle_classes(1);
  mon_class(0, 1, 0, PolicyModulo, AllPorts, copies ? 8 : 0, reserved, int'(FragMaxCellsReset));

  // Keep every port supplied
  while (duty_cycles < longint'(measure)) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (links[p].frags.size() < 2) begin
        length = rng.range(16, int'(MaxPayloadWords));
        frag = plan_fragment(p, 32'(next_id[p]), 0, next_id[p] % 3000, length);
        next_id[p]++;
      end
    end
    if (!duty_enable && cycle >= warmup) begin
      note("warm-up done, measuring");
      duty_enable = 1'b1;
    end
    @(posedge clk);
  end
  duty_enable = 1'b0;
  duty = real'(duty_ready) / real'(duty_cycles * NumPorts);
  if (copies) $display("FIGURE throughput_monitor_tready_duty %0.4f info", duty);
  else print_rate_figure("throughput_monitor_idle_tready_duty", duty, "target>=0.98", duty >= 0.98);

  // Close every event that some port has started
  top_id = 0;
  foreach (next_id[p]) if (next_id[p] > top_id) top_id = next_id[p];
  for (int p = 0; p < NumPorts; p++) begin
    for (int id = next_id[p]; id < top_id; id++) frag = plan_fragment(p, 32'(id), 0, id % 3000, 0);
  end
  mon_finish();
  mon_check_class(0, copies ? mon_primaries_class[0] / 8 : 0, -1, -1);
  if (!copies && (mon_copies_class[0] != 0 || mon_monitored_class[0] != 0))
    tb_fail("copies or monitored events with every prescale 0");
endtask

// Four outputs released together with every fourth event copied
task automatic test_egress_monitor();
  int events;
  int length;
  int frag_max;
  int cells;
  real rate;
  real total;
  if (!$value$plusargs("events=%d", events)) events = 20;
  length = int'(NumCells) / (32 * int'(NumPorts)) * int'(CellWords);
  frag_max = (length + int'(CellWords) - 1) / int'(CellWords);
  cells = 8 * frag_max * int'(NumPorts);
  note($sformatf("%0d events of %0d fragments of %0d words held behind four outputs, prescale 4",
                 events, NumPorts, length));

  // Reserve every held event in class 0, and clear the space levels, so that
  // every charge fits in the shared pool whatever the timing of the closes
  mon_begin(0, cells);
  cfg_write(RegXoffCells, 32'h0);
  cfg_write(RegHeadroomCells, 32'h0);
  mon_idle_classes(1);
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 4, events * frag_max * int'(NumPorts), frag_max);
  plan_stall_outputs();
  for (int e = 0; e < events; e++) plan_event(32'(100 + e), 0, AllPorts, length, length, 60 + e);
  wait_links_idle();
  wait_cycles(200);
  plan_release_outputs();
  mon_finish();
  total = 0.0;
  for (int d = 0; d < NumDests; d++) begin
    rate = last_beat_dest[d] > first_beat_dest[d] ?
        real'(payload_bytes_dest[d]) / real'(last_beat_dest[d] - first_beat_dest[d] + 1) : 0.0;
    total += rate;
    $display("FIGURE egress_monitor_dest%0d_bytes_per_cycle %0.4f info", d, rate);
  end
  $display("FIGURE egress_monitor_total_bytes_per_cycle %0.4f info", total);

  // The reduced build's queue cannot hold every copy chosen behind the stalled outputs
  mon_check_class(0, events / 4, -1, 0);
endtask
