// Admission, BUSY and trigger-path tests

localparam int unsigned AdmitSettle = 40;
localparam int unsigned AdmitStallLimit = 64;
localparam int unsigned AdmitRecordRejected = 5;
localparam int unsigned AdmitMaxSteps = 40;
localparam logic [ApbAddrW-1:0] AdmitCfgRejects = 12'h594;
localparam logic [ApbAddrW-1:0] AdmitBcidMax = 12'h110;

task automatic admit_expect_class_stat(int cls, int offset, logic [31:0] expected, string name);
  logic [31:0] value;
  read_class_stat(cls, offset, value);
  if (value != expected) begin
    tb_fail($sformatf("%s[%0d] reads %0d, expected %0d", name, cls, value, expected));
  end else begin
    note($sformatf("%s[%0d] = %0d as expected", name, cls, value));
  end
endtask

task automatic admit_idle_classes(int first, int timeout);
  for (int c = first; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, timeout, 1);
endtask

// Cells a class can still reserve, worked from the admission rules: its own
// pool first, then the shared pool, whose use with the event counted must
// stay strictly below alpha times the free shared cells. whole is set when
// alpha times the free shared cells is an integer.
function automatic longint admit_room(longint used, longint own, longint shared, int alpha_log2,
                                      output bit whole);
  longint own_left;
  longint shared_used;
  longint free_shared;
  longint limit;
  longint pool;
  own_left = used < own ? own - used : 0;
  shared_used = used > own ? used - own : 0;
  free_shared = shared - shared_used;
  if (alpha_log2 >= 0) begin
    limit = free_shared << alpha_log2;
    whole = 1'b1;
  end else begin
    limit = (free_shared + (longint'(1) << -alpha_log2) - 1) >>> -alpha_log2;
    whole = (free_shared % (longint'(1) << -alpha_log2)) == 0;
  end
  pool = limit - 1 - shared_used;
  if (pool < 0) pool = 0;
  return own_left + pool;
endfunction

// Find an own pool whose run of maximum events meets the boundary: the class
// can reserve one cell less than an event with alpha x free whole, or
// exactly one event with alpha x free fractional
function automatic bit admit_find_pool(int alpha_log2, bit fraction, longint max_event,
                                       output longint own, output int hit_step);
  longint used;
  longint room;
  bit whole;
  for (own = max_event; own <= longint'(NumCells) - max_event; own++) begin
    used = 0;
    for (int step = 0; step < int'(AdmitMaxSteps); step++) begin
      room = admit_room(used, own, longint'(NumCells) - own, alpha_log2, whole);
      if (!fraction && whole && room == max_event - 1) begin
        hit_step = step;
        return 1'b1;
      end
      if (fraction && !whole && room == max_event) begin
        hit_step = step;
        return 1'b1;
      end
      if (room < max_event) break;
      used += max_event;
    end
  end
  return 1'b0;
endfunction

// BUSY cause 0 against the opens of accepts alone, one at a time
task automatic admit_busy_phase(int alpha_log2, bit fraction, inout bit [31:0] event_id);
  localparam int unsigned Timeout = 2500;
  longint max_event;
  longint own;
  longint used;
  longint room;
  int share;
  int hit_step;
  int headroom;
  int opened;
  int expected_opened;
  int index;
  int mismatches;
  bit whole;
  bit expect_open;
  logic [31:0] causes;
  logic [31:0] value;
  logic [31:0] opened_before;
  logic [31:0] timed_out_before;

  share = int'(NumCells) / (8 * int'(NumPorts));
  if (share > 256) share = 256;
  max_event = longint'(share) * NumPorts;
  if (!admit_find_pool(alpha_log2, fraction, max_event, own, hit_step)) begin
    tb_fail($sformatf("no own pool meets the boundary for ALPHA_LOG2 %0d", alpha_log2));
    return;
  end
  headroom = int'(max_event) / 4;
  note($sformatf(
       "ALPHA_LOG2 %0d, events of %0d cells, own pool %0d, shared pool %0d, boundary at accept %0d%s",
       alpha_log2,
       max_event,
       own,
       longint'(NumCells) - own,
       hit_step + 1,
       fraction ? " (alpha x free fractional)" : ""
       ));

  // Configure one lossless class; XON below the sum leaves the cause without memory
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 0, alpha_log2), AllPorts, Timeout, share,
            int'(own));
  admit_idle_classes(1, Timeout);
  cfg_write(AddrXoffCells, 32'(max_event - headroom));
  cfg_write(RegHeadroomCells, 32'(headroom));
  cfg_write(AddrXonCells, 32'(max_event - 1));
  trig_ignore_busy = 1'b1;
  wait_cycles(AdmitSettle);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid]) tb_fail("configuration reads invalid");

  // Send accepts one at a time until one waits for space
  read_class_stat(0, ClassStatOpened, opened_before);
  read_class_stat(0, ClassStatTimedOut, timed_out_before);
  used = 0;
  opened = 0;
  mismatches = 0;
  for (int step = 0; step < int'(AdmitMaxSteps); step++) begin
    room = admit_room(used, own, longint'(NumCells) - own, alpha_log2, whole);
    expect_open = room >= max_event;
    reg_read(AddrBusyStatus, causes);
    note($sformatf(
         "accept %0d: %0d cells can be reserved (alpha x free %s), BUSY_STATUS 0x%02h",
         step + 1,
         room,
         whole ? "whole" : "fractional",
         causes
         ));
    if (causes[CauseSpace] != !expect_open) begin
      mismatches++;
      tb_fail($sformatf(
              "BUSY cause 0 reads %0b with %0d cells reservable against %0d (XOFF + HEADROOM)",
              causes[CauseSpace],
              room,
              max_event
              ));
    end

    index = add_accept(event_id++, 0, random_bcid());
    wait_active = 1'b1;
    while (!accept_sent.exists(index)) @(posedge clk);
    wait_active = 1'b0;
    wait_cycles(AdmitSettle);
    read_class_stat(0, ClassStatOpened, value);
    value -= opened_before;
    if (int'(value) == opened + 1) begin
      opened++;
      used += max_event;
      if (!expect_open) begin
        tb_fail($sformatf("accept %0d opened with %0d cells reservable", step + 1, room));
      end
    end else if (int'(value) == opened) begin
      if (expect_open) begin
        tb_fail($sformatf(
                "accept %0d waits for space with %0d cells reservable", step + 1, room));
      end
      break;
    end else begin
      tb_fail($sformatf("EVENTS_OPENED reads %0d after %0d opens", value, opened));
      break;
    end
  end
  // Compare the opens with the admission rules
  used = 0;
  expected_opened = 0;
  while (admit_room(used, own, longint'(NumCells) - own, alpha_log2, whole) >= max_event) begin
    used += max_event;
    expected_opened++;
  end
  note($sformatf("%0d events opened before an accept waited", opened));
  if (opened != expected_opened)
    tb_fail($sformatf("%0d events opened, the admission rules give %0d", opened, expected_opened));

  // Check that the waiting accept holds the cause until the first events time out
  wait_cycles(200);
  read_class_stat(0, ClassStatOpened, value);
  if (int'(value - opened_before) != opened)
    tb_fail("the waiting accept opened before any space returned");
  reg_read(AddrBusyStatus, causes);
  if (!causes[CauseSpace])
    tb_fail($sformatf("BUSY_STATUS 0x%02h lacks cause 0 while an accept waits for space", causes));
  $display("FIGURE admission_busy_alpha_%0d%s_mismatches %0d target==0 %s", alpha_log2,
           fraction ? "_fraction" : "", mismatches, mismatches == 0 ? "PASS" : "FAIL");

  // Let every event time out, the waiting one included
  wait_drained();
  admit_expect_class_stat(0, ClassStatOpened, opened_before + opened + 1, "EVENTS_OPENED");
  admit_expect_class_stat(0, ClassStatTimedOut, timed_out_before + opened + 1,
                          "EVENTS_TIMED_OUT");
  trig_ignore_busy = 1'b0;
endtask

// Boundary of cause 0 for one ALPHA_LOG2, and for a negative one also where
// alpha x free is fractional, so that the count rounds as admission does
task automatic test_admission_busy();
  int alpha_log2;
  bit [31:0] event_id;
  if (!$value$plusargs("alpha=%d", alpha_log2)) alpha_log2 = 0;
  event_id = 32'd100;
  admit_busy_phase(alpha_log2, 1'b0, event_id);
  if (alpha_log2 < 0) admit_busy_phase(alpha_log2, 1'b1, event_id);
endtask

// Trigger-driven lossless class with HEADROOM_CELLS of one maximum event
task automatic test_admission_headroom();
  localparam int unsigned Share = 2;
  localparam int unsigned Timeout = 6000;
  localparam int unsigned OrphanWait = 1024;
  localparam int unsigned HeldEvents = 2;
  int events;
  int max_event;
  int last_port;
  int index;
  int bcid;
  longint held_until;
  longint dropped;
  bit [31:0] event_id;
  logic [31:0] value;
  tb_frag frag;

  if (!$value$plusargs("events=%d", events)) events = 24;
  max_event = int'(Share * NumPorts);
  last_port = int'(NumPorts) - 1;
  note($sformatf(
       "%0d events of %0d cells, shared pool %0d cells, headroom one event, trigger paced by busy_o",
       events,
       max_event,
       3 * max_event
       ));

  // Reserve all but four events to a lossy class, so that the shared pool holds three
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, Timeout, Share);
  set_class(1, class_ctrl(0, 0, PolicyModulo, 0), 32'h1 << last_port, Timeout, 1,
            int'(NumCells) - 4 * max_event);
  admit_idle_classes(2, Timeout);
  cfg_write(AddrXoffCells, 32'h0);
  cfg_write(RegHeadroomCells, 32'(max_event));
  cfg_write(AddrXonCells, 32'(max_event));
  cfg_write(AddrBusyMinTime, 32'd16);
  cfg_write(RegOrphanWait, 32'(OrphanWait));
  busy_min_time = 16;
  accept_latency = 0;
  trig_ignore_busy = 1'b0;
  plan_accept_delay_max = 4;
  wait_cycles(AdmitSettle);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid]) tb_fail("configuration reads invalid");

  // Hold the last port of the first events past ORPHAN_WAIT, so that they stay open
  held_until = cycle + OrphanWait + 1500;
  for (int e = 0; e < events; e++) begin
    event_id = 32'(500 + e);
    bcid = random_bcid();
    index = add_accept(event_id, 0, bcid);
    for (int p = 0; p < int'(NumPorts); p++) begin
      frag = plan_fragment(p, event_id, 0, bcid, int'(Share * CellWords), index);
      if (e < int'(HeldEvents) && p == last_port) begin
        frag.accept_index = -1;
        frag.not_before = held_until;
      end
    end
  end
  stall_run_max = 0;
  stall_watch = 1'b1;
  wait_drained();
  stall_watch = 1'b0;

  // Check that nothing was lost and no admitted fragment waited
  for (int e = 0; e < events; e++) expect_sent(32'(500 + e), 1'b0, 16'(AllPorts));
  admit_expect_class_stat(0, ClassStatOrphans, 0, "ORPHAN_FRAGS");
  admit_expect_class_stat(0, ClassStatRejected, 0, "ACCEPTS_REJECTED");
  admit_expect_class_stat(0, ClassStatTimedOut, 0, "EVENTS_TIMED_OUT");
  plan_port_dropped(dropped);
  $display("FIGURE admission_headroom_dropped %0d target==0 %s", dropped,
           dropped == 0 ? "PASS" : "FAIL");
  if (dropped != 0) tb_fail($sformatf("%0d lossless fragments dropped", dropped));
  $display("FIGURE admission_headroom_longest_stall %0d target<=%0d %s", stall_run_max,
           AdmitStallLimit, stall_run_max <= int'(AdmitStallLimit) ? "PASS" : "FAIL");
  if (stall_run_max > int'(AdmitStallLimit))
    tb_fail($sformatf("a port was held %0d cycles inside a fragment", stall_run_max));
  plan_accept_delay_max = 0;
endtask

// One lossy event whose word 0 is transferred a given number of cycles after
// the end of an accepted shadowed write
task automatic admit_load_trial(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                input int delay, input int cls, inout bit [31:0] event_id,
                                inout int refused, input string name);
  longint write_at;
  longint seen;
  logic [31:0] refused_before;
  logic [31:0] refused_after;
  bit err;
  tb_frag frag;

  wait_drained();
  read_class_stat(cls, ClassStatRefused, refused_before);
  stop_error_poller();
  @(posedge clk);
  write_at = cycle + 6;
  for (int p = 0; p < int'(NumPorts); p++) begin
    frag = plan_fragment(p, event_id, cls, 77, 2);
    frag.not_before = write_at + delay;
  end
  apb_write_at(addr, data, write_at, err, seen);
  err_poll_enable = 1'b1;
  if (err) tb_fail($sformatf("%s: write of 0x%08h to 0x%03h rejected while drained", name, data, addr));
  if (seen != write_at) tb_fail($sformatf("%s: write ended at %0d, planned %0d", name, seen, write_at));
  wait_drained();
  if (link_first_cycle(0) != seen + delay) begin
    tb_fail($sformatf("%s: word 0 at %0d, planned %0d cycles after the write at %0d", name,
                      link_first_cycle(0), delay, seen));
  end

  // Check that the event was admitted and sent whole
  read_class_stat(cls, ClassStatRefused, refused_after);
  if (refused_after != refused_before || !emitted.exists(event_id)) begin
    refused++;
    tb_fail($sformatf(
            "%s: class %0d event %0d with word 0 %0d cycles after the write: EVENTS_REFUSED %0d to %0d, %s",
            name,
            cls,
            event_id,
            delay,
            refused_before,
            refused_after,
            emitted.exists(event_id) ? "sent" : "not sent"
            ));
  end else begin
    expect_sent(event_id, 1'b0, 16'(AllPorts));
  end
  event_id++;
endtask

// Lossy events right after configuration loads
task automatic test_admission_lossy_load();
  localparam int unsigned Timeout = 3000;
  localparam logic [31:0] Lossless = 32'h15;
  localparam logic [31:0] Lossy = 32'h04;
  bit [31:0] event_id;
  int refused;
  int trials;
  logic [31:0] ctrl;
  logic [31:0] ports;
  logic [31:0] alpha;
  logic [31:0] xoff;
  logic [31:0] bcid_max;
  int delays[9];

  delays = '{0, 1, 2, 3, 4, 5, 6, 8, 12};

  // Make classes 1 to 3 lossy, then warm up with a lossless event on every port
  set_class(0, Lossless, AllPorts, Timeout);
  for (int c = 1; c < NumClasses; c++) set_class(c, Lossy, AllPorts, Timeout);
  plan_event(32'd10, 0, AllPorts, 2, 2, 5);
  wait_drained();
  expect_sent(32'd10, 1'b0, 16'(AllPorts));
  event_id = 32'd20;
  refused = 0;
  trials = 0;

  // Toggle class 0's LOSSLESS bit
  note("loads of class 0's LOSSLESS bit");
  ctrl = Lossless;
  foreach (delays[i]) begin
    ctrl = ctrl == Lossless ? Lossy : Lossless;
    admit_load_trial(class_reg(0, ClassCtrl), ctrl, delays[i], 1, event_id, refused, "LOSSLESS");
    trials++;
  end

  // Toggle class 2's EXPECTED_PORTS with class 0 lossy
  note("loads of class 2's EXPECTED_PORTS");
  cfg_write(class_reg(0, ClassCtrl), Lossy);
  wait_cycles(AdmitSettle);
  ports = AllPorts;
  foreach (delays[i]) begin
    ports = ports == AllPorts ? 32'h3 : AllPorts;
    admit_load_trial(class_reg(2, ClassExpected), ports, delays[i], 1, event_id, refused,
                     "EXPECTED_PORTS");
    trials++;
  end
  cfg_write(class_reg(2, ClassExpected), AllPorts);
  cfg_write(class_reg(0, ClassCtrl), Lossless);

  // Toggle class 1's ALPHA_LOG2
  note("loads of class 1's ALPHA_LOG2");
  alpha = 0;
  foreach (delays[i]) begin
    alpha = alpha == 0 ? 1 : 0;
    admit_load_trial(class_reg(1, ClassCtrl), Lossy | (alpha << 8), delays[i], 1, event_id,
                     refused, "ALPHA_LOG2");
    trials++;
  end

  // Loads that change no account
  note("loads of XOFF_CELLS and BCID_MAX");
  xoff = NumCells / 8;
  bcid_max = BcidMaxReset;
  for (int i = 2; i <= 4; i++) begin
    xoff = xoff == NumCells / 8 ? NumCells / 16 : NumCells / 8;
    admit_load_trial(AddrXoffCells, xoff, i, 1, event_id, refused, "XOFF_CELLS");
    bcid_max = bcid_max == BcidMaxReset ? BcidMaxReset - 1 : BcidMaxReset;
    admit_load_trial(AdmitBcidMax, bcid_max, i, 1, event_id, refused, "BCID_MAX");
    trials += 2;
  end

  // Send the first lossy event of a run right after reset and a load
  note("first lossy events after reset");
  for (int i = 2; i <= 4; i++) begin
    reset_between_phases(5);
    for (int c = 2; c < NumClasses; c++) set_class(c, Lossy, AllPorts, Timeout);
    set_class(0, Lossless, AllPorts, Timeout);
    admit_load_trial(class_reg(1, ClassCtrl), Lossy, i, 1, event_id, refused, "after reset");
    trials++;
  end

  $display("FIGURE admission_lossy_load_refused %0d of %0d target==0 %s", refused, trials,
           refused == 0 ? "PASS" : "FAIL");
endtask

// Lossy single-port events meeting monitoring charges of another class
task automatic test_admission_lossy_charge();
  localparam int unsigned Timeout = 800;
  localparam int unsigned Spacing = 100;
  localparam int Sweep = 27;
  localparam int Lead = 3;
  localparam int unsigned TimeoutTrials = 2;
  int primaries;
  int lossy_ports[NumClasses];
  int lossy_classes;
  int refused;
  int lossy_events;
  longint start;
  longint stream_end;
  logic [31:0] primary_mask;
  logic [31:0] value;
  bit [31:0] event_id;
  bit [31:0] primary_id;
  bit [31:0] lossy_ids[$];
  int lossy_cls[$];
  bit [31:0] copied_ids[$];
  longint nearest;
  longint distance;
  tb_frag frag;

  primaries = int'(NumPorts) / 2;
  primary_mask = 32'((64'h1 << primaries) - 1);
  lossy_classes = 0;
  for (int c = 1; c < NumClasses; c++) begin
    lossy_ports[c] = primaries + c - 1 < int'(NumPorts) ? primaries + c - 1 : -1;
    if (lossy_ports[c] >= 0) lossy_classes++;
  end
  note($sformatf("copied class 0 on ports %04h, %0d lossy classes of one port each",
                 primary_mask, lossy_classes));

  // Copy every class 0 event to destination 0, with no BUSY levels
  cfg_write(RegMonDest, 32'h0);
  cfg_write(RegMonCells, NumCells / 2);
  cfg_write(AddrXoffCells, 32'h0);
  cfg_write(AddrXonCells, 32'h0);
  cfg_write(RegHeadroomCells, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), primary_mask, Timeout, 1);
  cfg_write(class_reg(0, ClassMonPrescale), 32'h1);
  for (int c = 1; c < NumClasses; c++) begin
    set_class(c, class_ctrl(0, 0, PolicyModulo, 0), lossy_ports[c] >= 0 ? 32'h1 << lossy_ports[c] : 32'h0,
              Timeout, 1);
  end

  // Start the run with a class 0 event
  event_id = 32'd1000;
  plan_event(event_id, 0, primary_mask, 0, 0, 3);
  event_id++;
  wait_drained();

  // Sweep the lossy headers around the trailers of copied events
  note($sformatf("%0d trials of lossy events around the last trailer of a copied event", Sweep));
  refused = 0;
  start = cycle + 20;
  for (int t = 0; t < Sweep; t++) begin
    primary_id = event_id++;
    copied_ids.push_back(primary_id);
    for (int p = 0; p < primaries; p++) begin
      frag = plan_fragment(p, primary_id, 0, 3, 0);
      frag.not_before = start + t * Spacing;
    end
    for (int c = 1; c < NumClasses; c++) begin
      if (lossy_ports[c] < 0) continue;
      frag = plan_fragment(lossy_ports[c], event_id, c, 3, 0);
      frag.not_before = start + t * Spacing + (t + 9 * (c - 1)) % Sweep - Lead;
      lossy_ids.push_back(event_id++);
      lossy_cls.push_back(c);
    end
  end

  // Stream lossy events around the timeout of copied partial events
  note($sformatf("%0d copied events time out amid streams of lossy events", TimeoutTrials));
  start = start + Sweep * Spacing + 200;
  for (int t = 0; t < int'(TimeoutTrials); t++) begin
    primary_id = event_id++;
    copied_ids.push_back(primary_id);
    for (int p = 0; p + 1 < primaries; p++) begin
      frag = plan_fragment(p, primary_id, 0, 3, 0);
      frag.not_before = start;
    end
    stream_end = start + Timeout + TimeoutSlack + 60;
    for (longint at = start + Timeout - 20; at < stream_end; at += 6) begin
      for (int c = 1; c < NumClasses; c++) begin
        if (lossy_ports[c] < 0) continue;
        frag = plan_fragment(lossy_ports[c], event_id, c, 3, 0);
        frag.not_before = at + c;
        lossy_ids.push_back(event_id++);
        lossy_cls.push_back(c);
      end
    end
    start = stream_end + 400;
  end
  wait_drained();

  // Check that every lossy event was admitted and at least one copy was made
  lossy_events = lossy_ids.size();
  foreach (lossy_ids[i]) begin
    if (emitted.exists(lossy_ids[i])) begin
      expect_sent(lossy_ids[i], 1'b0, 16'h1 << lossy_ports[lossy_cls[i]]);
      continue;
    end
    refused++;
    if (refused > 8) continue;

    // Name the closest copied event by its last trailer or its timeout record
    nearest = 1 << 40;
    foreach (copied_ids[k]) begin
      if (last_tlast.exists(copied_ids[k])) begin
        distance = last_tlast[lossy_ids[i]] - last_tlast[copied_ids[k]];
        if (distance < 0 ? -distance < (nearest < 0 ? -nearest : nearest) :
            distance < (nearest < 0 ? -nearest : nearest))
          nearest = distance;
      end
    end
    tb_fail($sformatf(
            "lossy class %0d event %0d, trailer at %0d, %0d cycles from the last trailer of a copied event, was not sent",
            lossy_cls[i],
            lossy_ids[i],
            last_tlast[lossy_ids[i]],
            nearest
            ));
  end
  foreach (record_log[k]) begin
    if (record_log[k].kind == ErrTimeoutForwarded)
      note($sformatf("copied event %0d timed out, record queued at %0d", record_log[k].event_id,
                     record_log[k].queued));
  end
  for (int c = 1; c < NumClasses; c++) admit_expect_class_stat(c, ClassStatRefused, 0, "EVENTS_REFUSED");
  reg_read(RegMonStatBase, value);
  note($sformatf("MON_COPIES[0] = %0d", value));
  if (value == 0) tb_fail("no copy was made, so no charge met a lossy open");
  $display("FIGURE admission_lossy_charge_refused %0d of %0d target==0 %s", refused, lossy_events,
           refused == 0 ? "PASS" : "FAIL");
  if (refused > 8) tb_fail($sformatf("%0d lossy events refused in all", refused));
endtask

// One trigger accept a given number of cycles before the end of a write that
// must be rejected unless the two meet in one cycle
task automatic admit_accept_trial(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                  input int lead, input logic [15:0] senders,
                                  input logic [15:0] expected, inout bit [31:0] event_id,
                                  inout int faults, input string name, output bit accepted);
  localparam int unsigned FragmentLag = 30;
  longint write_at;
  longint seen;
  logic [31:0] rejects_before;
  logic [31:0] value;
  int index;
  int bcid;
  bit err;
  tb_frag frag;

  wait_drained();
  reg_read(AdmitCfgRejects, rejects_before);
  stop_error_poller();
  @(posedge clk);
  write_at = cycle + 12;
  bcid = random_bcid();
  index = add_accept(event_id, 0, bcid, 0, 1'b0, write_at - lead);
  for (int p = 0; p < 2; p++) begin
    if (!senders[p]) continue;
    frag = plan_fragment(p, event_id, 0, bcid, 2, index);
    frag.accept_delay = FragmentLag;
  end
  apb_write_at(addr, data, write_at, err, seen);
  err_poll_enable = 1'b1;
  accepted = !err;
  wait_drained();
  if (!accept_sent.exists(index) || accept_sent[index] != write_at - lead) begin
    tb_fail($sformatf("%s: accept not transferred %0d cycles before the write at %0d", name, lead,
                      seen));
  end

  // Check the write against the accept in flight
  reg_read(AdmitCfgRejects, value);
  if (lead == 0 && err) begin
    faults++;
    tb_fail($sformatf("%s: write in the cycle of an accept rejected", name));
  end else if (lead > 0 && !err) begin
    faults++;
    tb_fail($sformatf("%s: write accepted %0d cycles after an accept", name, lead));
  end
  if (value != rejects_before + (err ? 1 : 0))
    tb_fail($sformatf("%s: CFG_REJECTS went from %0d to %0d", name, rejects_before, value));

  // Check that the event was built with the configuration before the write
  if (!emitted.exists(event_id) || emitted_partial[event_id] ||
      emitted_received[event_id] != expected) begin
    faults++;
    tb_fail($sformatf(
            "%s: event %0d with its accept %0d cycles before the write: %s, ports %04h, expected complete with %04h",
            name,
            event_id,
            lead,
            !emitted.exists(event_id) ? "not sent" : (emitted_partial[event_id] ? "partial" : "complete"),
            emitted.exists(event_id) ? emitted_received[event_id] : 16'h0,
            expected
            ));
  end else begin
    note($sformatf("%s: event %0d, accept %0d cycles before the write, write %s, ports %04h", name,
                   event_id, lead, err ? "rejected" : "accepted", expected));
  end
  event_id++;
endtask

// Trigger accepts meeting shadowed writes of class 0's expected ports
task automatic test_admission_cfg_accept();
  localparam int unsigned Timeout = 3000;
  bit [31:0] event_id;
  int leads[8];
  int faults;
  bit accepted;
  logic [15:0] active;
  logic [15:0] other;
  logic [15:0] senders;

  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h1, Timeout);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, Timeout);
  trig_ignore_busy = 1'b1;
  leads = '{0, 1, 2, 3, 4, 5, 6, 0};
  active = 16'h1;
  event_id = 32'd40;
  faults = 0;

  // Offer the new mask with the accept from 0 to 6 cycles before the write ends
  foreach (leads[i]) begin
    other = active == 16'h1 ? 16'h2 : 16'h1;

    // Send on both ports, and in the last trial on the active port alone
    senders = i == $size(leads) - 1 ? active : 16'h3;
    admit_accept_trial(class_reg(0, ClassExpected), 32'(other), leads[i], senders, active,
                       event_id, faults, $sformatf("EXPECTED_PORTS lead %0d", leads[i]),
                       accepted);
    if (accepted) active = other;
  end
  $display("FIGURE admission_cfg_accept_faults %0d target==0 %s", faults,
           faults == 0 ? "PASS" : "FAIL");
  trig_ignore_busy = 1'b0;
endtask

// Trigger accepts meeting run starts
task automatic test_admission_run_accept();
  localparam int unsigned Timeout = 3000;
  bit [31:0] event_id;
  int faults;
  bit accepted;

  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, Timeout);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, Timeout);
  trig_ignore_busy = 1'b1;
  event_id = 32'd300;
  faults = 0;

  // Start a run with the accept from 0 to 6 cycles before the write ends
  for (int lead = 0; lead <= 6; lead++) begin
    admit_accept_trial(RegCtrl, 32'h1 << CtrlRunStart, lead, 16'h3, 16'h3, event_id, faults,
                       $sformatf("RUN_START lead %0d", lead), accepted);
  end
  $display("FIGURE admission_run_accept_faults %0d target==0 %s", faults,
           faults == 0 ? "PASS" : "FAIL");
  trig_ignore_busy = 1'b0;
endtask

// A lossy class refuses an accept for space, then an older accept arrives
task automatic test_admission_refused_id();
  localparam int unsigned Timeout = 3000;
  localparam int unsigned Gap = 40;
  int index;
  int share;
  int found;
  int popped;
  logic [31:0] value;

  share = int'(FragMaxCellsReset);
  note($sformatf("lossy class 3 of %0d cells per event under alpha 1/16", share * NumPorts));
  cfg_write(RegMode, 32'h0);
  for (int c = 0; c < NumClasses - 1; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, Timeout);
  set_class(3, class_ctrl(0, 0, PolicyModulo, 0, -4), AllPorts, Timeout, share);
  trig_ignore_busy = 1'b1;
  wait_cycles(AdmitSettle);

  // Refuse the newer accept for space, and send the older one 40 cycles after it
  index = add_accept(32'd200, 3, 11);
  wait_active = 1'b1;
  while (!accept_sent.exists(index)) @(posedge clk);
  index = add_accept(32'd150, 3, 12, 0, 1'b0, accept_sent[index] + Gap);
  wait_cycles(AdmitSettle / 2);
  admit_expect_class_stat(3, ClassStatRefused, 1, "EVENTS_REFUSED");
  admit_expect_class_stat(3, ClassStatOpened, 0, "EVENTS_OPENED");

  // Check that the older accept was rejected
  while (!accept_sent.exists(index)) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(AdmitSettle);
  admit_expect_class_stat(3, ClassStatRejected, 1, "ACCEPTS_REJECTED");
  admit_expect_class_stat(3, ClassStatRefused, 1, "EVENTS_REFUSED");

  // Send a newer accept, which is refused for space again
  index = add_accept(32'd201, 3, 13, 0, 1'b0, accept_sent[index] + Gap);
  wait_drained();
  admit_expect_class_stat(3, ClassStatRefused, 2, "EVENTS_REFUSED");
  admit_expect_class_stat(3, ClassStatRejected, 1, "ACCEPTS_REJECTED");

  // Find the rejection record of the older accept
  err_poll_enable = 1'b0;
  apb_lock();
  apb_locked = 1'b0;
  do drain_records(popped); while (popped > 0);
  err_poll_enable = 1'b1;
  found = 0;
  foreach (record_log[i]) begin
    if (record_log[i].kind == int'(AdmitRecordRejected) && record_log[i].event_id == 32'd150 &&
        record_log[i].cls == 3)
      found++;
  end
  if (found != 1) tb_fail($sformatf("%0d rejection records of accept 150, expected 1", found));
  trig_ignore_busy = 1'b0;
endtask
