// Header ID window tests

localparam logic [ApbAddrW-1:0] WindowRegister = 12'h130;
localparam logic [ApbAddrW-1:0] WindowStatOutOfWindow = 12'h5A8;
localparam logic [ApbAddrW-1:0] WindowStatAcceptsReceived = 12'h59C;
localparam logic [31:0] WindowReset = 32'd65_536;
localparam logic [31:0] WindowLargest = 32'h2000_0000;
localparam logic [31:0] WindowReach = 32'h4000_0000;
localparam int unsigned WindowAcceptLead = 16;
localparam int unsigned WindowHoldSlack = 100;
localparam int unsigned WindowAnswer = 12;
localparam int unsigned WindowRecordForwarded = 2;
localparam int unsigned WindowRecordOrphan = 4;
localparam int unsigned WindowRecordRejected = 5;
localparam int unsigned WindowRecordOutOfWindow = 6;
localparam int unsigned WindowPortAccepted = 'h0;
localparam int unsigned WindowPortDropped = 'h4;
localparam int unsigned WindowPortFlagged = 'h8;
localparam int unsigned WindowPortFraming = 'hC;
localparam int unsigned WindowClassOpened = 'h00;
localparam int unsigned WindowClassSent = 'h04;
localparam int unsigned WindowClassTimedOut = 'h08;
localparam int unsigned WindowClassRefused = 'h0C;
localparam int unsigned WindowClassLate = 'h10;
localparam int unsigned WindowClassOrphans = 'h14;
localparam int unsigned WindowClassDuplicates = 'h18;
localparam int unsigned WindowClassRejected = 'h1C;

// Error records read by the window tests, with the cycle of each read
typedef struct packed {
  logic [31:0] cycle_word;
  logic [31:0] bcid_word;
  logic [31:0] id_word;
  logic [31:0] type_word;
} window_record_t;
window_record_t window_records[$];
longint window_record_read[$];

// Word 2 and trailer transfer cycles of the first fragment of each port and ID
int window_word_count[NumPorts];
bit [31:0] window_header_id[NumPorts];
longint window_word2_cycle[longint];
longint window_trailer_cycle[longint];

function automatic longint window_key(int port, bit [31:0] event_id);
  return (longint'(port) << 32) | longint'(event_id);
endfunction

always @(posedge clk) begin
  longint key;
  if (!rst_n) begin
    foreach (window_word_count[p]) window_word_count[p] = 0;
  end else begin
    for (int p = 0; p < NumPorts; p++) begin
      if (frag_tvalid[p] && frag_tready[p]) begin
        if (window_word_count[p] == 1) window_header_id[p] = frag_tdata[p];
        key = window_key(p, window_header_id[p]);
        if (window_word_count[p] == 2 && !window_word2_cycle.exists(key)) begin
          window_word2_cycle[key] = cycle;
        end
        if (frag_tlast[p]) begin
          if (window_word_count[p] > 2 && !window_trailer_cycle.exists(key)) begin
            window_trailer_cycle[key] = cycle;
          end
          window_word_count[p] = 0;
        end else begin
          window_word_count[p]++;
        end
      end
    end
  end
end

// Register checks against the specification
task automatic window_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                             input string name, input bit quiet = 1'b0);
  logic [31:0] value;
  reg_read(addr, value);
  if (value != expected) begin
    tb_fail($sformatf("%s reads %0d (0x%08h), expected %0d", name, value, value, expected));
  end else if (!quiet) begin
    note($sformatf("%s = %0d as expected", name, value));
  end
endtask

task automatic window_expect_port(int port, int offset, int expected, string name);
  window_expect(RegPortStatBase + ApbAddrW'(PortStatStride * port + offset), 32'(expected),
                $sformatf("%s of port %0d", name, port), 1'b1);
endtask

task automatic window_expect_class(int cls, int offset, int expected, string name);
  window_expect(RegClassStatBase + ApbAddrW'(ClassStatStride * cls + offset), 32'(expected),
                $sformatf("%s of class %0d", name, cls));
endtask

task automatic window_expect_status(bit invalid, string when);
  logic [31:0] value;
  wait_cycles(8);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid] != invalid) begin
    tb_fail($sformatf("STATUS 0x%02h with %s, CFG_INVALID expected %0b", value, when, invalid));
  end else begin
    note($sformatf("CFG_INVALID = %0b with %s", invalid, when));
  end
endtask

// Configuration of one run: classes 0 and 1 lossless, completion order, forwarded on timeout
task automatic window_setup(logic [31:0] ports, int timeout, logic [31:0] window,
                            bit trigger = 1'b0);
  stop_error_poller();
  timeout_check_enable = 1'b1;
  if (trigger) cfg_write(RegMode, 32'h0);
  cfg_write(RegPortEnable, ports);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, timeout);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, timeout);
  cfg_write(WindowRegister, window);
  wait_cycles(8);
endtask

task automatic window_run_start();
  bit err;
  reg_write(RegCtrl, 32'h1 << CtrlRunStart, err);
  if (err) tb_fail("RUN_START while drained was rejected");
  wait_cycles(8);
endtask

// Plan one event on a set of ports, each fragment after its accept when there is one
function automatic int window_plan_event(bit [31:0] event_id, int cls, logic [31:0] ports,
                                         bit with_accept, longint not_before = 0,
                                         int max_length = 24);
  tb_frag frag;
  int bcid;
  int index;
  bcid  = rng.range(0, int'(BcidMaxReset));
  index = -1;
  if (with_accept) index = add_accept(event_id, cls, bcid);
  for (int p = 0; p < NumPorts; p++) begin
    if (!ports[p]) continue;
    frag = plan_fragment(p, event_id, cls, bcid, rng.range(0, max_length), index);
    frag.not_before = not_before;
    if (with_accept) frag.accept_delay = WindowAcceptLead;
  end
  return bcid;
endfunction

// Give a planned fragment another event ID and make its header check pass again. The
// trailer keeps the CRC-32 of the sent ID, as after a corruption on the link.
function automatic void window_corrupt_id(tb_frag frag, bit [31:0] false_id);
  bit [31:0] word0;
  word0 = frag.words[0];
  word0[15:8] = header_check(word0, false_id, frag.words[2]);
  frag.words[0] = word0;
  frag.words[1] = false_id;
  frag.event_id = false_id;
endfunction

// Read every queued record, hand it to the model and keep it
task automatic window_drain_records();
  logic [31:0] count;
  logic [31:0] words[4];
  window_record_t record;
  bit err;
  reg_read(RegErrCount, count);
  for (int i = 0; i < int'(count) && i < int'(ErrorQueueDepth); i++) begin
    for (int k = 0; k < 4; k++) reg_read(RegErrHead + ApbAddrW'(4 * k), words[k]);
    record.type_word = words[0];
    record.id_word = words[1];
    record.bcid_word = words[2];
    record.cycle_word = words[3];
    window_records.push_back(record);
    window_record_read.push_back(cycle);
    handle_record(words[0], words[1], words[2], words[3], cycle);
    reg_write(RegErrPop, 32'h1, err);
    if (err) tb_fail("ERR_POP write rejected");
  end
endtask

// Wait for the drain and collect the records made so far
task automatic window_settle();
  wait_drained();
  wait_cycles(16);
  window_drain_records();
endtask

function automatic int window_record_count(int kind);
  int count;
  count = 0;
  foreach (window_records[i]) if (int'(window_records[i].type_word[3:0]) == kind) count++;
  return count;
endfunction

// Index of the n-th record of a type and ID, -1 if there is none
function automatic int window_find_record(int kind, bit [31:0] event_id, int nth = 0);
  foreach (window_records[i]) begin
    if (int'(window_records[i].type_word[3:0]) == kind && window_records[i].id_word == event_id)
    begin
      if (nth == 0) return i;
      nth--;
    end
  end
  return -1;
endfunction

// Check an orphan or out-of-window record of one header and return its port. A port of -1
// accepts any port in the mask.
function automatic int window_check_header_record(int kind, bit [31:0] event_id, int cls, int port,
                                                  logic [31:0] ports, int bcid, int nth = 0);
  int index;
  int seen_port;
  longint queued;
  longint key;
  longint word2;
  window_record_t record;
  index = window_find_record(kind, event_id, nth);
  if (index < 0) begin
    tb_fail($sformatf("no record of type %0d for header 0x%08h", kind, event_id));
    return -1;
  end
  record = window_records[index];
  seen_port = int'(record.type_word[11:8]);
  if (int'(record.type_word[5:4]) != cls) begin
    tb_fail($sformatf(
            "record of 0x%08h has class %0d, header class field %0d",
            event_id,
            record.type_word[5:4],
            cls
            ));
  end
  if ((port >= 0 && seen_port != port) || !ports[seen_port]) begin
    tb_fail($sformatf(
            "record of 0x%08h names port %0d, expected %0d in 0x%04h",
            event_id,
            seen_port,
            port,
            ports[15:0]
            ));
  end
  if (int'(record.bcid_word[11:0]) != bcid) begin
    tb_fail($sformatf(
            "record of 0x%08h has BCID %0d, header BCID %0d", event_id, record.bcid_word[11:0], bcid
            ));
  end

  // The record is queued after the header's word 2 and before it is read
  queued = origin_cycle + longint'(record.cycle_word);
  key = window_key(seen_port, event_id);
  if (window_word2_cycle.exists(key)) begin
    word2 = window_word2_cycle[key];
    if (queued < word2 || queued > window_record_read[index]) begin
      tb_fail($sformatf(
              "record of 0x%08h queued at %0d, word 2 at %0d, read at %0d",
              event_id,
              queued,
              word2,
              window_record_read[index]
              ));
    end
  end
  note($sformatf("record type %0d of 0x%08h from port %0d checked", kind, event_id, seen_port));
  return seen_port;
endfunction

// Check the timeout record of an event forwarded without one port
function automatic void window_check_timeout_record(bit [31:0] event_id, logic [31:0] ports,
                                                    int missing_port);
  int index;
  window_record_t record;
  index = window_find_record(WindowRecordForwarded, event_id);
  if (index < 0) begin
    tb_fail($sformatf("no timeout record for event 0x%08h", event_id));
    return;
  end
  record = window_records[index];
  if (record.type_word[31:16] != 16'h1 << missing_port ||
      record.bcid_word[31:16] != (ports[15:0] & ~(16'h1 << missing_port))) begin
    tb_fail($sformatf(
            "timeout record of 0x%08h: missing 0x%04h received 0x%04h, expected port %0d missing",
            event_id,
            record.type_word[31:16],
            record.bcid_word[31:16],
            missing_port
            ));
  end
endfunction

// Check an event sent exactly once with the ports it carries
function automatic void window_expect_event(bit [31:0] event_id, bit partial,
                                            logic [15:0] received);
  if (!emitted.exists(event_id)) begin
    tb_fail($sformatf("event 0x%08h was not sent", event_id));
  end else if (emitted[event_id] != 1) begin
    tb_fail($sformatf("event 0x%08h was sent %0d times", event_id, emitted[event_id]));
  end else if (emitted_partial[event_id] != partial || emitted_received[event_id] != received) begin
    tb_fail($sformatf(
            "event 0x%08h sent with partial %0b and ports %04h, expected %0b and %04h",
            event_id,
            emitted_partial[event_id],
            emitted_received[event_id],
            partial,
            received
            ));
  end
endfunction

function automatic void window_expect_not_sent(bit [31:0] event_id);
  if (emitted.exists(event_id)) tb_fail($sformatf("event 0x%08h was sent", event_id));
endfunction

function automatic bit window_listed(bit [31:0] event_id, bit [31:0] list[$]);
  foreach (list[i]) if (list[i] == event_id) return 1'b1;
  return 1'b0;
endfunction

// Check that a run of consecutive IDs was sent complete, skipping the listed IDs
function automatic void window_expect_run(bit [31:0] first, int count, logic [31:0] ports,
                                          bit [31:0] skip[$]);
  bit [31:0] event_id;
  int complete;
  complete = 0;
  for (int k = 0; k < count; k++) begin
    event_id = first + 32'(k);
    if (window_listed(event_id, skip)) continue;
    window_expect_event(event_id, 1'b0, ports[15:0]);
    complete++;
  end
  note($sformatf("%0d events from 0x%08h checked complete", complete, first));
endfunction

// Statistics that the window tests leave at zero in every class
task automatic window_expect_quiet_classes(int orphans = 0, int rejected = 0);
  logic [31:0] value;
  int orphan_total;
  orphan_total = 0;
  for (int c = 0; c < NumClasses; c++) begin
    window_expect_class(c, WindowClassLate, 0, "LATE_FRAGS");
    window_expect_class(c, WindowClassDuplicates, 0, "DUPLICATE_FRAGS");
    window_expect_class(c, WindowClassRefused, 0, "EVENTS_REFUSED");
    reg_read(RegClassStatBase + ApbAddrW'(ClassStatStride * c + WindowClassOrphans), value);
    orphan_total += int'(value);
  end
  if (orphan_total != orphans) begin
    tb_fail($sformatf("ORPHAN_FRAGS add to %0d, expected %0d", orphan_total, orphans));
  end
  window_expect_class(0, WindowClassRejected, rejected, "ACCEPTS_REJECTED");
endtask

// Port statistics: accepted fragments and drops as given, no flag and no framing error
task automatic window_expect_ports(logic [31:0] ports, int accepted[NumPorts],
                                   int dropped[NumPorts]);
  for (int p = 0; p < NumPorts; p++) begin
    window_expect_port(p, WindowPortAccepted, accepted[p], "FRAGS_ACCEPTED");
    window_expect_port(p, WindowPortDropped, dropped[p], "FRAGS_DROPPED");
    window_expect_port(p, WindowPortFlagged, 0, "FRAGS_FLAGGED");
    window_expect_port(p, WindowPortFraming, 0, "FRAMING_ERRORS");
  end
  note($sformatf("port statistics of ports 0x%04h checked", ports[15:0]));
endtask

// Hold of one header from word 2 to its trailer
function automatic longint window_hold(int port, bit [31:0] event_id);
  longint key;
  key = window_key(port, event_id);
  if (!window_word2_cycle.exists(key) || !window_trailer_cycle.exists(key)) begin
    tb_fail($sformatf("no transfer times for 0x%08h on port %0d", event_id, port));
    return -1;
  end
  return window_trailer_cycle[key] - window_word2_cycle[key];
endfunction

// Lock-step plan: every port starts each event in the same cycle, one slot apart
longint window_slot;
int window_spacing;

function automatic int window_plan_slot(bit [31:0] event_id, int cls, logic [31:0] ports,
                                        bit with_accept = 1'b0, int max_length = 8);
  int bcid;
  bcid = window_plan_event(event_id, cls, ports, with_accept, window_slot, max_length);
  window_slot += window_spacing;
  return bcid;
endfunction

function automatic void window_plan_slots(bit [31:0] first, int count, int cls, logic [31:0] ports);
  for (int e = 0; e < count; e++) void'(window_plan_slot(first + 32'(e), cls, ports));
endfunction

// Ports named by the records of a list of IDs, counted per port
function automatic void window_count_ports(int kind, bit [31:0] ids[$], inout int counts[NumPorts]);
  int index;
  foreach (ids[j]) begin
    index = window_find_record(kind, ids[j]);
    if (index >= 0) counts[int'(window_records[index].type_word[11:8])]++;
  end
endfunction

// A corrupted ID far ahead, with a passing header check, on one of sixteen ports
task automatic test_window_corrupt();
  localparam int unsigned Timeout = 1500;
  localparam int unsigned Events = 24;
  localparam int unsigned CorruptIndex = 10;
  localparam int Class = 1;
  localparam bit [31:0] FirstId = 32'h0000_5000;
  bit extra;
  int corrupt_port;
  int bcid;
  int false_length;
  int false_bcid;
  int seen_port;
  longint hold;
  bit [31:0] real_id;
  bit [31:0] false_id;
  bit [31:0] skip[$];
  int accepted[NumPorts];
  int dropped[NumPorts];
  tb_frag frag;

  extra = $test$plusargs("extra");
  corrupt_port = rng.range(0, int'(NumPorts) - 1);
  real_id = FirstId + CorruptIndex;
  false_id = real_id ^ (32'h1 << 24);
  window_setup(AllPorts, Timeout, WindowReset);
  window_expect(WindowRegister, WindowReset, "ID_WINDOW");
  plan_gap_max = 4;

  // Send the run with the false header on one port
  if (extra) begin
    note($sformatf(
         "port %0d sends extra headers 0x%08h twice and 0x%08h after event 0x%08h",
         corrupt_port,
         false_id,
         false_id + 1,
         real_id
         ));
  end else begin
    note($sformatf("port %0d sends event 0x%08h as 0x%08h", corrupt_port, real_id, false_id));
  end
  for (int e = 0; e < int'(Events); e++) begin
    bcid = window_plan_event(FirstId + 32'(e), Class, AllPorts, 1'b0);
    if (e != int'(CorruptIndex)) continue;
    if (extra) begin
      frag = plan_fragment(corrupt_port, false_id, Class, bcid, rng.range(0, 24));
      void'(plan_fragment(corrupt_port, false_id, Class, bcid, frag.length));
      void'(plan_fragment(corrupt_port, false_id + 1, Class, bcid, frag.length));
    end else begin
      frag = links[corrupt_port].frags[links[corrupt_port].frags.size()-1];
      window_corrupt_id(frag, false_id);
    end
    false_length = frag.length;
    false_bcid   = bcid;
  end
  window_settle();

  // Check the record, the drop and the answer time of the false header
  foreach (accepted[p]) begin
    accepted[p] = Events;
    dropped[p]  = 0;
  end
  seen_port = window_check_header_record(WindowRecordOutOfWindow, false_id, Class, corrupt_port,
                                         AllPorts, false_bcid);
  if (extra) begin
    seen_port = window_check_header_record(WindowRecordOutOfWindow, false_id, Class, corrupt_port,
                                           AllPorts, false_bcid, 1);
    seen_port = window_check_header_record(WindowRecordOutOfWindow, false_id + 1, Class,
                                           corrupt_port, AllPorts, false_bcid);
    window_expect_not_sent(false_id + 1);
    dropped[corrupt_port] = 3;
  end else begin
    accepted[corrupt_port] = Events - 1;
    dropped[corrupt_port]  = 1;
  end
  if (window_record_count(WindowRecordOutOfWindow) != (extra ? 3 : 1)) begin
    tb_fail($sformatf("%0d out-of-window records", window_record_count(WindowRecordOutOfWindow)));
  end
  window_expect(WindowStatOutOfWindow, extra ? 3 : 1, "OUT_OF_WINDOW_FRAGS");
  window_expect_not_sent(false_id);
  hold = window_hold(corrupt_port, false_id);
  note($sformatf("false header of %0d payload words held %0d cycles from word 2", false_length, hold
       ));
  if (hold > longint'(false_length + 1) && hold > longint'(WindowAnswer + 2)) begin
    tb_fail($sformatf("false header answered %0d cycles after word 2", hold));
  end

  // Check every real event, the one that lost its fragment forwarded without that port
  if (!extra) begin
    skip.push_back(real_id);
    window_expect_event(real_id, 1'b1, 16'(AllPorts) & ~(16'h1 << corrupt_port));
    window_check_timeout_record(real_id, AllPorts, corrupt_port);
  end
  window_expect_run(FirstId, Events, AllPorts, skip);
  if (window_record_count(WindowRecordForwarded) != (extra ? 0 : 1)) begin
    tb_fail($sformatf("%0d timeout records", window_record_count(WindowRecordForwarded)));
  end
  window_expect_class(Class, WindowClassOpened, Events, "EVENTS_OPENED");
  window_expect_class(Class, WindowClassSent, Events, "EVENTS_SENT");
  window_expect_class(Class, WindowClassTimedOut, extra ? 0 : 1, "EVENTS_TIMED_OUT");
  window_expect_quiet_classes();
  window_expect_ports(AllPorts, accepted, dropped);
endtask

// IDs that jump beyond the window, on one port or on all ports. Accepts of data-driven mode
// are ignored, so a run with them loses the same fragments.
task automatic test_window_jump(bit all_ports);
  localparam int unsigned Timeout = 1000;
  localparam logic [31:0] Window = 32'd4096;
  localparam int unsigned OrphanWait = 300;
  localparam int unsigned Run = 6;
  localparam int unsigned Jumps = 3;
  localparam bit [31:0] FirstId = 32'h0010_0000;
  localparam int Class = 0;
  bit accepts;
  logic [31:0] ports;
  bit [31:0] event_id;
  bit [31:0] steps[Jumps];
  bit [31:0] jumps[$];
  bit [31:0] starts[$];
  int bcids[Jumps];
  int bcid;
  int seen_port;
  int events;
  int first_port;
  longint hold;
  int accepted[NumPorts];
  int dropped[NumPorts];

  accepts = $test$plusargs("accepts");
  ports = all_ports ? AllPorts : 32'h1;
  first_port = 0;
  steps = '{Window + 1, Window + 32'(rng.range(2, 1 << 20)), 32'h3000_0000};
  window_setup(ports, Timeout, Window);
  cfg_write(RegOrphanWait, OrphanWait);
  wait_cycles(8);
  note($sformatf(
       "ports 0x%04h, window %0d, %0d jumps, accepts %0b", ports[15:0], Window, Jumps, accepts));

  // Plan runs of consecutive IDs in lock-step, with a jump ahead of each run but the first
  window_spacing = all_ports ? 64 : 40;
  window_slot = cycle + 40;
  event_id = FirstId;
  events = 0;
  for (int s = 0; s <= int'(Jumps); s++) begin
    if (s > 0) begin
      event_id += steps[s-1] - 1;
      jumps.push_back(event_id);
    end
    starts.push_back(event_id);
    for (int e = 0; e < int'(Run); e++) begin
      bcid = window_plan_slot(event_id, Class, ports, accepts, 24);
      if (s > 0 && e == 0) bcids[s-1] = bcid;
      event_id++;
      events++;
    end
  end
  window_settle();

  // Check that a lone port waited for ORPHAN_WAIT, whatever accepts came first
  if (!all_ports) begin
    hold = window_hold(first_port, FirstId);
    $display("FIGURE window_lone_start_hold %0d target>=%0d %s", hold, OrphanWait,
             hold >= OrphanWait ? "PASS" : "FAIL");
    if (hold < OrphanWait) tb_fail($sformatf("first header held only %0d cycles", hold));
  end

  // Check each jump: one header out of window, its event sent without it or not at all
  foreach (accepted[p]) begin
    accepted[p] = ports[p] ? events : 0;
    dropped[p]  = 0;
  end
  window_expect(WindowStatOutOfWindow, Jumps, "OUT_OF_WINDOW_FRAGS");
  if (window_record_count(WindowRecordOutOfWindow) != int'(Jumps)) begin
    tb_fail($sformatf(
            "%0d out-of-window records, expected %0d",
            window_record_count(
                WindowRecordOutOfWindow
            ),
            Jumps
            ));
  end
  foreach (jumps[j]) begin
    seen_port =
        window_check_header_record(WindowRecordOutOfWindow, jumps[j], Class, -1, ports, bcids[j]);
    if (seen_port < 0) continue;
    accepted[seen_port]--;
    dropped[seen_port]++;
    if (all_ports) begin
      window_expect_event(jumps[j], 1'b1, ports[15:0] & ~(16'h1 << seen_port));
      window_check_timeout_record(jumps[j], ports, seen_port);
    end else begin
      window_expect_not_sent(jumps[j]);
    end
  end
  foreach (starts[s]) window_expect_run(starts[s], Run, ports, jumps);
  window_expect(WindowStatAcceptsReceived, accepts ? events : 0, "ACCEPTS_RECEIVED");
  window_expect_class(Class, WindowClassTimedOut, all_ports ? Jumps : 0, "EVENTS_TIMED_OUT");
  window_expect_class(Class, WindowClassSent, all_ports ? events : events - Jumps, "EVENTS_SENT");
  window_expect_quiet_classes();
  window_expect_ports(ports, accepted, dropped);
endtask

// Run starts: a candidate that a load keeps and a run start clears, a false first header on
// four ports, and a lone port that waits ORPHAN_WAIT
task automatic test_window_run_start();
  localparam int unsigned Timeout = 1200;
  localparam logic [31:0] Ports = 32'hF;
  localparam int Class = 1;
  localparam int unsigned OrphanWait = 700;
  localparam int unsigned LateStart = 1000;
  localparam bit [31:0] OldRun = 32'h7000_0000;
  localparam bit [31:0] Candidate = 32'h7800_0000;
  localparam bit [31:0] LastCandidate = 32'h8000_0000;
  localparam bit [31:0] ThirdRun = 32'h0000_0200;
  localparam bit [31:0] LoneRun = 32'h0000_0300;
  bit [31:0] false_id;
  bit [31:0] skip[$];
  int bcid;
  int candidate_bcid;
  int false_bcid;
  int lone_port;
  longint start;
  longint hold;
  tb_frag frag;

  window_setup(Ports, Timeout, WindowReset);

  // Leave a jump candidate from port 0 in the old run
  note($sformatf("old run from 0x%08h with a false header 0x%08h on port 0", OldRun, Candidate));
  for (int e = 0; e < 8; e++) begin
    bcid = window_plan_event(OldRun + 32'(e), Class, Ports, 1'b0);
    if (e == 3) begin
      candidate_bcid = rng.range(0, int'(BcidMaxReset));
      frag = plan_fragment(0, Candidate, Class, candidate_bcid, 4);
    end
  end
  window_settle();
  void'(window_check_header_record(
      WindowRecordOutOfWindow, Candidate, Class, 0, Ports, candidate_bcid
  ));
  window_expect(WindowStatOutOfWindow, 1, "OUT_OF_WINDOW_FRAGS");

  // Load a configuration, then confirm the candidate from port 1 with the next ID
  note($sformatf("configuration load, then event 0x%08h led by ports 1 to 3", Candidate + 1));
  cfg_write(RegOrphanWait, OrphanWait);
  wait_cycles(8);
  start = cycle + 20;
  for (int e = 1; e <= 4; e++) begin
    bcid = window_plan_event(Candidate + 32'(e), Class, Ports & ~32'h1, 1'b0, start);
    frag = plan_fragment(0, Candidate + 32'(e), Class, bcid, rng.range(0, 24));
    if (e == 1) frag.not_before = start + 60;
  end
  window_settle();
  window_expect_run(Candidate + 1, 4, Ports, skip);
  window_expect(WindowStatOutOfWindow, 1, "OUT_OF_WINDOW_FRAGS");

  // Leave another candidate from port 0 and start a new run
  frag = plan_fragment(0, LastCandidate, Class, candidate_bcid, 4);
  window_settle();
  void'(window_check_header_record(
      WindowRecordOutOfWindow, LastCandidate, Class, 0, Ports, candidate_bcid
  ));
  window_run_start();

  // Send a header near the old candidate from port 1 alone, which must wait ORPHAN_WAIT
  note($sformatf(
       "run start, port 1 sends 0x%08h, the other ports %0d cycles later",
       LastCandidate + 5,
       LateStart
       ));
  start = cycle + 20;
  for (int e = 5; e < 11; e++) begin
    bcid =
        window_plan_event(LastCandidate + 32'(e), Class, Ports & ~32'h2, 1'b0, start + LateStart);
    frag = plan_fragment(1, LastCandidate + 32'(e), Class, bcid, rng.range(0, 24));
    frag.not_before = start;
  end
  window_settle();
  window_expect_run(LastCandidate + 5, 6, Ports, skip);
  hold = window_hold(1, LastCandidate + 5);
  $display("FIGURE window_run_start_hold %0d target>=%0d %s", hold, OrphanWait,
           hold >= OrphanWait ? "PASS" : "FAIL");
  if (hold < OrphanWait)
    tb_fail($sformatf("first header after the run start held %0d cycles", hold));
  window_expect(WindowStatOutOfWindow, 2, "OUT_OF_WINDOW_FRAGS");

  // Start the next run with a false first header on port 2, sent ahead of the others
  false_id = ThirdRun ^ (32'h1 << 26);
  note($sformatf("run start, port 2 opens with 0x%08h in place of 0x%08h", false_id, ThirdRun));
  window_run_start();
  start = cycle + 20;
  for (int e = 0; e < 12; e++) begin
    bcid = window_plan_event(ThirdRun + 32'(e), Class, Ports, 1'b0, start + 4);
    if (e == 0) begin
      false_bcid = bcid;
      frag = links[2].frags[links[2].frags.size()-1];
      window_corrupt_id(frag, false_id);
      frag.not_before = start;
    end
  end
  window_settle();
  void'(window_check_header_record(WindowRecordOutOfWindow, false_id, Class, 2, Ports, false_bcid));
  window_expect(WindowStatOutOfWindow, 3, "OUT_OF_WINDOW_FRAGS");
  window_expect_not_sent(false_id);
  window_expect_event(ThirdRun, 1'b1, 16'hB);
  window_check_timeout_record(ThirdRun, Ports, 2);
  skip.push_back(ThirdRun);
  window_expect_run(ThirdRun, 12, Ports, skip);

  // Start a run on one port, whose first header waits ORPHAN_WAIT and the next does not
  lone_port = rng.range(0, 3);
  note($sformatf("run start on port %0d alone, ORPHAN_WAIT %0d", lone_port, OrphanWait));
  cfg_write(RegPortEnable, 32'h1 << lone_port);
  wait_cycles(8);
  window_run_start();
  for (int e = 0; e < 6; e++) begin
    bcid = window_plan_event(LoneRun + 32'(e), Class, 32'h1 << lone_port, 1'b0, 0, 4);
  end
  window_settle();
  skip.delete();
  window_expect_run(LoneRun, 6, 32'h1 << lone_port, skip);
  hold = window_hold(lone_port, LoneRun);
  $display("FIGURE window_first_header_hold %0d target>=%0d %s", hold, OrphanWait,
           hold >= OrphanWait ? "PASS" : "FAIL");
  if (hold < OrphanWait) tb_fail($sformatf("first header held %0d cycles", hold));
  if (hold > OrphanWait + WindowHoldSlack) begin
    tb_fail($sformatf("first header held %0d cycles, run should start after %0d", hold, OrphanWait
            ));
  end
  hold = window_hold(lone_port, LoneRun + 1);
  note($sformatf("second header held %0d cycles", hold));
  if (hold >= WindowHoldSlack) tb_fail($sformatf("second header held %0d cycles", hold));
  window_expect(WindowStatOutOfWindow, 3, "OUT_OF_WINDOW_FRAGS");
  if (window_record_count(WindowRecordOutOfWindow) != 3) tb_fail("out-of-window records differ");
  window_expect_class(Class, WindowClassTimedOut, 1, "EVENTS_TIMED_OUT");
  window_expect_quiet_classes();
endtask

// Smallest and largest windows, steps of the window and one more, the reach of 2^30 and the
// wrap of the IDs
task automatic test_window_limits();
  localparam int unsigned Timeout = 800;
  localparam logic [31:0] Ports = 32'hF;
  localparam int Class = 0;
  bit [31:0] event_id;
  bit [31:0] beyond;
  bit [31:0] jumps[$];
  bit [31:0] empty[$];
  int bcids[$];
  int beyond_bcid;
  int seen_port;
  int events;
  int accepted[NumPorts];
  int dropped[NumPorts];

  window_setup(Ports, Timeout, WindowReset);
  window_expect(WindowRegister, WindowReset, "ID_WINDOW after reset");
  window_expect_status(1'b0, "the reset window");

  // Keep the ports in lock-step, because a window smaller than their drift drops real fragments
  window_spacing = 48;
  events = 0;

  // Step by one with a window of one, then by two
  cfg_write(WindowRegister, 32'd1);
  window_expect(WindowRegister, 32'd1, "ID_WINDOW");
  window_expect_status(1'b0, "a window of 1");
  note("window 1: steps of 1 from 0x100, one step of 2 to 0x10D");
  window_slot = cycle + 20;
  window_plan_slots(32'h100, 12, Class, Ports);
  jumps.push_back(32'h10D);
  bcids.push_back(window_plan_slot(32'h10D, Class, Ports));
  window_plan_slots(32'h10E, 6, Class, Ports);
  events += 19;
  window_settle();
  window_expect_run(32'h100, 12, Ports, empty);
  window_expect_run(32'h10E, 6, Ports, empty);

  // Step by exactly the largest window, then by one more
  cfg_write(WindowRegister, WindowLargest);
  window_expect(WindowRegister, WindowLargest, "ID_WINDOW");
  window_expect_status(1'b0, "a window of 2^29");
  note("window 2^29: a step of 2^29 from 0x113, then one of 2^29 + 1");
  window_slot = cycle + 20;
  window_plan_slots(32'h2000_0113, 3, Class, Ports);
  jumps.push_back(32'h4000_0116);
  bcids.push_back(window_plan_slot(32'h4000_0116, Class, Ports));
  window_plan_slots(32'h4000_0117, 3, Class, Ports);

  // Step by exactly 2^30, which another port confirms, then by 2^30 + 1, which none can
  note("steps of 2^30 to 0x80000119 and of 2^30 + 1 to 0xC000011D");
  jumps.push_back(32'h8000_0119);
  bcids.push_back(window_plan_slot(32'h8000_0119, Class, Ports));
  window_plan_slots(32'h8000_011A, 3, Class, Ports);
  beyond = 32'h8000_011C + WindowReach + 1;
  beyond_bcid = window_plan_slot(beyond, Class, Ports);
  window_plan_slots(32'h8000_011D, 3, Class, Ports);
  events += 14;
  window_settle();
  window_expect_run(32'h2000_0113, 3, Ports, empty);
  window_expect_run(32'h4000_0117, 3, Ports, empty);
  window_expect_run(32'h8000_011A, 6, Ports, empty);
  window_expect_not_sent(beyond);
  for (int p = 0; p < 4; p++) begin
    if (window_find_record(WindowRecordOutOfWindow, beyond, p) < 0) begin
      tb_fail($sformatf("%0d out-of-window records of 0x%08h, expected 4", p, beyond));
      break;
    end
    seen_port = window_check_header_record(WindowRecordOutOfWindow, beyond, Class, -1, Ports,
                                           beyond_bcid, p);
  end

  // Step exactly the window across the wrap of the IDs
  cfg_write(WindowRegister, 32'h100);
  window_run_start();
  note("window 0x100: from 0xFFFFFFF7 to 0x000000F7 across the wrap");
  window_slot = cycle + 20;
  window_plan_slots(32'hFFFF_FFF0, 8, Class, Ports);
  window_plan_slots(32'h0000_00F7, 5, Class, Ports);
  window_settle();
  window_expect_run(32'hFFFF_FFF0, 8, Ports, empty);
  window_expect_run(32'h0000_00F7, 5, Ports, empty);

  // Step one more than the window across the wrap
  window_run_start();
  note("window 0x100: from 0xFFFFFFE7 to 0x000000E8 across the wrap");
  window_slot = cycle + 20;
  window_plan_slots(32'hFFFF_FFE0, 8, Class, Ports);
  jumps.push_back(32'h0000_00E8);
  bcids.push_back(window_plan_slot(32'h0000_00E8, Class, Ports));
  window_plan_slots(32'h0000_00E9, 4, Class, Ports);
  events += 26;
  window_settle();
  window_expect_run(32'hFFFF_FFE0, 8, Ports, empty);
  window_expect_run(32'h0000_00E9, 4, Ports, empty);

  // Check each confirmed jump: one header out of window, the event forwarded without its port
  window_expect(WindowStatOutOfWindow, jumps.size() + 4, "OUT_OF_WINDOW_FRAGS");
  if (window_record_count(WindowRecordOutOfWindow) != jumps.size() + 4) begin
    tb_fail($sformatf(
            "%0d out-of-window records, expected %0d",
            window_record_count(
                WindowRecordOutOfWindow
            ),
            jumps.size() + 4
            ));
  end
  foreach (jumps[j]) begin
    seen_port =
        window_check_header_record(WindowRecordOutOfWindow, jumps[j], Class, -1, Ports, bcids[j]);
    if (seen_port < 0) continue;
    window_expect_event(jumps[j], 1'b1, Ports[15:0] & ~(16'h1 << seen_port));
    window_check_timeout_record(jumps[j], Ports, seen_port);
  end
  window_expect_class(Class, WindowClassTimedOut, jumps.size(), "EVENTS_TIMED_OUT");

  // Values outside 1 to 2^29 make the configuration invalid
  cfg_write(WindowRegister, 32'd0);
  window_expect(WindowRegister, 32'd0, "ID_WINDOW");
  window_expect_status(1'b1, "a window of 0");
  cfg_write(WindowRegister, WindowLargest + 1);
  window_expect(WindowRegister, WindowLargest + 1, "ID_WINDOW");
  window_expect_status(1'b1, "a window of 2^29 + 1");
  cfg_write(WindowRegister, WindowReach);
  window_expect(WindowRegister, WindowReach, "ID_WINDOW");
  window_expect_status(1'b1, "a window of 2^30");
  cfg_write(WindowRegister, 32'hFFFF_FFFF);
  window_expect(WindowRegister, 32'h7FFF_FFFF, "ID_WINDOW after writing all ones");
  window_expect_status(1'b1, "a window of 2^31 - 1");
  cfg_write(WindowRegister, WindowReset);
  window_expect_status(1'b0, "the window back at its reset value");

  // Build two events with the valid window again
  window_slot = cycle + 20;
  window_plan_slots(32'h200, 2, Class, Ports);
  events += 2;
  window_settle();
  window_expect_run(32'h200, 2, Ports, empty);

  // Check the port counts: every port lost its header beyond the reach and its jump headers
  foreach (accepted[p]) begin
    accepted[p] = Ports[p] ? events : 0;
    dropped[p]  = Ports[p] ? 1 : 0;
  end
  window_count_ports(WindowRecordOutOfWindow, jumps, dropped);
  foreach (accepted[p]) if (Ports[p]) accepted[p] -= dropped[p] - 1;
  window_expect_ports(Ports, accepted, dropped);
  window_expect_quiet_classes();
endtask

// Trigger-driven mode: a header far ahead with no accept becomes an orphan and moves nothing
task automatic test_window_trigger();
  localparam int unsigned Timeout = 3000;
  localparam logic [31:0] Ports = 32'hF;
  localparam int unsigned OrphanWait = 400;
  localparam int unsigned Events = 20;
  localparam int unsigned FarIndex = 5;
  localparam int FarPort = 1;
  localparam int FarClass = 1;
  localparam bit [31:0] FirstId = 32'h0000_2000;
  localparam bit [31:0] FarId = 32'h6000_2011;
  localparam bit [31:0] ProbeId = 32'h0000_2005;
  int bcid;
  int far_bcid;
  int accepted[NumPorts];
  int dropped[NumPorts];
  longint hold;
  tb_frag frag;

  // Step the accepted IDs by two under a window of one, which trigger-driven mode ignores
  window_setup(Ports, Timeout, 32'd1, 1'b1);
  cfg_write(RegOrphanWait, OrphanWait);
  wait_cycles(8);
  note($sformatf(
       "trigger-driven, port %0d sends 0x%08h with no accept after event %0d",
       FarPort,
       FarId,
       FarIndex
       ));
  for (int e = 0; e < int'(Events); e++) begin
    bcid = window_plan_event(FirstId + 32'(2 * e), 0, Ports, 1'b1);
    if (e == int'(FarIndex)) begin
      far_bcid = rng.range(0, int'(BcidMaxReset));
      frag = plan_fragment(FarPort, FarId, FarClass, far_bcid, 6);
    end
  end
  window_settle();

  // Check the orphan and its hold
  void'(window_check_header_record(WindowRecordOrphan, FarId, FarClass, FarPort, Ports, far_bcid));
  if (window_record_count(WindowRecordOrphan) != 1) tb_fail("orphan records differ from one");
  if (window_record_count(WindowRecordOutOfWindow) != 0) tb_fail("out-of-window record made");
  window_expect(WindowStatOutOfWindow, 0, "OUT_OF_WINDOW_FRAGS");
  hold = window_hold(FarPort, FarId);
  $display("FIGURE window_orphan_hold %0d target>=%0d %s", hold, OrphanWait,
           hold >= OrphanWait ? "PASS" : "FAIL");
  if (hold < OrphanWait) tb_fail($sformatf("far header held %0d cycles", hold));
  window_expect_not_sent(FarId);
  for (int e = 0; e < int'(Events); e++) window_expect_event(FirstId + 32'(2 * e), 1'b0, 16'hF);

  // An older accept is still rejected, so the class kept its newest accepted ID
  note($sformatf("accept 0x%08h, older than the newest accepted ID", ProbeId));
  bcid = rng.range(0, int'(BcidMaxReset));
  void'(add_accept(ProbeId, 0, bcid));
  window_settle();
  if (window_find_record(WindowRecordRejected, ProbeId) < 0) begin
    tb_fail($sformatf("accept 0x%08h was not rejected", ProbeId));
  end
  window_expect_not_sent(ProbeId);

  foreach (accepted[p]) begin
    accepted[p] = Ports[p] ? Events : 0;
    dropped[p]  = 0;
  end
  dropped[FarPort] = 1;
  window_expect_class(0, WindowClassSent, Events, "EVENTS_SENT");
  window_expect_class(0, WindowClassTimedOut, 0, "EVENTS_TIMED_OUT");
  window_expect_quiet_classes(1, 1);
  window_expect_ports(Ports, accepted, dropped);
endtask

// Headers of a port that its class does not expect, or that is disabled, leave the newest ID
task automatic test_window_dropped();
  localparam int unsigned Timeout = 800;
  localparam logic [31:0] Window = 32'd256;
  localparam logic [31:0] Ports = 32'h7;
  localparam int ProbePort = 3;
  localparam int Class = 0;
  bit [31:0] first;
  bit [31:0] probe;
  bit [31:0] jump;
  bit [31:0] probes[$];
  bit [31:0] jumps[$];
  bit [31:0] empty[$];
  int bcids[$];
  int seen_port;
  int events;
  int accepted[NumPorts];
  int dropped[NumPorts];

  window_setup(32'hF, Timeout, Window);
  set_class(Class, class_ctrl(1, 0, PolicyModulo, 1), Ports, Timeout);
  wait_cycles(8);
  window_spacing = 48;
  events = 0;
  first = 32'h0000_1000;
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      cfg_write(RegPortEnable, Ports);
      wait_cycles(8);
    end
    probe = first + 7 + Window;
    jump  = probe + 5;
    if (phase == 0) begin
      note($sformatf("port %0d, not expected by class %0d, sends 0x%08h", ProbePort, Class, probe));
    end else begin
      note($sformatf("port %0d, disabled, sends 0x%08h", ProbePort, probe));
    end

    // Send a run, the probe one window ahead, then an ID 5 past the probe
    window_slot = cycle + 20;
    window_plan_slots(first, 8, Class, Ports);
    void'(window_plan_slot(probe, Class, 32'h1 << ProbePort));
    probes.push_back(probe);
    jumps.push_back(jump);
    bcids.push_back(window_plan_slot(jump, Class, Ports));
    window_plan_slots(jump + 1, 4, Class, Ports);
    events += 13;
    window_settle();
    window_expect_run(first, 8, Ports, empty);
    window_expect_run(jump + 1, 4, Ports, empty);
    first = jump + 5;
  end

  // Check that each ID past the probe was beyond the window from the run before it
  window_expect(WindowStatOutOfWindow, jumps.size(), "OUT_OF_WINDOW_FRAGS");
  if (window_record_count(WindowRecordOutOfWindow) != jumps.size()) begin
    tb_fail($sformatf(
            "%0d out-of-window records, expected %0d",
            window_record_count(
                WindowRecordOutOfWindow
            ),
            jumps.size()
            ));
  end
  foreach (accepted[p]) begin
    accepted[p] = Ports[p] ? events : 0;
    dropped[p]  = 0;
  end
  dropped[ProbePort] = probes.size();
  foreach (jumps[j]) begin
    window_expect_not_sent(probes[j]);
    seen_port =
        window_check_header_record(WindowRecordOutOfWindow, jumps[j], Class, -1, Ports, bcids[j]);
    if (seen_port < 0) continue;
    accepted[seen_port]--;
    dropped[seen_port]++;
    window_expect_event(jumps[j], 1'b1, Ports[15:0] & ~(16'h1 << seen_port));
    window_check_timeout_record(jumps[j], Ports, seen_port);
  end
  window_expect_class(Class, WindowClassTimedOut, jumps.size(), "EVENTS_TIMED_OUT");
  window_expect_quiet_classes();
  window_expect_ports(32'hF, accepted, dropped);
endtask

// Two headers beyond the window in the same cycle, one port a fragment behind the other
task automatic test_window_meet();
  localparam int unsigned Timeout = 800;
  localparam logic [31:0] Window = 32'd4096;
  localparam logic [31:0] Ports = 32'h3;
  localparam int unsigned Rounds = 4;
  localparam int Class = 0;
  bit [31:0] first;
  bit [31:0] jump;
  bit [31:0] empty[$];
  int lead;
  int other;
  int index;
  int bcid;
  int jump_bcid;
  int timed_out;
  int sent;
  int accepted[NumPorts];
  int dropped[NumPorts];
  tb_frag frag;

  window_setup(Ports, Timeout, Window);
  window_spacing = 48;
  first = 32'h0004_0000;
  foreach (accepted[p]) begin
    accepted[p] = 0;
    dropped[p]  = 0;
  end
  timed_out = 0;
  sent = 0;
  for (int round = 0; round < int'(Rounds); round++) begin
    lead  = round % 2;
    other = 1 - lead;
    jump  = first + 3 + Window + 10;
    note($sformatf("port %0d sends 0x%08h while port %0d sends 0x%08h", lead, jump, other, jump + 1
         ));

    // Send a run, then the jump with the other port's first fragment lost
    window_slot = cycle + 20;
    window_plan_slots(first, 4, Class, Ports);
    jump_bcid = window_plan_event(jump, Class, 32'h1 << lead, 1'b0, window_slot);
    bcid = window_plan_event(jump + 1, Class, 32'h1 << other, 1'b0, window_slot);
    frag = plan_fragment(lead, jump + 1, Class, bcid, rng.range(0, 8));
    frag.not_before = window_slot + window_spacing;
    window_slot += 2 * window_spacing;
    window_plan_slots(jump + 2, 3, Class, Ports);
    window_settle();
    window_expect_run(first, 4, Ports, empty);
    window_expect_run(jump + 2, 3, Ports, empty);
    accepted[lead] += 9;
    accepted[other] += 8;
    sent += 7;

    // Check the outcome of whichever header was judged first
    index = window_find_record(WindowRecordOutOfWindow, jump);
    if (index >= 0 && int'(window_records[index].type_word[11:8]) == lead && window_find_record(
            WindowRecordOutOfWindow, jump + 1
        ) < 0) begin
      note("the lower ID was judged first and the higher one confirmed it");
      void'(window_check_header_record(
          WindowRecordOutOfWindow, jump, Class, lead, Ports, jump_bcid
      ));
      window_expect_not_sent(jump);
      window_expect_event(jump + 1, 1'b0, Ports[15:0]);
      accepted[lead]--;
      dropped[lead]++;
      sent += 1;
    end else if (index < 0 && window_find_record(WindowRecordOutOfWindow, jump + 1) >= 0) begin
      note("the higher ID was judged first and the lower one confirmed it");
      void'(window_check_header_record(
          WindowRecordOutOfWindow, jump + 1, Class, other, Ports, bcid
      ));
      window_expect_event(jump, 1'b1, 16'h1 << lead);
      window_expect_event(jump + 1, 1'b1, 16'h1 << lead);
      window_check_timeout_record(jump, Ports, other);
      window_check_timeout_record(jump + 1, Ports, other);
      accepted[other]--;
      dropped[other]++;
      timed_out += 2;
      sent += 2;
    end else begin
      tb_fail($sformatf("out-of-window records of 0x%08h and the next ID fit neither order", jump));
    end
    first = jump + 5;
  end
  window_expect(WindowStatOutOfWindow, Rounds, "OUT_OF_WINDOW_FRAGS");
  window_expect_class(Class, WindowClassTimedOut, timed_out, "EVENTS_TIMED_OUT");
  window_expect_class(Class, WindowClassSent, sent, "EVENTS_SENT");
  window_expect_quiet_classes();
  window_expect_ports(Ports, accepted, dropped);
endtask
