// Top-level tests

localparam logic [31:0] AllPorts = 32'((64'h1 << NumPorts) - 1);

// Print a rate figure, which fails the test only at the full build
function automatic void print_rate_figure(string name, real value, string target, bit pass,
                                          bit whole = 1'b0);
  if (FullBuild) begin
    print_figure(name, value, target, pass, whole);
  end else if (whole) begin
    $display("FIGURE %s %0d info (%s holds for the full build only)", name, longint'(value),
             target);
  end else begin
    $display("FIGURE %s %0.4f info (%s holds for the full build only)", name, value, target);
  end
endfunction

// Compare the stimulus CRCs with the model helpers
task automatic check_crc_helpers();
  bit [31:0] crc;
  bit [31:0] words[3];
  int count;
  int model_crc;
  int model_check;
  for (int t = 0; t < 8; t++) begin
    count = rng.range(1, 40);
    crc   = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      frag_buffer[i] = rng.next();
      crc = crc32_word(crc, frag_buffer[i]);
    end
    model_crc = evb_model_crc32(frag_buffer, count);
    if (model_crc != ~crc) begin
      tb_fail($sformatf(
              "CRC-32 of %0d words: testbench 0x%08h, model 0x%08h", count, ~crc, model_crc));
    end
    foreach (words[k]) words[k] = rng.next();
    model_check = evb_model_header_check(words[0], words[1], words[2]);
    if (model_check[7:0] != header_check(words[0], words[1], words[2])) begin
      tb_fail($sformatf(
              "header check: testbench 0x%02h, model 0x%02h",
              header_check(
                  words[0], words[1], words[2]
              ),
              model_check[7:0]
              ));
    end
  end
endtask

function automatic int random_bcid();
  return rng.range(0, int'(BcidMaxReset));
endfunction

// Fragment transfer cycle of word 0 on one port, for same-cycle checks
function automatic longint link_first_cycle(int port);
  return links[port].first_cycle;
endfunction

task automatic read_port_stat(int port, int offset, output logic [31:0] value);
  reg_read(RegPortStatBase + ApbAddrW'(PortStatStride * port + offset), value);
endtask

task automatic read_class_stat(int cls, int offset, output logic [31:0] value);
  reg_read(RegClassStatBase + ApbAddrW'(ClassStatStride * cls + offset), value);
endtask

task automatic expect_event_count(int dest, longint expected);
  if (events_out_dest[dest] != expected) begin
    tb_fail($sformatf(
            "destination %0d sent %0d events, expected %0d", dest, events_out_dest[dest], expected
            ));
  end
endtask

// One port, one event
task automatic test_smoke();
  logic [31:0] value;
  note("one event from port 0 through destination 0");
  reg_read(RegId, value);
  if (value != BlockId) tb_fail($sformatf("ID reads 0x%08h", value));
  reg_read(RegStatus, value);
  if (!value[StatusDrained]) tb_fail($sformatf("STATUS reads 0x%08h after reset", value));
  cfg_write(RegPortEnable, 32'h1);
  cfg_write(RegDestEnable, 32'h1);
  reg_read(RegPortEnable, value);
  if (value != 32'h1) tb_fail($sformatf("PORT_ENABLE reads 0x%08h", value));
  wait_cycles(4);
  plan_event(32'd1, 0, 1, 20, 20, 100);
  wait_drained();
  expect_event_count(0, 1);
endtask

// Every port, events spread over four destinations
task automatic test_ports16();
  int events;
  if (!$value$plusargs("events=%d", events)) events = 64;
  note($sformatf("%0d events on all ports, modulo over four destinations", events));
  plan_gap_max = 8;
  plan_bubble  = 10;
  for (int e = 0; e < events; e++) begin
    plan_event(32'(100 + e), 0, AllPorts, 0, 96, random_bcid());
  end
  wait_drained();
  for (int d = 0; d < NumDests; d++) expect_event_count(d, events / NumDests);
endtask

// Four classes with their own port masks
task automatic test_classes4();
  logic [31:0] masks[NumClasses];
  int events;
  int cls;
  if (!$value$plusargs("events=%d", events)) events = 80;
  masks = '{AllPorts & 32'h00FF, AllPorts & 32'hFF00, AllPorts & 32'h0F0F, AllPorts};
  if (NumPorts < 16) masks = '{32'h3, 32'hC, 32'h5, AllPorts};
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), masks[0], 60_000);
  set_class(1, class_ctrl(1, 1, PolicyModulo, 1), masks[1], 60_000);
  set_class(2, class_ctrl(0, 0, PolicyModulo, 0), masks[2], 60_000);
  set_class(3, class_ctrl(1, 0, PolicyLeastLoaded, 1), masks[3], 60_000);
  note($sformatf(
       "%0d events over four classes with masks %04h %04h %04h %04h",
       events,
       masks[0],
       masks[1],
       masks[2],
       masks[3]
       ));
  plan_gap_max = 16;
  plan_bubble  = 5;
  for (int e = 0; e < events; e++) begin
    cls = rng.range(0, NumClasses - 1);
    plan_event(32'(1000 + e), cls, masks[cls][NumPorts-1:0], 0, 48, random_bcid());
  end
endtask

// Destination policies in trigger-driven mode
task automatic test_policies();
  int events;
  int cls;
  int bcid;
  int index;
  if (!$value$plusargs("events=%d", events)) events = 80;
  note("hint, modulo and least-loaded policies, trigger-driven");
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyHint, 1), AllPorts, 60_000);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 60_000);
  set_class(2, class_ctrl(1, 0, PolicyLeastLoaded, 1), AllPorts, 60_000);
  set_class(3, class_ctrl(0, 0, PolicyHint, 1), AllPorts, 60_000);
  ready_percent[2] = 30;
  plan_accept_delay_max = 40;
  plan_gap_max = 4;
  for (int e = 0; e < events; e++) begin
    cls   = e % NumClasses;
    bcid  = random_bcid();
    index = add_accept(32'(1 + e), cls, bcid, rng.range(0, NumDests - 1), rng.chance(70));
    plan_event(32'(1 + e), cls, AllPorts, 0, 40, bcid, index);
  end
endtask

// ID order across the 32-bit wrap
task automatic test_id_order();
  bit [31:0] event_id;
  tb_frag frag;
  note("ID-ordered class from 0xFFFFFFF0 to 0x10 with skewed ports");
  set_class(0, class_ctrl(1, 1, PolicyModulo, 1), AllPorts, 60_000);
  cfg_write(RegDestEnable, 32'h3);
  set_id_window(IdWindowLargest);

  // Step the watermark towards the wrap so that the first ID is newer. Each
  // step lies within the widest ID window, and each event drains before the
  // next, so that the events in flight never span more than 2^30 IDs.
  for (event_id = 32'h4000_0000; event_id != 32'h0000_0000; event_id += IdWindowLargest) begin
    plan_event(event_id, 0, AllPorts, 0, 4, random_bcid());
    wait_drained();
  end
  note("watermark stepped, sending across the wrap");

  event_id = 32'hFFFF_FFF0;
  plan_bubble = 10;
  while (event_id != 32'h11) begin
    for (int p = 0; p < NumPorts; p++) begin
      frag = plan_fragment(p, event_id, 0, 7, rng.range(0, 64));
      frag.gap = rng.chance(20) ? rng.range(50, 400) : 0;
    end
    event_id++;
  end
endtask

// Accepts, orphans and rejected accepts
task automatic test_trigger_mode();
  int events;
  int bcid;
  int index;
  int last_index;
  int cls;
  tb_frag frag;
  if (!$value$plusargs("events=%d", events)) events = 60;
  note("trigger-driven events, orphans and rejected accepts");
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 60_000);
  set_class(1, class_ctrl(0, 0, PolicyModulo, 0), AllPorts, 60_000);
  plan_accept_delay_max = 30;
  last_index = -1;
  for (int e = 1; e <= events; e++) begin
    cls  = e % 2;
    bcid = random_bcid();
    if (e % 7 == 3) begin
      // Skip the accept, after a newer accept the fragments are orphans
      index = add_accept(32'(2 * e + 1), cls, bcid);
      plan_event(32'(2 * e + 1), cls, AllPorts, 0, 24, bcid, index);
      frag = plan_fragment(rng.range(0, NumPorts - 1), 32'(2 * e), 1 - cls, bcid, 8, index);
      frag.accept_delay = 200;
    end else if (e % 11 == 5) begin
      // Repeat an accepted ID and send an older one
      index = add_accept(32'(2 * e), cls, bcid);
      plan_event(32'(2 * e), cls, AllPorts, 0, 24, bcid, index);
      void'(add_accept(32'(2 * e), cls, bcid));
      void'(add_accept(32'(2 * e - 6), cls, bcid));
    end else begin
      index = add_accept(32'(2 * e), cls, bcid);
      plan_event(32'(2 * e), cls, AllPorts, 0, 24, bcid, index);
    end
    last_index = index;
  end

  // A newest header with no accept waits for ORPHAN_WAIT
  frag = plan_fragment(0, 32'(2 * events + 100), 0, 5, 4, last_index);
  frag.accept_delay = 500;
endtask

// Link faults of every kind
task automatic test_errors();
  int events;
  int bcid;
  int cls;
  int length;
  fault_e fault;
  fault_e kinds[$];
  tb_frag frag;
  bit [31:0] event_id;
  if (!$value$plusargs("events=%d", events)) events = 80;
  note("CRC, length, BCID, framing, header, truncation, duplicate and late fragments");
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 3000);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 3000, 2);
  kinds = '{
      FaultPayloadBit,
      FaultCrc,
      FaultHeaderBit,
      FaultMarker,
      FaultReserved,
      FaultLengthRange,
      FaultTlastHeader,
      FaultTlastEarly,
      FaultTlastLate,
      FaultBcidRange,
      FaultBcidMismatch
  };
  plan_gap_max = 20;
  for (int e = 0; e < events; e++) begin
    event_id = 32'(500 + e);
    cls = (e % 4 == 3) ? 1 : 0;
    bcid = random_bcid();
    for (int p = 0; p < NumPorts; p++) begin
      fault  = rng.chance(8) ? kinds[rng.range(0, kinds.size()-1)] : FaultNone;
      length = rng.range(0, cls == 1 ? 64 : 48);
      if (rng.chance(2)) continue;
      if (fault == FaultBcidRange) begin
        frag = plan_fragment(p, event_id, cls, rng.range(int'(BcidMaxReset) + 1, 4095), length);
      end else if (fault == FaultBcidMismatch) begin
        frag = plan_fragment(p, event_id, cls, (bcid + 1) % int'(BcidMaxReset), length);
      end else begin
        frag = plan_fragment(p, event_id, cls, bcid, length, -1, fault);
      end
      if (rng.chance(2)) begin
        frag = frag.copy();
        frag.gap = 0;
        links[p].frags.push_back(frag);
      end
    end

    // Resend an old event after it has closed
    if (e % 10 == 9) begin
      frag = plan_fragment(rng.range(0, NumPorts - 1), event_id - 6, 0, bcid, 4);
      frag.gap = 4000;
    end
  end
endtask

// Timeout windows
task automatic test_timeout(bit forward);
  int events;
  int bcid;
  logic [NumPorts-1:0] ports;
  logic [NumPorts-1:0] enabled;
  tb_frag frag;
  bit pass;
  int popped;
  if (!$value$plusargs("events=%d", events)) events = 40;
  note($sformatf("shortest timeout, %s", forward ? "forward partial" : "discard"));
  enabled = NumPorts'(32'hF);
  cfg_write(RegPortEnable, enabled);
  set_class(0, class_ctrl(1, 0, PolicyModulo, forward), AllPorts, ShortestTimeout);
  err_poll_gap = 4;
  timeout_check_enable = 1'b1;
  start_run_agreed(32'd9, 0, enabled);
  for (int e = 0; e < events; e++) begin
    bcid  = random_bcid();
    ports = enabled;
    if (rng.chance(60)) begin
      ports[rng.range(0, 3)] = 1'b0;
      if (rng.chance(50)) ports[rng.range(0, 3)] = 1'b0;
    end
    for (int p = 0; p < 4; p++) begin
      if (!ports[p]) continue;
      frag = plan_fragment(p, 32'(10 + e), 0, bcid, rng.range(0, 16));
      frag.not_before = cycle + 100 + longint'(e) * 250 + rng.range(0, 40);
    end
  end
  wait_drained();
  err_poll_enable = 1'b0;
  apb_lock();
  apb_locked = 1'b0;
  do drain_records(popped); while (popped > 0);
  err_poll_enable = 1'b1;

  // The model's deadline counts from the header, so the open allowance is added
  pass = timeout_checked > 0 && timeout_late_max <= TimeoutSlack + OpenSlack && timeout_late_min >= 0;
  $display("FIGURE timeout_lateness_max %0d target<=%0d %s (%0d timeouts, earliest %0d)",
           timeout_late_max, TimeoutSlack + OpenSlack, pass ? "PASS" : "FAIL", timeout_checked,
           timeout_late_min);
  if (timeout_checked == 0) tb_fail("no timeout record was checked");
endtask

// Last fragment against the timeout
task automatic test_race();
  tb_frag frag;
  longint start;
  int offsets;
  int completed;
  int timed_out;
  bit [31:0] event_id;
  note("last fragment around the deadline, forward partial");
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, ShortestTimeout);
  start_run_agreed(32'd299, 0, NumPorts'(32'h3));
  offsets = 34;
  start   = cycle + 100;
  for (int k = 0; k < offsets; k++) begin
    event_id = 32'(300 + k);
    frag = plan_fragment(0, event_id, 0, 9, 0);
    frag.not_before = start + 1500 * k;
    frag = plan_fragment(1, event_id, 0, 9, 0);
    // The close may come up to 300 cycles after the deadline, so the last
    // trailer sweeps from just before the deadline to past that window.
    frag.not_before = start + 1500 * k + 2 + ShortestTimeout + 10 * k - 16 - 3;
  end
  wait_drained();
  completed = 0;
  timed_out = 0;
  for (int k = 0; k < offsets; k++) begin
    event_id = 32'(300 + k);
    if (!emitted.exists(event_id) || emitted[event_id] != 1) begin
      tb_fail($sformatf(
              "event 0x%08h emitted %0d times, expected exactly once",
              event_id,
              emitted.exists(
                  event_id
              ) ? emitted[event_id] : 0
              ));
    end else if (emitted_partial[event_id]) begin
      timed_out++;
    end else begin
      completed++;
    end
  end
  $display("FIGURE race_completed %0d info", completed);
  $display("FIGURE race_timed_out %0d info", timed_out);
endtask

// Fragment after its event timed out
task automatic test_late_after_timeout();
  tb_frag frag;
  longint start;
  bit [31:0] event_id;
  note("fragments after their event timed out");
  set_class(0, class_ctrl(1, 0, PolicyModulo, 0), 32'h3, ShortestTimeout);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, ShortestTimeout);
  start_run_agreed(32'd699, 0, NumPorts'(32'h3));
  start = cycle + 100;
  for (int k = 0; k < 12; k++) begin
    event_id = 32'(700 + k);
    frag = plan_fragment(0, event_id, k % 2, 11, rng.range(0, 20));
    frag.not_before = start + 2000 * k;
    frag = plan_fragment(1, event_id, k % 2, 11, rng.range(0, 20));
    frag.not_before = start + 2000 * k + ShortestTimeout + TimeoutSlack + OpenSlack +
        rng.range(20, 600);
  end
  wait_drained();
  for (int k = 0; k < 12; k++) begin
    event_id = 32'(700 + k);
    if (k % 2 == 0 && emitted.exists(event_id)) begin
      tb_fail($sformatf("discarded event 0x%08h was sent", event_id));
    end
    if (k % 2 == 1 && !(emitted.exists(event_id) && emitted_partial[event_id])) begin
      tb_fail($sformatf("event 0x%08h was not sent partial", event_id));
    end
  end
endtask

// One port sending the same event twice
task automatic test_dup_same_port();
  tb_frag frag;
  logic [31:0] duplicates;
  note("same event twice on one port, back to back and while open");
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h7, 60_000);

  // Back to back on port 0
  frag = plan_fragment(0, 32'd10, 0, 3, 12);
  frag = plan_fragment(0, 32'd10, 0, 3, 12);
  frag = plan_fragment(1, 32'd10, 0, 3, 12);
  frag = plan_fragment(2, 32'd10, 0, 3, 12);

  // Port 1 repeats event 11 while port 2 holds it open
  frag = plan_fragment(0, 32'd11, 0, 4, 5);
  frag = plan_fragment(0, 32'd12, 0, 5, 5);
  frag = plan_fragment(1, 32'd11, 0, 4, 5);
  frag = plan_fragment(1, 32'd12, 0, 5, 5);
  frag = plan_fragment(1, 32'd11, 0, 4, 5);
  frag = plan_fragment(2, 32'd11, 0, 4, 5);
  frag.not_before = cycle + 3000;
  frag = plan_fragment(2, 32'd12, 0, 5, 5);
  wait_drained();
  read_class_stat(0, 'h18, duplicates);
  note($sformatf("DUPLICATE_FRAGS of class 0 reads %0d", duplicates));
  if (duplicates != 2) tb_fail($sformatf("DUPLICATE_FRAGS reads %0d, expected 2", duplicates));
  for (int id = 10; id <= 12; id++) begin
    if (!emitted.exists(32'(id)) || emitted_partial[32'(id)]) begin
      tb_fail($sformatf("event %0d not sent complete", id));
    end
  end
endtask

// One destination stalled while the others run
task automatic test_backpressure();
  int events;
  longint stall;
  longint expected[NumDests];
  if (!$value$plusargs("events=%d", events)) events = 120;
  if (!$value$plusargs("stall=%d", stall)) stall = 40_000;
  note($sformatf("destination 0 stalled for %0d cycles", stall));
  stall_from[0]  = cycle;
  stall_until[0] = cycle + stall;
  for (int d = 1; d < NumDests; d++) ready_percent[d] = 70;
  plan_gap_max = 4;
  foreach (expected[d]) expected[d] = 0;
  for (int e = 0; e < events; e++) begin
    plan_event(32'(2000 + e), 0, AllPorts, 0, 64, random_bcid());
    expected[(2000+e)%NumDests]++;
  end
  wait_active = 1'b1;
  while (cycle < stall_until[0] - 100) @(posedge clk);
  wait_active = 1'b0;
  note($sformatf(
       "before release: %0d %0d %0d %0d events",
       events_out_dest[0],
       events_out_dest[1],
       events_out_dest[2],
       events_out_dest[3]
       ));
  expect_event_count(0, 0);
  for (int d = 1; d < NumDests; d++) expect_event_count(d, expected[d]);
  wait_drained();
  for (int d = 0; d < NumDests; d++) expect_event_count(d, expected[d]);
endtask

// Reset in mid-traffic, then a transfer on every port in the first cycle
task automatic test_reset_mid_traffic();
  int events;
  int index;
  logic [31:0] value;
  if (!$value$plusargs("events=%d", events)) events = 60;
  note("reset in mid-traffic");
  plan_gap_max = 4;
  plan_bubble  = 5;
  for (int e = 0; e < events; e++) plan_event(32'(3000 + e), 0, AllPorts, 0, 96, random_bcid());
  void'(add_accept(32'd1, 0, 1));
  wait_active = 1'b1;
  while (frags_in < longint'(NumPorts) * 10) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(rng.range(0, 30));

  // Stop the register traffic, then reset
  err_poll_enable = 1'b0;
  apb_lock();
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
  repeat (4) @(posedge clk);

  // Offer a fragment on every port and an accept for the first cycle
  plan_gap_max = 0;
  plan_bubble  = 0;
  plan_event(32'd7000, 0, AllPorts, 2, 6, 17);
  index = add_accept(32'd7000, 0, 17);
  trig_gap = 0;
  trig_ignore_busy = 1'b1;
  check_first_cycle = 1'b1;
  apb_locked = 1'b0;
  fork
    reg_read(RegId, first_access_value);
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  note("reset released");
  wait fork;
  if (first_access_value != BlockId)
    tb_fail($sformatf("ID reads 0x%08h in the first access after reset", first_access_value));
  if (!first_cycle_ok) tb_fail("a transfer offered in the first cycle after reset was not taken");
  check_first_cycle = 1'b0;
  trig_gap = 16;
  trig_ignore_busy = 1'b0;
  err_poll_enable = 1'b1;

  // Traffic after the reset
  plan_gap_max = 4;
  plan_bubble = 5;
  for (int e = 0; e < events / 2; e++) plan_event(32'(7001 + e), 0, AllPorts, 0, 64, random_bcid());
endtask

// Shadowed writes against the drained state
task automatic test_cfg_drained();
  logic [31:0] value;
  logic [31:0] accepted_before;
  logic [31:0] dropped_before;
  bit err;
  longint start;
  longint write_cycle;
  tb_frag frag;

  note("shadowed write while drained");
  cfg_write(RegOrphanWait, 32'd2000);
  reg_read(RegOrphanWait, value);
  if (value != 32'd2000) tb_fail($sformatf("ORPHAN_WAIT reads %0d after a drained write", value));
  reg_write(RegOrphanWait, 32'h1234_56AB, err, 4'b0001);
  if (err) tb_fail("ORPHAN_WAIT byte write while drained was rejected");
  reg_check(RegOrphanWait, "ORPHAN_WAIT after a byte write");
  reg_read(RegOrphanWait, value);
  if (value != 32'h0000_07AB)
    tb_fail($sformatf("ORPHAN_WAIT reads 0x%08h after a byte write", value));
  cfg_write(class_reg(0, ClassTimeout), 32'd5000);

  // Hold an event open, then write under traffic
  note("shadowed write and run start under traffic");
  plan_event(32'd20, 0, AllPorts & ~(32'h1 << (NumPorts - 1)), 4, 8, 21);
  wait_active = 1'b1;
  while (frags_in < longint'(NumPorts - 1)) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(20);
  reg_write(RegPortEnable, AllPorts & ~32'h1, err);
  if (!err) tb_fail("PORT_ENABLE write under traffic was not rejected");
  reg_read(RegPortEnable, value);
  if (value != AllPorts)
    tb_fail($sformatf("PORT_ENABLE reads 0x%08h after a rejected write", value));
  reg_write(RegCtrl, 32'h1 << CtrlRunStart, err);
  if (!err) tb_fail("RUN_START under traffic was not rejected");
  reg_read(RegIrqStatus, value);
  if (!value[IrqCfgReject]) tb_fail("IRQ_STATUS.CFG_REJECT not set after a rejected write");
  reg_read(RegGlobalStatBase + 12'h014, value);
  if (value != 2) tb_fail($sformatf("CFG_REJECTS reads %0d, expected 2", value));
  cfg_write(RegIrqStatus, 32'h1 << IrqCfgReject);
  wait_drained();

  // Accepted write in the same cycle as word 0 on every port
  note("accepted write in the same cycle as a transfer");
  read_port_stat(3, 'h0, accepted_before);
  read_port_stat(3, 'h4, dropped_before);
  stop_error_poller();
  @(posedge clk);
  start = cycle;
  plan_event(32'd30, 0, AllPorts, 2, 2, 22);
  foreach (links[p]) begin
    if (links[p].frags.size() > 0) links[p].frags[0].not_before = start + 3;
  end
  reg_write(RegPortEnable, AllPorts & ~32'h8, err);
  write_cycle = apb_done_cycle;
  if (err) tb_fail("PORT_ENABLE write while drained was rejected");
  err_poll_enable = 1'b1;
  wait_drained();
  if (link_first_cycle(3) != write_cycle) begin
    tb_fail($sformatf(
            "setup slip: word 0 at %0d, write access at %0d", link_first_cycle(3), write_cycle));
  end
  read_port_stat(3, 'h0, value);
  if (value != accepted_before + 1) begin
    tb_fail($sformatf(
            "port 3 fragment in the write cycle: FRAGS_ACCEPTED %0d, expected %0d",
            value,
            accepted_before + 1
            ));
  end
  if (!emitted.exists(32'd30) || emitted_partial[32'd30]) tb_fail("event 30 not sent complete");

  // The write applies once drained
  note("new configuration after the drain");
  plan_event(32'd31, 0, AllPorts, 2, 2, 23);
  wait_drained();
  read_port_stat(3, 'h4, value);
  if (value != dropped_before + 1) begin
    tb_fail($sformatf("port 3 disabled: FRAGS_DROPPED %0d, expected %0d", value, dropped_before + 1
            ));
  end
  if (!emitted.exists(32'd31) || emitted_partial[32'd31]) tb_fail("event 31 not sent complete");
endtask

// No lossless drop across reservations
task automatic test_lossless_headroom();
  int events;
  int frag_max;
  int max_event;
  int max_length;
  int headroom;
  int reservations[5];
  logic [31:0] value;
  longint dropped;
  longint event_base;
  longint stall;
  int bcid;
  int index;
  if (!$value$plusargs("events=%d", events)) events = 120;
  if (!$value$plusargs("latency=%d", accept_latency)) accept_latency = 64;
  if (!$value$plusargs("stall=%d", stall)) stall = 20_000;
  // Scale the share with the buffer, so that the headroom for the accepts in
  // flight takes the same part of it at every build (64 cells at the full build)
  frag_max = int'(NumCells) / (NumPorts * 32);
  max_event = frag_max * NumPorts;
  max_length = frag_max * int'(CellWords) / 2;
  headroom = (accept_latency / 16 + 1 + int'(TrigFifoDepth)) * max_event;
  reservations = '{0, NumCells / 4, NumCells / 2, 3 * NumCells / 4, NumCells};
  note($sformatf("accept latency %0d, headroom %0d cells, share %0d cells, fragments of %0d to %0d words",
                 accept_latency, headroom, frag_max, max_length / 8, max_length));
  cfg_write(RegMode, 32'h0);
  cfg_write(RegHeadroomCells, headroom);
  for (int c = 1; c < NumClasses; c++) begin
    set_class(c, class_ctrl(0, 0, PolicyModulo, 1), AllPorts, 60_000, frag_max);
  end
  event_base = 1;
  foreach (reservations[r]) begin
    set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 60_000, frag_max, reservations[r]);
    cfg_write(RegCtrl, 32'h1 << CtrlStatsClear);
    note($sformatf("reservation %0d cells", reservations[r]));
    foreach (stall_from[d]) begin
      stall_from[d]  = cycle;
      stall_until[d] = cycle + stall;
    end
    for (int e = 0; e < events; e++) begin
      bcid  = random_bcid();
      index = add_accept(32'(event_base + e), 0, bcid);
      plan_event(32'(event_base + e), 0, AllPorts, max_length / 8, max_length, bcid, index);
    end
    event_base += events;
    wait_drained();
    dropped = 0;
    for (int p = 0; p < NumPorts; p++) begin
      read_port_stat(p, 'h4, value);
      dropped += value;
    end
    read_class_stat(0, 'h14, value);
    dropped += value;
    read_class_stat(0, 'hC, value);
    dropped += value;
    $display("FIGURE lossless_dropped_reserved_%0d %0d target==0 %s", reservations[r], dropped,
             dropped == 0 ? "PASS" : "FAIL");
    if (dropped != 0) tb_fail($sformatf("%0d lossless fragments or events dropped", dropped));

    // Show how long the buffer-space cause held the trigger back
    reg_read(RegBusyTimeBase, value);
    $display("FIGURE lossless_busy_space_cycles_reserved_%0d %0d info", reservations[r], value);
  end
endtask

// Many one-cell fragments
task automatic test_one_bank();
  int events;
  if (!$value$plusargs("events=%d", events)) events = 300;
  note($sformatf("%0d events of one-cell fragments on every port", events));
  duty_enable = 1'b1;
  for (int e = 0; e < events; e++) plan_event(32'(100 + e), 0, AllPorts, 1, 16, random_bcid());
  wait_links_idle();
  duty_enable = 1'b0;
  $display("FIGURE one_bank_tready_duty %0.4f info",
           real'(duty_ready) / real'(duty_cycles * NumPorts));
endtask

// Input duty at full rate
task automatic test_throughput();
  int warmup;
  int measure;
  bit pairs;
  int next_id[NumPorts];
  int previous[NumPorts];
  int length;
  int top_id;
  tb_frag frag;
  real duty;
  string name;
  if (!$value$plusargs("warmup=%d", warmup)) warmup = 20_000;
  if (!$value$plusargs("measure=%d", measure)) measure = 200_000;
  pairs = $test$plusargs("pairs");
  name  = pairs ? "throughput_pairs_tready_duty" : "throughput_tready_duty";
  if (!FullBuild) note("the input duty target holds for the full build, so the figure is for information");
  note($sformatf(
       "full rate on every port, %s lengths, %0d cycles measured",
       pairs ? "complementary" : "uniform",
       measure
       ));
  foreach (next_id[p]) begin
    next_id[p]  = 1;
    previous[p] = -1;
  end

  // Give one lossless class the whole buffer and leave the others without ports
  for (int c = 1; c < NumClasses; c++) set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 0, TimeoutReset);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, TimeoutReset, int'(FragMaxCellsReset),
            int'(NumCells));

  // Keep every port supplied
  while (duty_cycles < longint'(measure)) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (links[p].frags.size() < 2) begin
        if (pairs && previous[p] >= 0) begin
          length = 4112 - previous[p];
          previous[p] = -1;
        end else begin
          length = rng.range(16, int'(MaxPayloadWords));
          previous[p] = length;
        end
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
  print_rate_figure(name, duty, "target>=0.98", duty >= 0.98);

  // Close every event that some port has started
  top_id = 0;
  foreach (next_id[p]) if (next_id[p] > top_id) top_id = next_id[p];
  for (int p = 0; p < NumPorts; p++) begin
    for (int id = next_id[p]; id < top_id; id++) frag = plan_fragment(p, 32'(id), 0, id % 3000, 0);
  end
endtask

// Trailer-in to header-out latency
task automatic test_latency();
  int events;
  longint ordinary_max;
  tb_frag frag;
  longint start;
  if (!$value$plusargs("events=%d", events)) events = 40;
  note("completion order, idle destinations, one event at a time");
  latency_enable = 1'b1;
  for (int e = 0; e < events; e++) begin
    plan_event(32'(50 + e), 0, AllPorts, 1, 64, random_bcid());
    wait_events(events_out + 1);
    wait_cycles(40);
  end
  ordinary_max = latency_max;
  print_figure("latency_ordinary", real'(ordinary_max), "target<=24",
               ordinary_max <= LatencyTarget, 1'b1);

  // Offer sixteen empty fragments in the same cycle. Their trailers are held
  // until the table has answered each header, so the count starts at the
  // transfer of the last trailer.
  note("sixteen empty fragments offered in the same cycle");
  latency_max = 0;
  start = cycle + 50;
  for (int p = 0; p < NumPorts; p++) begin
    frag = plan_fragment(p, 32'd900, 0, 33, 0);
    frag.not_before = start;
  end
  wait_events(events_out + 1);

  // Check that every header was taken at once and no trailer came early
  for (int p = 0; p < NumPorts; p++) begin
    if (link_first_cycle(p) != start) begin
      tb_fail($sformatf("port %0d took word 0 at %0d, offered at %0d", p, link_first_cycle(p),
                        start));
    end
    if (links[p].last_end < start + 3) begin
      tb_fail($sformatf("port %0d took its trailer at %0d, before word 3 could be offered",
                        p, links[p].last_end));
    end
  end
  if (last_tlast[32'd900] < start + 3) begin
    tb_fail($sformatf("empty fragments ended at %0d, offered from %0d", last_tlast[32'd900],
                      start + 3));
  end
  note($sformatf("last empty trailer taken %0d cycles after it was offered",
                 last_tlast[32'd900] - (start + 3)));
  print_figure("latency_empty_same_cycle", real'(latency_max), "target<=24",
               latency_max <= LatencyTarget, 1'b1);
  if (latency_events != longint'(events + 1)) begin
    tb_fail($sformatf("latency measured on %0d events of %0d", latency_events, events + 1));
  end
endtask

// Operating points set through the registers
task automatic test_sweep();
  int port_counts[2];
  int class_counts[2];
  int dest_counts[2];
  int lengths[2];
  int timeouts[2];
  int events;
  int point;
  logic [31:0] enabled;
  bit [31:0] event_id;
  int bcid;
  if (!$value$plusargs("events=%d", events)) events = 2;
  port_counts = '{1, NumPorts};
  class_counts = '{1, NumClasses};
  dest_counts = '{1, NumDests};
  lengths = '{0, int'(MaxPayloadWords)};
  timeouts = '{ShortestTimeout, 60_000_000};
  event_id = 32'd1;
  point = 0;
  foreach (port_counts[i])
    foreach (class_counts[j])
      foreach (dest_counts[k])
        foreach (lengths[l])
          foreach (timeouts[m]) begin
            note($sformatf(
                 "point %0d: %0d ports, %0d classes, %0d destinations, %0d words, timeout %0d",
                 point,
                 port_counts[i],
                 class_counts[j],
                 dest_counts[k],
                 lengths[l],
                 timeouts[m]
                 ));
            enabled = port_counts[i] == 1 ? 32'h1 : AllPorts;
            cfg_write(RegPortEnable, enabled);
            cfg_write(RegDestEnable, dest_counts[k] == 1 ? 32'h1 : 32'hF);
            for (int c = 0; c < NumClasses; c++) begin
              set_class(c, class_ctrl(1, c % 2, PolicyModulo, 1), AllPorts, timeouts[m]);
            end
            for (int e = 0; e < events; e++) begin
              bcid = random_bcid();
              plan_event(event_id, (class_counts[j] == 1) ? 0 : e % NumClasses,
                         enabled[NumPorts-1:0], lengths[l], lengths[l], bcid);
              event_id++;
            end
            wait_drained();
            point++;
          end
endtask

// Event sent exactly once, complete or partial, with the ports it carries
function automatic void expect_sent(bit [31:0] event_id, bit partial, logic [15:0] received);
  if (!emitted.exists(event_id)) begin
    tb_fail($sformatf("event 0x%08h was not sent", event_id));
  end else if (emitted[event_id] != 1) begin
    tb_fail($sformatf("event 0x%08h was sent %0d times", event_id, emitted[event_id]));
  end else if (emitted_partial[event_id] != partial) begin
    tb_fail($sformatf(
            "event 0x%08h sent with partial %0b, expected %0b",
            event_id,
            emitted_partial[event_id],
            partial
            ));
  end else if (emitted_received[event_id] != received) begin
    tb_fail($sformatf(
            "event 0x%08h carries ports %04h, expected %04h",
            event_id,
            emitted_received[event_id],
            received
            ));
  end
endfunction

// Count the events of a range that were sent complete
function automatic int count_complete(bit [31:0] first, int count, logic [15:0] received);
  int complete;
  bit [31:0] event_id;
  complete = 0;
  for (int k = 0; k < count; k++) begin
    event_id = first + 32'(k);
    if (!emitted.exists(event_id)) continue;
    if (emitted[event_id] == 1 && !emitted_partial[event_id] &&
        emitted_received[event_id] == received) begin
      complete++;
    end
  end
  return complete;
endfunction

// Reset between phases of one test, with no register access in flight
task automatic reset_between_phases(int low_cycles);
  err_poll_enable = 1'b0;
  apb_lock();
  foreach (links[p]) links[p].frags.delete();
  accept_queue.delete();
  last_accept_cycle = -1000;
  apply_reset(low_cycles);
  apb_locked = 1'b0;
  err_poll_enable = 1'b1;
endtask

// Event ID with bit 20 flipped on one link, data-driven lossless class
task automatic test_header_check();
  localparam int unsigned Timeout = 2000;
  localparam int unsigned CorruptEvent = 105;
  tb_frag frag;
  int corrupt_port;
  int bcid;
  longint resume;
  logic [15:0] all;
  logic [31:0] value;
  bit [31:0] false_id;

  all = 16'(AllPorts);
  corrupt_port = 3 % NumPorts;
  false_id = 32'(CorruptEvent) ^ (32'h1 << 20);
  note($sformatf(
       "event %0d: port %0d sends ID 0x%08h on the link", CorruptEvent, corrupt_port, false_id));
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, Timeout);
  plan_gap_max = 4;

  // Send the first burst with the flipped bit in one header
  for (int e = 100; e < 110; e++) begin
    bcid = random_bcid();
    for (int p = 0; p < NumPorts; p++) begin
      frag = plan_fragment(p, 32'(e), 0, bcid, rng.range(0, 32));
      if (e == CorruptEvent && p == corrupt_port) frag.words[1] ^= 32'h1 << 20;
    end
  end

  // Send the second burst after a false event would have timed out
  resume = cycle + 3 * Timeout + 1000;
  for (int e = 110; e < 130; e++) begin
    bcid = random_bcid();
    for (int p = 0; p < NumPorts; p++) begin
      frag = plan_fragment(p, 32'(e), 0, bcid, rng.range(0, 32));
      frag.not_before = resume;
    end
  end
  wait_drained();
  note("both bursts drained");

  // Check every event of both bursts
  for (int e = 100; e < 130; e++) begin
    if (e == CorruptEvent) expect_sent(32'(e), 1'b1, all & ~(16'h1 << corrupt_port));
    else expect_sent(32'(e), 1'b0, all);
  end
  if (emitted.exists(false_id)) tb_fail($sformatf("false event 0x%08h was sent", false_id));
  read_port_stat(corrupt_port, 'hC, value);
  note($sformatf("FRAMING_ERRORS of port %0d = %0d", corrupt_port, value));
  $display("FIGURE header_check_complete_after %0d target==20 %s", count_complete(110, 20, all),
           count_complete(110, 20, all) == 20 ? "PASS" : "FAIL");
endtask

// Port 0 takes every handle while port 1 runs late with an event of its own class
task automatic test_class_reserve();
  localparam int unsigned Timeout = 60_000;
  localparam int unsigned FragWords = 16;
  int events;
  int late_start;
  int complete;
  logic [31:0] value;
  tb_frag frag;

  // Port 0 starts alone, so its first header waits ORPHAN_WAIT for agreement
  events = int'(NumHandles);
  late_start = events * (FragWords + 4) + 2000 + int'(OrphanWaitReset);
  note($sformatf("class 0 on ports 0 and 1, class 1 on port 1, %0d events from port 0", events));
  cfg_write(RegPortEnable, 32'h3);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, Timeout, 1);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), 32'h2, Timeout, 1);
  set_class(2, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, Timeout, 1);
  set_class(3, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, Timeout, 1);

  // Let port 0 run ahead with every event of class 0
  for (int e = 1; e <= events; e++) frag = plan_fragment(0, 32'(e), 0, e % 3000, FragWords);

  // Start port 1 late, with event 0 of class 1 first
  frag = plan_fragment(1, 32'd0, 1, 7, FragWords);
  frag.not_before = cycle + late_start;
  for (int e = 1; e <= events; e++) frag = plan_fragment(1, 32'(e), 0, e % 3000, FragWords);
  note($sformatf("port 1 starts %0d cycles from now", late_start));

  // Check that port 0 is held back with one handle left for class 1
  wait_cycles(late_start - 100);
  reg_read(RegFreeHandles, value);
  note(
      $sformatf(
      "before port 1 starts: port 0 sent %0d fragments, FREE_HANDLES = %0d", frags_in_port[0], value
      ));
  if (value == 0) tb_fail("no handle left for class 1 while port 1 waits");
  wait_drained();

  // Check that every event completes before its timeout
  expect_sent(32'd0, 1'b0, 16'h2);
  for (int e = 1; e <= events; e++) expect_sent(32'(e), 1'b0, 16'h3);
  complete = count_complete(0, 1, 16'h2) + count_complete(1, events, 16'h3);
  $display("FIGURE class_reserve_complete %0d target==%0d %s", complete, events + 1,
           complete == events + 1 ? "PASS" : "FAIL");
endtask

// ID-ordered class: port 0 loses event 10 and opens event 11 first
task automatic test_id_order_lost();
  localparam int unsigned Timeout = 2000;
  tb_frag frag;
  longint start;
  logic [15:0] all;

  all = 16'(AllPorts);
  stats_out_of_order = 1'b1;
  note("ID-ordered data-driven class, port 0 loses event 10");

  // Share one cell per port, which the fragments need, so that the six
  // events port 0 opens ahead leave room for event 10 to open
  set_class(0, class_ctrl(1, 1, PolicyModulo, 1), AllPorts, Timeout, 1);
  cfg_write(RegDestEnable, 32'h1);
  for (int e = 8; e < 10; e++) plan_event(32'(e), 0, AllPorts, 0, 16, random_bcid());
  wait_drained();

  // Open event 11 from port 0, then send event 10 from the other ports
  start = cycle + 100;
  frag = plan_fragment(0, 32'd11, 0, 11, 8);
  frag.not_before = start;
  for (int p = 1; p < NumPorts; p++) begin
    frag = plan_fragment(p, 32'd10, 0, 10, rng.range(0, 16));
    frag.not_before = start + 200;
    frag = plan_fragment(p, 32'd11, 0, 11, 8);
  end
  for (int e = 12; e < 16; e++) plan_event(32'(e), 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  note("drained after the lost fragment");

  // Check that event 10 times out without port 0 and leaves first
  expect_sent(32'd10, 1'b1, all & ~16'h1);
  for (int e = 11; e < 16; e++) expect_sent(32'(e), 1'b0, all);
  if (emitted_serial.exists(32'd10) && emitted_serial.exists(32'd11)) begin
    if (emitted_serial[32'd10] > emitted_serial[32'd11])
      tb_fail("event 10 was sent after event 11");
  end
endtask

// Watermarks, tombstones, newest IDs and previous IDs across a configuration load
task automatic test_cfg_keeps_history();
  tb_frag frag;
  int index;
  bit err;
  logic [31:0] value;

  // Time out event 40 and complete event 41
  note("event 40 times out without port 1, event 41 completes");
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, ShortestTimeout);
  frag = plan_fragment(0, 32'd40, 0, 40, 8);
  wait_drained();
  plan_event(32'd41, 0, 32'h3, 4, 8, 41);
  wait_drained();

  // Load a new configuration while drained
  note("configuration load while drained");
  cfg_write(class_reg(0, ClassTimeout), ShortestTimeout + 100);
  wait_cycles(8);

  // Send a late fragment and a repeated ID after the load
  note("port 1 sends event 40 late, port 0 repeats event 41");
  frag = plan_fragment(1, 32'd40, 0, 40, 8);
  frag = plan_fragment(0, 32'd41, 0, 41, 8);
  plan_event(32'd42, 0, 32'h3, 4, 8, 42);
  wait_drained();
  expect_sent(32'd40, 1'b1, 16'h1);
  expect_sent(32'd41, 1'b0, 16'h3);
  expect_sent(32'd42, 1'b0, 16'h3);
  read_class_stat(0, 'h10, value);
  note($sformatf("LATE_FRAGS of class 0 = %0d", value));
  read_class_stat(0, 'h18, value);
  note($sformatf("DUPLICATE_FRAGS of class 0 = %0d", value));

  // Accept event 50 in trigger-driven mode, load again, repeat the accept
  note("trigger-driven: accept 50, a configuration load, then accept 50 again");
  cfg_write(RegMode, 32'h0);
  wait_cycles(8);
  index = add_accept(32'd50, 0, 50);
  plan_event(32'd50, 0, 32'h3, 4, 8, 50, index);
  wait_drained();
  cfg_write(class_reg(0, ClassTimeout), ShortestTimeout + 200);
  wait_cycles(8);
  void'(add_accept(32'd50, 0, 50));
  index = add_accept(32'd51, 0, 51);
  plan_event(32'd51, 0, 32'h3, 4, 8, 51, index);
  wait_drained();
  expect_sent(32'd50, 1'b0, 16'h3);
  expect_sent(32'd51, 1'b0, 16'h3);
  read_class_stat(0, 'h1C, value);
  note($sformatf("ACCEPTS_REJECTED of class 0 = %0d", value));

  // Start a new run and open event 50 again
  note("run start, then event 50 again");
  reg_write(RegCtrl, 32'h1 << CtrlRunStart, err);
  if (err) tb_fail("RUN_START while drained was rejected");
  wait_cycles(8);
  index = add_accept(32'd50, 0, 50);
  plan_event(32'd50, 0, 32'h3, 4, 8, 50, index);
  wait_drained();
  if (!emitted.exists(32'd50) || emitted[32'd50] != 2) begin
    tb_fail("event 50 of the new run was not sent");
  end else if (emitted_partial[32'd50] || emitted_received[32'd50] != 16'h3) begin
    tb_fail("event 50 of the new run was not sent complete");
  end
endtask

// High IDs after reset and a class left behind by a large ID jump
task automatic test_watermark_reset();
  int index;
  int bcid;
  logic [15:0] all;
  bit [31:0] steps[4];

  all = 16'(AllPorts);
  steps = '{32'hA800_0000, 32'hC000_0000, 32'hD800_0000, 32'hF000_0000};

  // Open the first accept after reset at a high ID
  note("trigger-driven: first accept after reset at 0x90000000");
  cfg_write(RegMode, 32'h0);
  wait_cycles(8);
  for (int k = 0; k < 4; k++) begin
    bcid  = random_bcid();
    index = add_accept(32'h9000_0000 + 32'(k), 0, bcid);
    plan_event(32'h9000_0000 + 32'(k), 0, AllPorts, 0, 16, bcid, index);
  end

  // Reset while events of the run are still arriving
  plan_gap_max = 4;
  for (int k = 4; k < 40; k++) begin
    bcid  = random_bcid();
    index = add_accept(32'h9000_0000 + 32'(k), 0, bcid);
    plan_event(32'h9000_0000 + 32'(k), 0, AllPorts, 0, 32, bcid, index);
  end
  wait_active = 1'b1;
  while (count_complete(32'h9000_0000, 4, all) < 4 && events_out < 8) @(posedge clk);
  wait_active = 1'b0;
  for (int k = 0; k < 4; k++) expect_sent(32'h9000_0000 + 32'(k), 1'b0, all);
  note($sformatf("reset in mid-run after %0d events", events_out));
  reset_between_phases(5);

  // Send IDs older than the last run's newest, in data-driven mode, with
  // the widest ID window for the steps of the next phase
  note("data-driven after reset: IDs below the previous run");
  set_id_window(IdWindowLargest);
  plan_gap_max = 0;
  plan_event(32'h8FFF_F000, 0, AllPorts, 0, 16, random_bcid());
  plan_event(32'h8FFF_F100, 2, AllPorts, 0, 16, random_bcid());
  wait_drained();
  expect_sent(32'h8FFF_F000, 1'b0, all);
  expect_sent(32'h8FFF_F100, 1'b0, all);

  // Step class 0 across the ID range while class 2 stays idle, one event at
  // a time and each step within the widest ID window
  note("class 0 steps to 0xF0000000 while class 2 idles");
  foreach (steps[i]) begin
    plan_event(steps[i], 0, AllPorts, 0, 16, random_bcid());
    wait_drained();
  end
  plan_event(32'h1000_0000, 2, AllPorts, 0, 16, random_bcid());
  wait_drained();
  foreach (steps[i]) expect_sent(steps[i], 1'b0, all);
  expect_sent(32'h1000_0000, 1'b0, all);

  // Accept the first event of class 1 far from zero
  note("trigger-driven: first accept of class 1 at 0xA0000000");
  cfg_write(RegMode, 32'h0);
  wait_cycles(8);
  bcid  = random_bcid();
  index = add_accept(32'hA000_0000, 1, bcid);
  plan_event(32'hA000_0000, 1, AllPorts, 0, 16, bcid, index);
  wait_drained();
  expect_sent(32'hA000_0000, 1'b0, all);
endtask

// Fragments still arriving when their event times out, with every handle recycled
task automatic test_handle_reuse();
  localparam int unsigned Rounds = 2;
  localparam int unsigned ChurnPeriod = 10;
  localparam int unsigned ChurnLag = 3600;
  localparam int unsigned WarmupBase = 100_000;
  localparam int unsigned ChurnBase = 150_000;
  logic [31:0] long_ports;
  logic [31:0] class0_ports;
  int short_port;
  int warmup;
  int churn;
  int round_cycles;
  longint start;
  logic [31:0] value;
  tb_frag frag;

  short_port = 3;
  long_ports = AllPorts & ~32'hE;
  class0_ports = long_ports | (32'h1 << short_port);
  warmup = int'(NumHandles) + 16;
  round_cycles = int'(MaxPayloadWords) + 8;
  churn = (int'(Rounds) * round_cycles + int'(ChurnLag)) / int'(ChurnPeriod);
  note($sformatf(
       "16 KiB fragments on ports %04h, shortest timeout, %0d short events alongside",
       long_ports,
       warmup + churn
       ));
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), class0_ports, ShortestTimeout);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), 32'h6, 60_000, 1);
  set_class(2, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);
  set_class(3, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);

  // Use every handle once, so that freed handles are handed out next
  for (int k = 0; k < warmup; k++) begin
    frag = plan_fragment(1, 32'(WarmupBase + k), 1, 5, 0);
    frag = plan_fragment(2, 32'(WarmupBase + k), 1, 5, 0);
  end
  wait_active = 1'b1;
  while (events_out < longint'(warmup)) @(posedge clk);
  wait_active = 1'b0;
  note($sformatf("%0d short events sent, starting the long fragments", events_out));

  // Start the long fragments, each event timing out long before they end
  start = cycle + 20;
  for (int r = 0; r < int'(Rounds); r++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!long_ports[p]) continue;
      frag = plan_fragment(p, 32'(10 + r), 0, 10 + r, int'(MaxPayloadWords));
      frag.not_before = start + longint'(r * round_cycles);
    end
    frag = plan_fragment(short_port, 32'(10 + r), 0, 10 + r, 4);
    frag.not_before = start + longint'(r * round_cycles) + 20;
  end

  // Keep short events open for longer than a long fragment takes
  for (int k = 0; k < churn; k++) begin
    frag = plan_fragment(1, 32'(ChurnBase + k), 1, 6, 0);
    frag.not_before = start + longint'(k * int'(ChurnPeriod));
    frag = plan_fragment(2, 32'(ChurnBase + k), 1, 6, 0);
    frag.not_before = start + longint'(k * int'(ChurnPeriod) + int'(ChurnLag));
  end

  // Show the handles in use when the first long fragments end
  wait_cycles(round_cycles - 100);
  reg_read(RegFreeHandles, value);
  note($sformatf("FREE_HANDLES = %0d as the first long fragments end", value));
  wait_drained();
  read_class_stat(0, 'h10, value);
  note($sformatf("drained, LATE_FRAGS of class 0 = %0d", value));

  // Check the ports of the timed-out and the short events
  for (int r = 0; r < int'(Rounds); r++) expect_sent(32'(10 + r), 1'b1, 16'h1 << short_port);
  $display("FIGURE handle_reuse_short_complete %0d target==%0d %s", count_complete(
           WarmupBase, warmup, 16'h6) + count_complete(ChurnBase, churn, 16'h6), warmup + churn,
           count_complete(WarmupBase, warmup, 16'h6) + count_complete(ChurnBase, churn, 16'h6
           ) == warmup + churn ? "PASS" : "FAIL");
  for (int k = 0; k < warmup; k++) expect_sent(32'(WarmupBase + k), 1'b0, 16'h6);
  for (int k = 0; k < churn; k++) expect_sent(32'(ChurnBase + k), 1'b0, 16'h6);
endtask

// Every port refused at once by a class sized for one event, then released
task automatic test_retry_wake();
  localparam int unsigned Share = 8;
  int events;
  int max_event;
  int spare;
  longint held;
  logic [15:0] all;
  logic [31:0] value;

  all = 16'(AllPorts);
  if (!$value$plusargs("events=%d", events)) events = 24;
  max_event = int'(Share) * NumPorts;

  // Keep the shared cells below one event at alpha 8, so that a second event
  // cannot open while one is held
  spare = max_event / 2;
  note($sformatf("class 0 holds one event of %0d cells, %0d spare cells shared", max_event, spare));
  set_class(2, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, Share);
  set_class(3, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, Share);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, Share,
            int'(NumCells) - max_event - spare);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1, 3), AllPorts, 60_000, Share, max_event);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid]) tb_fail("configuration reads invalid");

  // Send every event back to back, so the next headers meet a full class
  for (int e = 0; e < events; e++) begin
    plan_event(32'(300 + e), 0, AllPorts, int'(Share) * 16, int'(Share) * 16, random_bcid());
  end

  // Count the cycles in which every port offers a word and none is taken
  held = 0;
  wait_active = 1'b1;
  while (!links_idle()) begin
    @(posedge clk);
    if (frag_tvalid == port_mask_t'(AllPorts) && frag_tready == '0) held++;
  end
  wait_active = 1'b0;
  note($sformatf("inputs done, every port held for %0d cycles", held));
  if (held == 0) tb_fail("the class never held the ports back");
  wait_drained();
  for (int e = 0; e < events; e++) expect_sent(32'(300 + e), 1'b0, all);
  $display("FIGURE retry_wake_complete %0d target==%0d %s", count_complete(300, events, all),
           events, count_complete(300, events, all) == events ? "PASS" : "FAIL");
endtask

// Headers at one per cycle in trigger-driven mode, accepts every 16 cycles
task automatic test_header_rate();
  localparam int unsigned Payload = 12;
  localparam int unsigned AcceptDelay = 16;
  int events;
  int index;
  int bcid;
  longint first_frag;
  longint frags_before;
  longint span;
  real rate;
  real offered;
  tb_frag frag;

  if (!$value$plusargs("events=%d", events)) events = 400;
  note($sformatf(
       "%0d events of %0d-word fragments on every port, one accept per 16 cycles",
       events,
       Payload + 4
       ));
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 60_000, 1);
  wait_cycles(8);
  for (int e = 0; e < events; e++) begin
    bcid  = random_bcid();
    index = add_accept(32'(1000 + e), 0, bcid);
    for (int p = 0; p < NumPorts; p++) begin
      frag = plan_fragment(p, 32'(1000 + e), 0, bcid, int'(Payload), index);
      frag.accept_delay = int'(AcceptDelay);
    end
  end

  // Measure from the first trailer of event 20 to the last trailer in
  wait_active = 1'b1;
  while (!last_tlast.exists(32'd1020)) @(posedge clk);
  first_frag   = cycle;
  frags_before = frags_in;
  wait_active  = 1'b0;
  wait_links_idle();
  span = cycle - first_frag;
  rate = real'(frags_in - frags_before) / real'(span);

  // One accept per 16 cycles brings one header per port, which is one header
  // per cycle only with 16 ports, so the target is 98% of the headers offered
  offered = real'(NumPorts) / real'(AcceptDelay);
  if (offered > 1.0) offered = 1.0;
  print_figure("header_rate_per_cycle", rate, $sformatf("target>=%0.4f", 0.98 * offered),
               rate >= 0.98 * offered);
endtask
