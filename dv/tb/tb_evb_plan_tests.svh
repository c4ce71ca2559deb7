// Test plan cases

localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h010;
localparam logic [ApbAddrW-1:0] AddrBusyStatus = 12'h014;
localparam logic [ApbAddrW-1:0] AddrCamUsed = 12'h020;
localparam logic [ApbAddrW-1:0] AddrXoffCells = 12'h114;
localparam logic [ApbAddrW-1:0] AddrXonCells = 12'h118;
localparam logic [ApbAddrW-1:0] AddrBusyMinTime = 12'h120;
localparam logic [ApbAddrW-1:0] AddrHandlesXoff = 12'h124;
localparam logic [ApbAddrW-1:0] AddrHandlesXon = 12'h128;
localparam logic [ApbAddrW-1:0] AddrCamXoff = 12'h12C;
localparam logic [ApbAddrW-1:0] AddrRecordsLost = 12'h590;
localparam logic [ApbAddrW-1:0] AddrUnmapped = 12'h02C;
localparam int unsigned CtrlBusyForceBit = 1;
localparam int unsigned IrqRecordBit = 4;
localparam int unsigned IrqRecordLostBit = 5;
localparam int unsigned CauseSpace = 0;
localparam int unsigned CauseHandles = 1;
localparam int unsigned CauseTable = 2;
localparam int unsigned CauseTrigger = 3;
localparam int unsigned CauseRecords = 4;
localparam int unsigned CauseForce = 5;
localparam int unsigned RecordOrphan = 4;
localparam int unsigned ClassStatOpened = 'h00;
localparam int unsigned ClassStatSent = 'h04;
localparam int unsigned ClassStatTimedOut = 'h08;
localparam int unsigned ClassStatRefused = 'h0C;
localparam int unsigned ClassStatOrphans = 'h14;
localparam int unsigned ClassStatRejected = 'h1C;
localparam int unsigned PortStatDropped = 'h04;

// Cells an event output may have read, and so freed, while it is stalled
localparam int unsigned OutputReadAhead = 8;

// Events seen at the outputs, taken from their header beats
int plan_sent[bit [31:0]];
bit plan_partial[bit [31:0]];
logic [15:0] plan_received[bit [31:0]];
int plan_dest[bit [31:0]];
bit plan_in_event[NumDests];

// BUSY and input stall monitors
bit busy_watch = 1'b0;
int busy_min_time;
longint busy_rise;
bit busy_previous;
longint cause_cycles[NumBusyCauses];
bit trigger_watch = 1'b0;
int trigger_mismatch_run;
bit stall_watch = 1'b0;
int stall_run[NumPorts];
int stall_run_max;

always @(posedge clk) begin
  bit [31:0] event_id;
  if (!rst_n) begin
    foreach (plan_in_event[d]) plan_in_event[d] = 1'b0;
    foreach (cause_cycles[k]) cause_cycles[k] = 0;
    busy_rise = -1;
    busy_previous = 1'b1;
    trigger_mismatch_run = 0;
  end else begin
    // Record each event from its header beat
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (!plan_in_event[d]) begin
          event_id = evt_tdata[d][63:32];
          if (plan_sent.exists(event_id)) plan_sent[event_id]++;
          else plan_sent[event_id] = 1;
          plan_received[event_id] = evt_tdata[d][111:96];
          plan_partial[event_id] = evt_tdata[d][132];
          plan_dest[event_id] = int'(evt_tdata[d][3:2]);
        end
        plan_in_event[d] = !evt_tlast[d];
      end
    end

    // Count the cycles of each BUSY cause after the reset window
    if (edges_since_release > 2) begin
      for (int k = 0; k < NumBusyCauses; k++) if (busy_cause[k]) cause_cycles[k]++;
    end

    // Check the minimum BUSY time at each fall
    if (edges_since_release > 2) begin
      if (busy && !busy_previous) busy_rise = cycle;
      if (!busy && busy_previous && busy_watch && busy_rise >= 0 &&
          cycle - busy_rise < longint'(busy_min_time)) begin
        tb_fail(
            $sformatf(
            "busy_o fell %0d cycles after it rose, minimum %0d", cycle - busy_rise, busy_min_time));
      end
      busy_previous = busy;
    end

    // Check that the FIFO-full cause follows trig_tready
    if (trigger_watch && busy_cause[CauseTrigger] == trig_tready) begin
      trigger_mismatch_run++;
      if (trigger_mismatch_run == 3) begin
        tb_fail($sformatf(
                "busy cause 3 is %0b while trig_tready is %0b for 3 cycles",
                busy_cause[CauseTrigger],
                trig_tready
                ));
      end
    end else begin
      trigger_mismatch_run = 0;
    end

    // Track the longest input stall
    for (int p = 0; p < NumPorts; p++) begin
      if (stall_watch && frag_tvalid[p] && !frag_tready[p]) begin
        stall_run[p]++;
        if (stall_run[p] > stall_run_max) stall_run_max = stall_run[p];
      end else begin
        stall_run[p] = 0;
      end
    end
  end
end

// Check one event: sent once, with the partial flag and the ports expected
function automatic void plan_expect_sent(bit [31:0] event_id, bit partial, logic [15:0] received);
  if (!plan_sent.exists(event_id)) begin
    tb_fail($sformatf("event 0x%08h was not sent", event_id));
  end else if (plan_sent[event_id] != 1) begin
    tb_fail($sformatf("event 0x%08h was sent %0d times", event_id, plan_sent[event_id]));
  end else if (plan_partial[event_id] != partial || plan_received[event_id] != received) begin
    tb_fail($sformatf(
            "event 0x%08h sent with partial %0b and ports %04h, expected %0b and %04h",
            event_id,
            plan_partial[event_id],
            plan_received[event_id],
            partial,
            received
            ));
  end
endfunction

function automatic void plan_expect_not_sent(bit [31:0] event_id);
  if (plan_sent.exists(event_id)) tb_fail($sformatf("event 0x%08h was sent", event_id));
endfunction

// Read a register and compare it with an expected value
task automatic plan_read_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                                input string name);
  logic [31:0] value;
  reg_read(addr, value);
  if (value != expected) begin
    tb_fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, addr, value, expected));
  end else begin
    note($sformatf("%s = 0x%08h as expected", name, value));
  end
endtask

// Check a register against a range of values the specification allows
task automatic plan_read_range(input logic [ApbAddrW-1:0] addr, input logic [31:0] lowest,
                               input logic [31:0] highest, input string name);
  logic [31:0] value;
  reg_read(addr, value);
  if ((value < lowest) || (value > highest)) begin
    tb_fail($sformatf("%s (0x%03h) reads %0d, expected %0d to %0d", name, addr, value, lowest,
                      highest));
  end else begin
    note($sformatf("%s = %0d, within %0d to %0d", name, value, lowest, highest));
  end
endtask

task automatic plan_port_dropped(output longint total);
  logic [31:0] value;
  total = 0;
  for (int p = 0; p < NumPorts; p++) begin
    read_port_stat(p, PortStatDropped, value);
    total += value;
  end
endtask

// Reset with no register access in flight and no traffic planned
task automatic plan_reset();
  err_poll_enable = 1'b0;
  apb_lock();
  foreach (links[p]) links[p].frags.delete();
  accept_queue.delete();
  last_accept_cycle = -1000;
  apply_reset(5);
  apb_locked = 1'b0;
  err_poll_enable = 1'b1;
endtask

// Stall every destination until further notice
function automatic void plan_stall_outputs();
  foreach (stall_from[d]) begin
    stall_from[d]  = cycle;
    stall_until[d] = 64'h7FFF_FFFF_FFFF;
  end
endfunction

function automatic void plan_release_outputs();
  foreach (stall_until[d]) stall_until[d] = cycle;
endfunction

// Check the FIFO-full, table and handle causes against the registers when they are steady
task automatic plan_check_handles(bit rising, output logic [31:0] free);
  logic [31:0] again;
  logic [31:0] causes;
  int xoff;
  int xon;
  xoff = int'(NumHandles / 8);
  xon  = int'(NumHandles / 4);
  reg_read(RegFreeHandles, free);
  reg_read(AddrBusyStatus, causes);
  reg_read(RegFreeHandles, again);
  if (free != again) return;

  // Stay four handles clear of each threshold
  if (!rising && int'(free) >= xoff + 4 && causes[CauseHandles])
    tb_fail($sformatf("handles-low cause set with %0d handles free", free));
  if (int'(free) <= xoff - 4 && !causes[CauseHandles])
    tb_fail($sformatf("handles-low cause clear with %0d handles free", free));
  if (rising && int'(free) <= xon - 4 && !causes[CauseHandles])
    tb_fail($sformatf("handles-low cause released at %0d handles free, XON %0d", free, xon));
  if (int'(free) >= xon + 4 && causes[CauseHandles])
    tb_fail($sformatf("handles-low cause still set with %0d handles free", free));
endtask

// Error queue past full, with the lost count, its BUSY cause and the interrupt
task automatic test_err_queue_full();
  localparam int unsigned OpenId = 1000;
  localparam int unsigned FirstOrphans = ErrorQueueDepth + 6;
  localparam int unsigned LaterOrphans = 3;
  int orphans;
  int index;
  int popped;
  bit err;
  bit seen_id[int];
  longint last_stamp;
  longint dropped;
  logic [31:0] value;
  logic [31:0] words[4];
  tb_frag frag;

  // Open one event by an accept and keep it open
  note("trigger-driven: accept 1000 opens an event that stays open");
  err_poll_enable = 1'b0;
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 1_000_000);
  plan_read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE after reset");
  wait_cycles(8);
  index = add_accept(32'(OpenId), 0, 5);
  wait_active = 1'b1;
  while (!accept_sent.exists(index)) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(40);

  // Send older IDs that no accept opened, one orphan record each
  note($sformatf("%0d orphan fragments with the error queue unread", FirstOrphans));
  for (int k = 0; k < int'(FirstOrphans); k++) begin
    frag = plan_fragment(k % NumPorts, 32'(1 + k), 0, 3, k % 5);
  end
  wait_links_idle();
  wait_cycles(200);
  plan_read_expect(RegErrCount, ErrorQueueDepth, "ERR_COUNT with the queue full");
  plan_read_expect(AddrRecordsLost, FirstOrphans - ErrorQueueDepth, "ERR_RECORDS_LOST");
  reg_read(AddrBusyStatus, value);
  if (!value[CauseRecords])
    tb_fail($sformatf("BUSY_STATUS 0x%02h lacks the error-queue cause", value));
  if (!busy_cause[CauseRecords] || !busy)
    tb_fail($sformatf("busy_o %0b, busy_cause_o 0x%02h with the queue full", busy, busy_cause));

  // Check that the interrupt follows IRQ_STATUS and IRQ_ENABLE
  reg_read(RegIrqStatus, value);
  if (!value[IrqRecordBit] || !value[IrqRecordLostBit])
    tb_fail($sformatf("IRQ_STATUS 0x%02h lacks ERR_RECORD or ERR_RECORD_LOST", value));
  if (irq) tb_fail("irq_o high with IRQ_ENABLE zero");
  cfg_write(AddrIrqEnable, 32'h1 << IrqRecordLostBit);
  wait_cycles(3);
  if (!irq) tb_fail("irq_o low with ERR_RECORD_LOST pending and enabled");
  cfg_write(RegIrqStatus, 32'h1 << IrqRecordLostBit);
  wait_cycles(3);
  if (irq) tb_fail("irq_o high after ERR_RECORD_LOST was cleared");
  reg_read(RegIrqStatus, value);
  if (value[IrqRecordLostBit] || !value[IrqRecordBit])
    tb_fail($sformatf("IRQ_STATUS 0x%02h after clearing ERR_RECORD_LOST", value));
  cfg_write(RegIrqStatus, 32'h1 << IrqRecordBit);
  reg_read(RegIrqStatus, value);
  if (!value[IrqRecordBit]) tb_fail("ERR_RECORD cleared by a write while records wait");
  cfg_write(AddrIrqEnable, 32'h1 << IrqRecordBit);
  wait_cycles(3);
  if (!irq) tb_fail("irq_o low with records queued and ERR_RECORD enabled");

  // Pop one record, then fill the queue again
  note("one pop, then more orphans");
  reg_write(RegErrPop, 32'h1, err);
  wait_cycles(4);
  if (busy_cause[CauseRecords]) tb_fail("error-queue cause still set with 63 records");
  plan_read_expect(RegErrCount, ErrorQueueDepth - 1, "ERR_COUNT after one pop");
  for (int k = 0; k < int'(LaterOrphans); k++) begin
    frag = plan_fragment(k, 32'(500 + k), 0, 4, 2);
  end
  wait_links_idle();
  wait_cycles(200);
  plan_read_expect(RegErrCount, ErrorQueueDepth, "ERR_COUNT full again");
  plan_read_expect(AddrRecordsLost, FirstOrphans + LaterOrphans - ErrorQueueDepth - 1,
                   "ERR_RECORDS_LOST after the second burst");

  // Empty the queue and check each record
  note("emptying the queue");
  popped = 0;
  last_stamp = -1;
  forever begin
    reg_read(RegErrCount, value);
    if (value == 0) break;
    for (int k = 0; k < 4; k++) reg_read(RegErrHead + ApbAddrW'(4 * k), words[k]);
    reg_write(RegErrPop, 32'h1, err);
    popped++;
    if (words[0][3:0] != RecordOrphan || words[0][5:4] != 0) begin
      tb_fail($sformatf(
              "record %0d word 0 is 0x%08h, expected an orphan of class 0", popped, words[0]));
    end
    if (!(words[1] >= 1 && words[1] <= FirstOrphans) && !(words[1] >= 500 && words[1] < 503)) begin
      tb_fail($sformatf("record %0d names event 0x%08h, which no orphan carried", popped, words[1]
              ));
    end else if (seen_id.exists(int'(words[1]))) begin
      tb_fail($sformatf("record %0d repeats event %0d", popped, words[1]));
    end else begin
      seen_id[int'(words[1])] = 1'b1;
      if (words[1] <= FirstOrphans && int'(words[0][11:8]) != int'(words[1] - 1) % NumPorts)
        tb_fail($sformatf("orphan record of event %0d names port %0d", words[1], words[0][11:8]));
    end
    if (longint'(words[3]) < last_stamp) tb_fail("records out of time order");
    last_stamp = longint'(words[3]);
    if (popped > int'(ErrorQueueDepth)) break;
  end
  if (popped != int'(ErrorQueueDepth))
    tb_fail($sformatf("%0d records popped, expected %0d", popped, ErrorQueueDepth));
  plan_read_expect(RegErrHead, 32'h0, "ERR_HEAD0 with the queue empty");
  reg_read(RegIrqStatus, value);
  if (value[IrqRecordBit]) tb_fail("ERR_RECORD still set with the queue empty");
  wait_cycles(3);
  if (irq) tb_fail("irq_o high with the queue empty");

  // Check the counts of the orphans
  orphans = int'(FirstOrphans + LaterOrphans);
  read_class_stat(0, ClassStatOrphans, value);
  if (value != orphans) tb_fail($sformatf("ORPHAN_FRAGS reads %0d, expected %0d", value, orphans));
  plan_port_dropped(dropped);
  if (dropped != orphans)
    tb_fail($sformatf("FRAGS_DROPPED adds to %0d, expected %0d", dropped, orphans));

  // Reset before the finish, because the model keeps no lost records
  note("reset, then ordinary traffic");
  plan_reset();
  for (int e = 0; e < 4; e++) plan_event(32'(20 + e), 0, AllPorts, 0, 24, random_bcid());
endtask

// BUSY causes against the registers, the minimum time and the busy-time counters
task automatic test_busy_causes();
  localparam int unsigned MinTime = 200;
  localparam int unsigned CamXoff = 3;
  localparam int unsigned SetAccepts = 20;
  localparam bit [31:0] SetBase = 32'h0100_0000;
  localparam bit [31:0] HandleBase = 32'h0200_0000;
  int handle_events;
  int index;
  int bcid;
  int indices[$];
  longint start;
  longint fall;
  bit pressure_seen;
  bit fifo_full_seen;
  logic [31:0] value;
  logic [31:0] cam_used;
  logic [31:0] causes;
  logic [31:0] free;

  handle_events = int'(NumHandles) - int'(NumHandles) / 16;
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 1_000_000, 1);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);
  cfg_write(AddrBusyMinTime, MinTime);
  cfg_write(AddrCamXoff, CamXoff);
  cfg_write(RegOrphanWait, 32'hFFFF);
  busy_min_time = int'(MinTime);
  trig_ignore_busy = 1'b1;
  wait_cycles(MinTime + 20);
  busy_watch = 1'b1;
  trigger_watch = 1'b1;

  // Force BUSY for one write, then release it
  note("software force");
  if (busy || busy_cause != '0)
    tb_fail($sformatf("busy_o %0b, causes 0x%02h when idle", busy, busy_cause));
  cfg_write(RegCtrl, 32'h1 << CtrlBusyForceBit);
  reg_read(AddrBusyStatus, value);
  if (value != (32'h1 << CauseForce)) tb_fail($sformatf("BUSY_STATUS 0x%02h under force", value));
  if (!busy || !busy_cause[CauseForce]) tb_fail("busy_o or cause 5 low under force");
  reg_read(RegStatus, value);
  if (!value[2]) tb_fail("STATUS.BUSY low under force");
  cfg_write(RegCtrl, 32'h0);
  start = cycle;
  wait_active = 1'b1;
  while (busy && cycle < start + MinTime + 50) @(posedge clk);
  wait_active = 1'b0;
  fall = cycle;
  note($sformatf("busy_o fell %0d cycles after it rose", fall - busy_rise));
  if (busy) tb_fail("busy_o still high well past the minimum time");
  if (fall > busy_rise + MinTime + 20 && fall > start + 20)
    tb_fail($sformatf("busy_o held %0d cycles, minimum %0d", fall - busy_rise, MinTime));

  // Spill accepts 128 IDs apart from one table set into the overflow entries
  note($sformatf("%0d accepts 128 IDs apart", SetAccepts));
  pressure_seen  = 1'b0;
  fifo_full_seen = 1'b0;
  for (int k = 0; k < int'(SetAccepts); k++) begin
    bcid = random_bcid();
    indices.push_back(add_accept(SetBase + 32'(128 * k), 0, bcid));
  end
  wait_active = 1'b1;
  while (accept_queue.size() > 0 && !(trig_tvalid && !trig_tready)) @(posedge clk);
  wait_active = 1'b0;
  wait_cycles(100);
  reg_read(AddrCamUsed, cam_used);
  reg_read(AddrBusyStatus, causes);
  reg_read(AddrCamUsed, value);
  note($sformatf(
       "CAM_USED %0d, BUSY_STATUS 0x%02h, trig_tready %0b, %0d accepts not sent",
       cam_used,
       causes,
       trig_tready,
       accept_queue.size()
       ));
  if (cam_used == value) begin
    if (causes[CauseTable] != (cam_used > CamXoff))
      tb_fail($sformatf(
              "table cause %0b with CAM_USED %0d and CAM_XOFF %0d",
              causes[CauseTable],
              cam_used,
              CamXoff
              ));
    pressure_seen = cam_used > CamXoff;
  end
  fifo_full_seen = !trig_tready;
  if (causes[CauseTrigger] != !trig_tready)
    tb_fail($sformatf("FIFO cause %0b with trig_tready %0b", causes[CauseTrigger], trig_tready));
  if (!pressure_seen) tb_fail("table pressure was not reached");
  if (!fifo_full_seen) tb_fail("the trigger FIFO did not fill");

  // Complete every event, which frees the set
  note("fragments for the spilled events");
  for (int k = 0; k < int'(SetAccepts); k++) begin
    plan_event(SetBase + 32'(128 * k), 0, AllPorts, 0, 8, 7, indices[k]);
  end
  wait_drained();
  reg_read(AddrBusyStatus, value);
  if (value != 0) tb_fail($sformatf("BUSY_STATUS 0x%02h once drained", value));
  for (int k = 0; k < int'(SetAccepts); k++)
    plan_expect_sent(SetBase + 32'(128 * k), 1'b0, 16'(AllPorts));

  // Open most handles by accepts alone
  note($sformatf("%0d accepts with no fragments", handle_events));
  indices.delete();
  for (int k = 0; k < handle_events; k++) indices.push_back(add_accept(HandleBase + 32'(k), 0, 9));
  wait_active = 1'b1;
  while (accept_queue.size() > 0) begin
    plan_check_handles(1'b0, free);
    wait_cycles(40);
  end
  wait_active = 1'b0;
  wait_cycles(200);
  plan_check_handles(1'b0, free);
  note($sformatf("%0d handles free after the accepts", free));
  if (int'(free) > int'(NumHandles) / 8 - 4) tb_fail("too few handles in use to reach the cause");

  // Complete the events and watch the cause release
  note("fragments for every open event");
  for (int k = 0; k < handle_events; k++)
    plan_event(HandleBase + 32'(k), 0, AllPorts, 0, 0, 9, indices[k]);
  wait_active = 1'b1;
  while (!links_idle()) begin
    plan_check_handles(1'b1, free);
    wait_cycles(40);
  end
  wait_active = 1'b0;
  wait_drained();
  plan_check_handles(1'b1, free);
  wait_cycles(MinTime + 20);
  if (busy) tb_fail("busy_o high once drained");

  // Compare the busy-time counters with the cycles seen at busy_cause_o
  for (int k = 0; k < int'(NumBusyCauses); k++) begin
    reg_read(RegBusyTimeBase + ApbAddrW'(4 * k), value);
    note($sformatf("BUSY_TIME %0d = %0d, %0d cycles seen", k, value, cause_cycles[k]));
    if (longint'(value) > cause_cycles[k] + 4 || longint'(value) + 4 < cause_cycles[k])
      tb_fail($sformatf(
              "BUSY_TIME %0d reads %0d, cause seen for %0d cycles", k, value, cause_cycles[k]));
  end
  busy_watch = 1'b0;
  trigger_watch = 1'b0;
  trig_ignore_busy = 1'b0;
endtask

// Admitted events fill the buffer while every output is stalled
task automatic test_space_no_stall();
  localparam int unsigned StallLimit = 64;
  int unsigned share;
  int unsigned words;
  int admitted;
  int events;
  logic [31:0] value;
  longint refused_id;
  longint held_until;
  real duty;
  bit check_cells;

  // Size the share so that 32 events fill the buffer (64 cells at the full
  // build). The stalled outputs can free up to eight cells each, so an event
  // must be larger than that for the one beyond the buffer to be held.
  share = NumCells / (NumPorts * 32);
  while (share * NumPorts <= OutputReadAhead * NumDests) share *= 2;
  words = share * CellWords;
  admitted = int'(NumCells) / (int'(share) * NumPorts) - 2;
  events = admitted + 3;
  refused_id = 600 + events - 1;
  check_cells = $test$plusargs("check_cells");
  note($sformatf("%0d events of %0d-cell fragments, outputs stalled", admitted, share));
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 1_000_000, share, NumCells);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);
  cfg_write(AddrXoffCells, 4 * share * NumPorts);
  cfg_write(RegHeadroomCells, 0);
  cfg_write(AddrXonCells, 8 * share * NumPorts);
  wait_cycles(8);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid]) tb_fail("configuration reads invalid");
  plan_stall_outputs();

  // Send the events that fit and watch the inputs
  stall_run_max = 0;
  stall_watch = 1'b1;
  duty_cycles = 0;
  duty_ready = 0;
  duty_enable = 1'b1;
  for (int e = 0; e < admitted; e++)
    plan_event(32'(600 + e), 0, AllPorts, words, words, random_bcid());
  wait_links_idle();
  stall_watch = 1'b0;
  duty_enable = 1'b0;
  duty = real'(duty_ready) / real'(duty_cycles * NumPorts);
  note($sformatf(
       "inputs done with no beat out, longest stall %0d cycles, tready duty %0.4f",
       stall_run_max,
       duty
       ));
  if (events_out != 0) tb_fail("an event left while every output was stalled");
  if (stall_run_max > int'(StallLimit))
    tb_fail($sformatf("an admitted fragment waited %0d cycles, limit %0d", stall_run_max, StallLimit
            ));
  wait_cycles(200);
  if (check_cells)
    plan_read_range(RegFreeCells, NumCells - admitted * NumPorts * share,
                    NumCells - admitted * NumPorts * share + OutputReadAhead * NumDests,
                    "FREE_CELLS with the buffer filled");
  reg_read(AddrBusyStatus, value);
  if (!value[CauseSpace]) tb_fail($sformatf("BUSY_STATUS 0x%02h lacks the space cause", value));

  // Two more events fit and the last one must wait for space
  note("three more events, the last beyond the buffer");
  for (int e = admitted; e < events; e++)
    plan_event(32'(600 + e), 0, AllPorts, words, words, random_bcid());
  held_until  = cycle + 2 * (words + 4) + 500;
  wait_active = 1'b1;
  while (cycle < held_until) @(posedge clk);
  wait_active = 1'b0;
  if (last_tlast.exists(32'(refused_id)))
    tb_fail("a fragment of the last event ended with no space");
  if (frags_in != longint'((events - 1) * NumPorts))
    tb_fail($sformatf(
            "%0d fragments ended with the last event held, expected %0d",
            frags_in,
            (events - 1) * NumPorts
            ));
  if (check_cells)
    plan_read_range(RegFreeCells, NumCells - (events - 1) * NumPorts * share,
                    NumCells - (events - 1) * NumPorts * share + OutputReadAhead * NumDests,
                    "FREE_CELLS with the last event held");

  // Release the outputs and let everything drain
  note("outputs released");
  plan_release_outputs();
  wait_drained();
  for (int e = 0; e < events; e++) plan_expect_sent(32'(600 + e), 1'b0, 16'(AllPorts));
  wait_cycles(100);
  reg_read(AddrBusyStatus, value);
  if (value[CauseSpace]) tb_fail("space cause still set once drained");
  $display("FIGURE space_no_stall_longest_wait %0d target<=%0d %s", stall_run_max, StallLimit,
           stall_run_max <= int'(StallLimit) ? "PASS" : "FAIL");
endtask

// A lossy class refuses whole events while the outputs hold the buffer
task automatic test_lossy_refuse();
  int unsigned share;
  int unsigned words;
  int events;
  int sent;
  int refused;
  longint dropped;
  logic [31:0] value;

  if (!$value$plusargs("events=%d", events)) events = 24;

  // Size the share so that about seven events fit under alpha 1/16 at every
  // build (16 cells at the full build)
  share = NumCells / (NumPorts * 128);
  words = share * CellWords;
  note($sformatf("lossy class, alpha 1/16, %0d events of %0d-cell fragments", events, share));
  set_class(0, class_ctrl(0, 0, PolicyModulo, 0, -4), AllPorts, 60_000, share);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);
  wait_cycles(8);
  plan_stall_outputs();
  for (int e = 0; e < events; e++)
    plan_event(32'(800 + e), 0, AllPorts, words, words, random_bcid());
  wait_cycles(events * int'(words + 4) / 2);
  note($sformatf("outputs released after %0d fragments", frags_in));
  plan_release_outputs();
  wait_drained();

  // Check that each event is sent whole or not at all
  sent = 0;
  refused = 0;
  for (int e = 0; e < events; e++) begin
    if (plan_sent.exists(32'(800 + e))) begin
      plan_expect_sent(32'(800 + e), 1'b0, 16'(AllPorts));
      sent++;
    end else begin
      refused++;
    end
  end
  note($sformatf("%0d events sent, %0d refused", sent, refused));
  if (refused == 0) tb_fail("no event was refused");
  if (sent == 0) tb_fail("no event was sent");
  read_class_stat(0, ClassStatRefused, value);
  if (value != refused)
    tb_fail($sformatf("EVENTS_REFUSED reads %0d, expected %0d", value, refused));
  read_class_stat(0, ClassStatSent, value);
  if (value != sent) tb_fail($sformatf("EVENTS_SENT reads %0d, expected %0d", value, sent));
  plan_port_dropped(dropped);
  if (dropped != longint'(refused) * NumPorts)
    tb_fail($sformatf("FRAGS_DROPPED adds to %0d, expected %0d", dropped, refused * NumPorts));
endtask

// Trigger accepts and fragment headers of one ID at offsets around each other
task automatic test_accept_meets_header();
  localparam int unsigned Spacing = 96;
  localparam int Reach = 12;
  int index;
  int bcid;
  int events;
  longint start;
  bit [31:0] event_id;
  logic [31:0] value;
  tb_frag frag;

  note($sformatf("accepts with their fragments from %0d cycles before to %0d after", Reach, Reach));
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, 60_000);
  cfg_write(RegOrphanWait, 32'hFFFF);
  trig_ignore_busy = 1'b1;
  wait_cycles(8);
  start  = cycle + 100;
  events = 0;
  for (int round = 0; round < 2; round++) begin
    for (int offset = -Reach; offset <= Reach; offset++) begin
      event_id = 32'(4000 + events);
      bcid = random_bcid();
      index = add_accept(event_id, 0, bcid, 0, 1'b0, start + longint'(events * int'(Spacing)));
      for (int p = 0; p < NumPorts; p++) begin
        frag = plan_fragment(p, event_id, 0, bcid, rng.range(0, 8));
        frag.not_before = start + longint'(events * int'(Spacing) + offset);
      end
      events++;
    end
  end
  wait_drained();
  for (int e = 0; e < events; e++) plan_expect_sent(32'(4000 + e), 1'b0, 16'(AllPorts));
  read_class_stat(0, ClassStatOrphans, value);
  if (value != 0) tb_fail($sformatf("ORPHAN_FRAGS reads %0d", value));
  read_class_stat(0, ClassStatRejected, value);
  if (value != 0) tb_fail($sformatf("ACCEPTS_REJECTED reads %0d", value));
  trig_ignore_busy = 1'b0;
endtask

// The longest timeout does not close early, and a 100,000-cycle one closes in its window
task automatic test_timeout_long();
  localparam int unsigned Longest = 60_000_000;
  localparam int unsigned Long = 100_000;
  localparam int unsigned Watch = 101_000;
  tb_frag frag;
  logic [31:0] value;
  longint start;

  note($sformatf("class 0 timeout %0d, class 1 timeout %0d, port 1 missing", Longest, Long));
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, Longest);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), 32'h3, Long);
  timeout_check_enable = 1'b1;
  wait_cycles(8);
  start_run_agreed(32'd69, 0, NumPorts'(32'h3));
  frag  = plan_fragment(0, 32'd70, 0, 70, 8);
  frag  = plan_fragment(0, 32'd71, 1, 71, 8);
  start = cycle;
  wait_links_idle();

  // Wait past the shorter deadline
  wait_active = 1'b1;
  while (cycle < start + Watch) @(posedge clk);
  wait_active = 1'b0;
  note($sformatf("%0d cycles waited, %0d records seen", cycle - start, records_seen));
  if (plan_sent.exists(32'd70)) tb_fail("event 70 of the longest timeout closed early");
  read_class_stat(0, ClassStatTimedOut, value);
  if (value != 0) tb_fail($sformatf("class 0 EVENTS_TIMED_OUT reads %0d", value));
  read_class_stat(1, ClassStatTimedOut, value);
  if (value != 1) tb_fail($sformatf("class 1 EVENTS_TIMED_OUT reads %0d, expected 1", value));
  if (timeout_checked != 1)
    tb_fail($sformatf("%0d timeout records checked, expected 1", timeout_checked));

  // Complete the event that is still open
  note("port 1 completes event 70");
  frag = plan_fragment(1, 32'd70, 0, 70, 8);
  wait_drained();
  plan_expect_sent(32'd70, 1'b0, 16'h3);
  plan_expect_sent(32'd71, 1'b1, 16'h1);
  $display("FIGURE timeout_long_lateness %0d target<=%0d %s", timeout_late_max,
           TimeoutSlack + OpenSlack,
           timeout_checked == 1 && timeout_late_max <= TimeoutSlack + OpenSlack ? "PASS" : "FAIL");
endtask

// Count fields written past the buffer and the handles
// The fields are as wide as the full build needs at every build. Each value
// has clear the low bits that the reduced build's counts need (11 for cells,
// 7 for handles), so a block that kept only those bits would see zero.
task automatic check_wide_fields();
  localparam logic [31:0] WideCells = 32'hF800;
  localparam logic [31:0] WideHandles = 32'h380;
  logic [31:0] value;
  logic [31:0] lossless_ctrl;

  // Reserve past the buffer, so that a lossy event is refused
  note($sformatf("RESERVED_CELLS of class 1 at %0d, past the %0d cells", WideCells, NumCells));
  lossless_ctrl = class_ctrl(1, 0, PolicyModulo, 1);
  set_class(0, class_ctrl(0, 0, PolicyModulo, 0), AllPorts, 60_000, 4);
  set_class(1, lossless_ctrl, AllPorts, 60_000, 1, WideCells);
  set_class(2, lossless_ctrl, 32'h0, 60_000, 1);
  set_class(3, lossless_ctrl, 32'h0, 60_000, 1);
  wait_cycles(8);
  reg_check(RegStatus, "STATUS with a reservation past the buffer");
  reg_read(RegStatus, value);
  if (!value[StatusCfgInvalid]) tb_fail($sformatf("STATUS 0x%02h lacks CFG_INVALID", value));
  plan_event(32'd470, 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  plan_expect_not_sent(32'd470);
  set_class(1, lossless_ctrl, AllPorts, 60_000, 1, 0);

  // Set the headroom past the buffer, with no release, which holds the space cause
  note($sformatf("HEADROOM_CELLS at %0d", WideCells));
  cfg_write(AddrXonCells, 32'hFFFF);
  cfg_write(RegHeadroomCells, WideCells);
  wait_cycles(8);
  reg_read(AddrBusyStatus, value);
  if (!value[CauseSpace])
    tb_fail($sformatf("BUSY_STATUS 0x%02h lacks the space cause with HEADROOM_CELLS %0d", value,
                      WideCells));
  cfg_write(RegHeadroomCells, HeadroomCellsReset);
  cfg_write(AddrXonCells, XonCellsReset);

  // Set the handle threshold past the handles, with no release, which holds the handles cause
  note($sformatf("HANDLES_XOFF at %0d", WideHandles));
  cfg_write(AddrHandlesXon, 32'h3FF);
  cfg_write(AddrHandlesXoff, WideHandles);
  wait_cycles(8);
  reg_read(AddrBusyStatus, value);
  if (!value[CauseHandles])
    tb_fail($sformatf("BUSY_STATUS 0x%02h lacks the handles cause with HANDLES_XOFF %0d", value,
                      WideHandles));
  cfg_write(AddrHandlesXoff, HandlesXoffReset);
  cfg_write(AddrHandlesXon, HandlesXonReset);

  // Send one event with the thresholds restored
  plan_event(32'd471, 1, AllPorts, 0, 16, random_bcid());
  wait_drained();
  plan_expect_sent(32'd471, 1'b0, 16'(AllPorts));
endtask

// Destination enables, hints to disabled destinations and an invalid configuration
task automatic test_dest_edges();
  int index;
  int bcid;
  int hint;
  bit hint_valid;
  bit err;
  logic [31:0] value;
  logic [31:0] lossless_ctrl;
  tb_frag frag;

  if ($test$plusargs("wide_fields")) begin
    check_wide_fields();
    return;
  end

  // Send with no destination enabled, which means destination 0 alone
  note("DEST_ENABLE zero");
  cfg_write(RegDestEnable, 32'h0);
  for (int e = 0; e < 8; e++) plan_event(32'(100 + e), 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  for (int e = 0; e < 8; e++) begin
    plan_expect_sent(32'(100 + e), 1'b0, 16'(AllPorts));
    if (plan_dest.exists(32'(100 + e)) && plan_dest[32'(100+e)] != 0)
      tb_fail($sformatf("event %0d left on destination %0d", 100 + e, plan_dest[32'(100+e)]));
  end

  // Spread by modulo over destinations 1 and 3
  note("DEST_ENABLE 0b1010, modulo");
  cfg_write(RegDestEnable, 32'hA);
  for (int e = 0; e < 8; e++) plan_event(32'(200 + e), 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  for (int e = 0; e < 8; e++) begin
    plan_expect_sent(32'(200 + e), 1'b0, 16'(AllPorts));
    if (plan_dest.exists(32'(200 + e)) && plan_dest[32'(200+e)] != (e % 2 == 0 ? 1 : 3))
      tb_fail($sformatf("event %0d left on destination %0d", 200 + e, plan_dest[32'(200+e)]));
  end

  // Follow the hints, also to disabled destinations
  note("trigger-driven hints to enabled and disabled destinations");
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyHint, 1), AllPorts, 60_000);
  wait_cycles(8);
  for (int e = 0; e < 12; e++) begin
    bcid = random_bcid();
    hint = e % NumDests;
    hint_valid = e < 8;
    index = add_accept(32'(300 + e), 0, bcid, hint, hint_valid);
    plan_event(32'(300 + e), 0, AllPorts, 0, 16, bcid, index);
  end
  wait_drained();
  for (int e = 0; e < 12; e++) begin
    plan_expect_sent(32'(300 + e), 1'b0, 16'(AllPorts));
    if (e < 8 && plan_dest.exists(32'(300 + e)) && plan_dest[32'(300+e)] != e % NumDests)
      tb_fail($sformatf(
              "event %0d with hint %0d left on destination %0d",
              300 + e,
              e % NumDests,
              plan_dest[32'(300+e)]
              ));
  end

  // Reserve beyond the buffer, so that a lossy event is refused
  note("reservations beyond the buffer");
  cfg_write(RegMode, 32'h1);
  cfg_write(RegDestEnable, 32'hF);
  lossless_ctrl = class_ctrl(1, 0, PolicyModulo, 1);
  set_class(0, class_ctrl(0, 0, PolicyModulo, 0), AllPorts, 60_000, 4);
  set_class(1, lossless_ctrl, AllPorts, 60_000, 1, NumCells);
  set_class(2, lossless_ctrl, AllPorts, 60_000, 1);
  set_class(3, lossless_ctrl, 32'h0, 60_000, 1);
  wait_cycles(8);
  reg_check(RegStatus, "STATUS with reservations beyond the buffer");
  reg_read(RegStatus, value);
  if (!value[StatusCfgInvalid]) tb_fail($sformatf("STATUS 0x%02h lacks CFG_INVALID", value));
  for (int e = 0; e < 2; e++) plan_event(32'(400 + e), 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  plan_expect_not_sent(32'd400);
  plan_expect_not_sent(32'd401);
  read_class_stat(0, ClassStatRefused, value);
  if (value != 2) tb_fail($sformatf("EVENTS_REFUSED reads %0d, expected 2", value));

  // Admit again with a valid configuration
  note("reservation back to zero");
  set_class(1, lossless_ctrl, AllPorts, 60_000, 1, 0);
  wait_cycles(8);
  reg_read(RegStatus, value);
  if (value[StatusCfgInvalid]) tb_fail($sformatf("STATUS 0x%02h still shows CFG_INVALID", value));
  plan_event(32'd402, 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  plan_expect_sent(32'd402, 1'b0, 16'(AllPorts));

  // Send from ports the class does not expect
  note("fragments from unexpected ports");
  set_class(0, lossless_ctrl, 32'h3, 60_000);
  set_class(1, lossless_ctrl, 32'h3, 60_000, 128);
  set_class(2, lossless_ctrl, 32'h0, 60_000, 1);
  wait_cycles(8);
  plan_event(32'd450, 0, AllPorts, 0, 16, random_bcid());
  wait_drained();
  plan_expect_sent(32'd450, 1'b0, 16'h3);

  // Read an address outside the map
  apb_access(1'b0, AddrUnmapped, '0, 4'h0, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("read of 0x%03h gave PSLVERR %0b and 0x%08h", AddrUnmapped, err, value));

  // Send 16 KiB fragments with a late tlast, and past a share of 128 cells
  note("16 KiB fragments: a late tlast, and declared lengths past the share");
  bcid = random_bcid();
  frag = plan_fragment(0, 32'd460, 0, bcid, int'(MaxPayloadWords), -1, FaultTlastLate);
  frag = plan_fragment(1, 32'd460, 0, bcid, int'(MaxPayloadWords));
  plan_event(32'd461, 1, 32'h3, int'(MaxPayloadWords), int'(MaxPayloadWords), bcid);
  wait_drained();
  plan_expect_sent(32'd460, 1'b0, 16'h3);
  plan_expect_sent(32'd461, 1'b0, 16'h3);
endtask

// Fragments that join an open event with another class field
task automatic test_class_field();
  localparam int unsigned Timeout = 3000;
  logic [31:0] lossless_ctrl;
  int bcid;
  tb_frag frag;

  note("class 0 and 1 expect ports 0 and 1, class 2 expects none");
  lossless_ctrl = class_ctrl(1, 0, PolicyModulo, 1);
  set_class(0, lossless_ctrl, 32'h3, Timeout);
  set_class(1, lossless_ctrl, 32'h3, Timeout);
  set_class(2, lossless_ctrl, 32'h0, Timeout, 1);
  set_class(3, lossless_ctrl, 32'h0, Timeout, 1);
  err_poll_gap = 16;
  wait_cycles(8);

  // Start the run on both ports, so that port 0 opens each event alone
  start_run_agreed(32'd450, 0, NumPorts'(32'h3));

  // Open each event from port 0 in class 0, then send port 1 with another class field
  for (int k = 0; k < 2; k++) begin
    note($sformatf("event %0d: port 1 sends class field %0d after the open", 451 + k, k == 0 ? 2 : 1
         ));
    bcid = random_bcid();
    frag = plan_fragment(0, 32'(451 + k), 0, bcid, 8);
    frag = plan_fragment(1, 32'(451 + k), k == 0 ? 2 : 1, bcid, 8);
    frag.not_before = cycle + 300;
    wait_drained();
    plan_expect_sent(32'(451 + k), 1'b0, 16'h3);
  end
endtask

// Out-of-order opens of ID-ordered classes
localparam logic [ApbAddrW-1:0] AddrOutOfOrderOpens = 12'h5A0;
localparam logic [ApbAddrW-1:0] AddrOutOfOrderFull = 12'h5A4;
localparam int unsigned OutOfOrderPlaces = 8;

// Random ID-ordered run with fragments lost on several ports
task automatic test_id_order_loss();
  localparam int unsigned Timeout = 6000;
  localparam int unsigned LossPercent = 8;
  logic [31:0] masks[2];
  int events;
  int lead[2];
  int lost;
  int cls;
  int bcid;
  bit [31:0] event_id;
  tb_frag frag;
  logic [31:0] value;

  if (!$value$plusargs("events=%d", events)) events = 160;
  stats_out_of_order = 1'b1;
  masks = '{32'h000F, 32'h00F0};
  lead = '{0, 4};
  note($sformatf(
       "%0d events per class, lossless class 0 on ports 0-3, lossy class 1 on ports 4-7", events));
  cfg_write(RegPortEnable, 32'h00FF);
  cfg_write(RegDestEnable, 32'h3);
  set_class(0, class_ctrl(1, 1, PolicyModulo, 1), masks[0], Timeout);
  set_class(1, class_ctrl(0, 1, PolicyModulo, 0), masks[1], Timeout);
  set_class(2, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, Timeout, 1);
  set_class(3, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, Timeout, 1);
  ready_percent[1] = 60;

  // Let the first port of each class run ahead, and lose fragments on two ports of each
  lost = 0;
  for (int e = 0; e < events; e++) begin
    for (int c = 0; c < 2; c++) begin
      event_id = 32'((c == 0 ? 1000 : 5000) + e);
      bcid = random_bcid();
      for (int p = 0; p < NumPorts; p++) begin
        if (!masks[c][p]) continue;
        if ((p == lead[c] || p == lead[c] + 1) && rng.chance(LossPercent)) begin
          lost++;
          continue;
        end
        frag = plan_fragment(p, event_id, c, bcid, rng.range(0, 32));
        frag.gap = p == lead[c] ? rng.range(0, 12) : rng.range(0, 60);
        if (p != lead[c] && rng.chance(3)) frag.gap = rng.range(300, 900);
      end
    end
  end
  note($sformatf("%0d fragments lost on the links", lost));
  wait_drained();
  reg_read(AddrOutOfOrderOpens, value);
  note($sformatf("OUT_OF_ORDER_OPENS = %0d", value));
  if (value == 0) tb_fail("the run made no out-of-order open");
endtask

// Out-of-order opens across the 32-bit wrap of the event ID
task automatic test_id_order_wrap_loss();
  localparam int unsigned Timeout = 2000;
  bit [31:0] steps[6];
  bit [31:0] lost_ids[4];
  bit [31:0] newest;
  logic [15:0] ports;
  longint start;
  tb_frag frag;

  stats_out_of_order = 1'b1;
  ports = 16'hF;
  note("four ports, port 0 loses events 0xFFFFFFFE to 0x1 and opens 0x2 first");
  cfg_write(RegPortEnable, 32'hF);
  cfg_write(RegDestEnable, 32'h1);

  // Share one cell per port, which the fragments need. With the reset share
  // the reduced build has room for about three open events of the class, so
  // the events port 0 opens ahead would hold the lost ones back until they
  // are late.
  set_class(0, class_ctrl(1, 1, PolicyModulo, 1), 32'hF, Timeout, 1);

  // Step the watermark towards the wrap, one event at a time, with each step
  // and the one to event 0x2 within the widest ID window
  set_id_window(IdWindowLargest);
  foreach (steps[i]) begin
    steps[i] = 32'h4000_0010 + 32'(i) * IdWindowLargest;
    plan_event(steps[i], 0, 32'hF, 0, 4, random_bcid());
    wait_drained();
  end

  // Open 0x2 from port 0, then send the older events from the other ports
  lost_ids = '{32'hFFFF_FFFE, 32'hFFFF_FFFF, 32'h0, 32'h1};
  newest = 32'h2;
  start = cycle + 100;
  frag = plan_fragment(0, newest, 0, 2, 8);
  frag.not_before = start;
  for (int p = 1; p < 4; p++) begin
    foreach (lost_ids[i]) begin
      frag = plan_fragment(p, lost_ids[i], 0, i, rng.range(0, 16));
      frag.not_before = start + 200;
    end
    frag = plan_fragment(p, newest, 0, 2, 8);
  end
  for (int e = 3; e < 7; e++) plan_event(32'(e), 0, 32'hF, 0, 16, random_bcid());
  wait_drained();

  // Check that the older events leave first, without port 0, in ID order
  foreach (lost_ids[i]) begin
    expect_sent(lost_ids[i], 1'b1, ports & ~16'h1);
    if (i > 0 && emitted_serial.exists(lost_ids[i]) && emitted_serial.exists(lost_ids[i-1]) &&
        emitted_serial[lost_ids[i]] < emitted_serial[lost_ids[i-1]]) begin
      tb_fail($sformatf("event 0x%08h was sent before 0x%08h", lost_ids[i], lost_ids[i-1]));
    end
    if (emitted_serial.exists(lost_ids[i]) && emitted_serial.exists(newest) &&
        emitted_serial[lost_ids[i]] > emitted_serial[newest]) begin
      tb_fail($sformatf("event 0x%08h was sent after 0x%08h", lost_ids[i], newest));
    end
  end
  for (int e = 2; e < 7; e++) expect_sent(32'(e), 1'b0, ports);
endtask

// Ports 0 and 1 only, with class 0 alone so that it can take every place
task automatic plan_out_of_order_setup(logic [31:0] ctrl, int timeout);
  cfg_write(RegPortEnable, 32'h3);
  cfg_write(RegDestEnable, 32'h1);
  set_class(0, ctrl, 32'h3, timeout);
  for (int c = 1; c < NumClasses; c++) set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, timeout);
endtask

// Port 0 opens event 100 and loses 10 to 18, port 1 sends them
task automatic plan_out_of_order_set(longint start, bit [31:0] newest, output longint ninth);
  tb_frag frag;
  frag = plan_fragment(0, newest, 0, 1, 6);
  frag.not_before = start;
  for (int k = 0; k <= int'(OutOfOrderPlaces); k++) begin
    frag = plan_fragment(1, 32'(10 + k), 0, 1, 4);
    frag.not_before = start + 100;
    frag.gap = 30;
  end
  ninth = 10 + OutOfOrderPlaces;
endtask

// Lossless class: the ninth out-of-order open waits until a place is freed
task automatic test_id_order_full_lossless();
  localparam int unsigned Timeout = 2000;
  localparam int unsigned Resend = 1000;
  localparam int unsigned WakeBound = 600;
  bit [31:0] newest;
  longint start;
  longint ninth;
  longint resumed;
  longint freed;
  tb_frag frag;
  tb_frag lost;
  logic [31:0] value;

  stats_out_of_order = 1'b1;
  newest = 32'd100;
  note("lossless class, eight out-of-order events held, port 1 waits with the ninth");
  plan_out_of_order_setup(class_ctrl(1, 1, PolicyModulo, 1), Timeout);
  start_run_agreed(32'd9, 0, NumPorts'(32'h3));
  start = cycle + 100;
  plan_out_of_order_set(start, newest, ninth);
  frag = plan_fragment(1, newest, 0, 1, 6);
  frag.gap = 30;

  // Send the fragments port 0 lost of the eight, well before event 100 times
  // out, so that they complete and free their places
  for (int k = 0; k < int'(OutOfOrderPlaces); k++) begin
    lost = plan_fragment(0, 32'(10 + k), 0, 1, 4);
    lost.not_before = start + Resend;
  end

  // Check that port 1 is held while the eight wait for port 0
  wait_cycles(int'(Resend) - 100);
  if (frag_tready[1]) tb_fail("port 1 takes words while its ninth out-of-order header waits");
  if (links[1].current == frag && links[1].index > 0)
    tb_fail("port 1 sent event 100 while its ninth out-of-order event was refused");
  else note("port 1 is held with its ninth out-of-order header");

  // Wait for port 1 to move on to event 100
  wait_active = 1'b1;
  while (!(links[1].current == frag && links[1].index > 0) && !links[1].idle()) @(posedge clk);
  resumed = links[1].first_cycle;
  wait_active = 1'b0;
  wait_drained();

  // Check the wake against the first place that was freed, which no event
  // can free before port 0 completes event 10
  if (!emitted_cycle.exists(32'd10)) begin
    tb_fail("event 10 was not sent");
  end else begin
    freed = emitted_cycle[32'd10];
    note($sformatf("event 10 left at cycle %0d, port 1 sent event 100 from cycle %0d", freed,
                   resumed));
    if (resumed < start + Resend) tb_fail("port 1 went on before an out-of-order place could free");
    if (resumed > freed + WakeBound)
      tb_fail($sformatf("port 1 waited %0d cycles after a place was freed", resumed - freed));
  end
  for (int k = 0; k < int'(OutOfOrderPlaces); k++) expect_sent(32'(10 + k), 1'b0, 16'h3);
  expect_sent(32'(ninth), 1'b1, 16'h2);
  expect_sent(newest, 1'b0, 16'h3);
  for (int k = 1; k <= int'(OutOfOrderPlaces); k++) begin
    if (emitted_serial.exists(32'(10 + k)) && emitted_serial.exists(32'(9 + k)) &&
        emitted_serial[32'(10 + k)] < emitted_serial[32'(9 + k)])
      tb_fail($sformatf("event %0d was sent before event %0d", 10 + k, 9 + k));
  end
  read_port_stat(1, PortStatDropped, value);
  if (value != 0) tb_fail($sformatf("port 1 dropped %0d fragments", value));
  reg_read(AddrOutOfOrderFull, value);
  note($sformatf("OUT_OF_ORDER_FULL = %0d", value));
endtask

// Lossy class: the ninth out-of-order event is dropped whole
task automatic test_id_order_full_lossy();
  localparam int unsigned Late = 3000;
  bit [31:0] newest;
  longint start;
  longint ninth;
  tb_frag frag;
  logic [31:0] value;

  stats_out_of_order = 1'b1;
  newest = 32'd100;
  note("lossy class, eight out-of-order events held, the ninth is dropped");
  plan_out_of_order_setup(class_ctrl(0, 1, PolicyModulo, 0), 60_000);
  start_run_agreed(32'd9, 0, NumPorts'(32'h3));
  start = cycle + 100;
  plan_out_of_order_set(start, newest, ninth);

  // Send the fragments port 0 lost once the ninth has been refused
  for (int k = 0; k <= int'(OutOfOrderPlaces); k++) begin
    frag = plan_fragment(0, 32'(10 + k), 0, 1, 4);
    frag.not_before = start + Late;
  end
  frag = plan_fragment(1, newest, 0, 1, 6);
  frag.not_before = start + 2 * Late;
  wait_drained();

  // Check that the eight complete in order and the ninth is not sent
  for (int k = 0; k < int'(OutOfOrderPlaces); k++) expect_sent(32'(10 + k), 1'b0, 16'h3);
  if (emitted.exists(32'(ninth))) tb_fail($sformatf("event %0d was sent", ninth));
  expect_sent(newest, 1'b0, 16'h3);
  read_class_stat(0, ClassStatRefused, value);
  if (value != 1) tb_fail($sformatf("EVENTS_REFUSED of class 0 reads %0d, expected 1", value));
  reg_read(AddrOutOfOrderFull, value);
  if (value != 1) tb_fail($sformatf("OUT_OF_ORDER_FULL reads %0d, expected 1", value));
endtask


// Memory errors injected into the stored cells and chain links
localparam logic [ApbAddrW-1:0] AddrEccCorrected = 12'h580;
localparam logic [ApbAddrW-1:0] AddrEccUncorrectable = 12'h584;
localparam logic [ApbAddrW-1:0] AddrLeakedCells = 12'h58C;
localparam int unsigned CodeLaneBits = 72;
localparam int unsigned CellAddrBits = RowW + BankW;
localparam int unsigned FaultFragWords = 16 * CellWords;

// Where one cell of a fragment is stored
typedef struct {
  int bank;
  int tile_row;
  int row;
} cell_place_t;

// Slots of the buffer tiles and link tiles, by bank, tile row and column
int buffer_tile[int];
int link_tile[int];
int tile_columns;
int tile_width;
int tile_depth;

// Number that follows a key in a hierarchical name, -1 if the key is absent
function automatic int name_number(string name, string key);
  int value;
  int position;
  for (int i = 0; i + key.len() <= name.len(); i++) begin
    if (name.substr(i, i + key.len() - 1) == key) begin
      value = 0;
      position = i + key.len();
      while (position < name.len() && name[position] >= 8'h30 && name[position] <= 8'h39) begin
        value = value * 10 + int'(name[position] - 8'h30);
        position++;
      end
      return value;
    end
  end
  return -1;
endfunction

// Sort the registered macros into buffer and link tiles
function automatic void map_cell_tiles();
  int bank;
  int tile_row;
  int column;
  tile_columns = 0;
  foreach (ram_name[slot]) begin
    tile_row = name_number(ram_name[slot], "gen_row[");
    column = name_number(ram_name[slot], "gen_column[");
    bank = name_number(ram_name[slot], "u_buffer.gen_bank[");
    if (bank >= 0) begin
      buffer_tile[(bank * 64 + tile_row) * 64 + column] = slot;
      if (column + 1 > tile_columns) tile_columns = column + 1;
      tile_width = ram_width[slot];
      tile_depth = ram_depth[slot];
    end
    bank = name_number(ram_name[slot], "u_link_store.gen_bank[");
    if (bank >= 0 && column == 0) link_tile[bank * 64 + tile_row] = slot;
  end
  note($sformatf(
       "%0d buffer tiles of %0d columns, %0dx%0d, and %0d link tiles",
       buffer_tile.num(),
       tile_columns,
       tile_depth,
       tile_width,
       link_tile.num()
       ));
endfunction

function automatic bit [31:0] fault_word(int event_id, int index);
  return 32'hC000_0000 | (32'(event_id) << 16) | 32'(index);
endfunction

// Find the cell that holds payload word 16c of a fragment, by its word 0
task automatic find_cell(int event_id, int cell_index, output cell_place_t place, output bit found);
  found = 1'b0;
  ram_search(fault_word(event_id, cell_index * int'(CellWords)));
  foreach (ram_hits[h]) begin
    foreach (buffer_tile[key]) begin
      if (buffer_tile[key] == ram_hits[h].slot && key % 64 == 0 && ram_hits[h].offset == 0) begin
        place.bank = key / 64 / 64;
        place.tile_row = key / 64 % 64;
        place.row = ram_hits[h].row;
        found = 1'b1;
      end
    end
  end
  if (!found) tb_fail($sformatf("event %0d cell %0d not found in the buffer", event_id, cell_index));
endtask

function automatic int cell_address(cell_place_t place);
  return ((place.tile_row * tile_depth + place.row) << BankW) | place.bank;
endfunction

// Flip one bit of a cell's stored row, counted across its tile columns
task automatic flip_cell_bit(cell_place_t place, int bit_index);
  int key;
  key = (place.bank * 64 + place.tile_row) * 64 + bit_index / tile_width;
  ram_flip(buffer_tile[key], place.row, bit_index % tile_width);
endtask

// Bit of payload word w of a cell in its row: 64 data bits and 8 check bits per lane
function automatic int word_bit(int word);
  return int'(CodeLaneBits) * (word / 2) + 32 * (word % 2);
endfunction

// Links of the reduced build
// The reduced build keeps its chain links in flops rather than in a macro
// model, so the links of each bank are reached by their hierarchical name.
`ifdef EVB_BUILD_REDUCED
for (genvar b = 0; b < NumBanks; b++) begin : gen_link_backdoor
  function automatic logic [255:0] read(int row);
    return 256'(dut.u_frag_store.u_link_store.gen_bank[b].u_ram.gen_flops.memory_q[row]);
  endfunction

  function automatic void flip(int row, int bit_index);
    dut.u_frag_store.u_link_store.gen_bank[b].u_ram.gen_flops.memory_q[row][bit_index] ^= 1'b1;
  endfunction
end

function automatic logic [255:0] link_flop_read(int bank, int row);
  case (bank)
    0: return gen_link_backdoor[0].read(row);
    1: return gen_link_backdoor[1].read(row);
    2: return gen_link_backdoor[2].read(row);
    3: return gen_link_backdoor[3].read(row);
    4: return gen_link_backdoor[4].read(row);
    5: return gen_link_backdoor[5].read(row);
    6: return gen_link_backdoor[6].read(row);
    default: return gen_link_backdoor[7].read(row);
  endcase
endfunction

function automatic void link_flop_flip(int bank, int row, int bit_index);
  case (bank)
    0: gen_link_backdoor[0].flip(row, bit_index);
    1: gen_link_backdoor[1].flip(row, bit_index);
    2: gen_link_backdoor[2].flip(row, bit_index);
    3: gen_link_backdoor[3].flip(row, bit_index);
    4: gen_link_backdoor[4].flip(row, bit_index);
    5: gen_link_backdoor[5].flip(row, bit_index);
    6: gen_link_backdoor[6].flip(row, bit_index);
    default: gen_link_backdoor[7].flip(row, bit_index);
  endcase
endfunction
`endif

// Check that the link of a cell leads to the cell four places on, and flip its bits
task automatic flip_link(cell_place_t place, cell_place_t next, int bits[$], output bit done);
  logic [255:0] value;
  int slot;
  done = 1'b0;
`ifdef EVB_BUILD_REDUCED
  value = link_flop_read(place.bank, place.tile_row * tile_depth + place.row);
`else
  slot = link_tile[place.bank * 64 + place.tile_row];
  ram_read(slot, place.row, value);
`endif
  if (int'(value[CellAddrBits-1:0]) != cell_address(next)) begin
    tb_fail($sformatf(
            "link of cell 0x%04h holds 0x%h, not the next cell 0x%04h",
            cell_address(place),
            value[38:0],
            cell_address(next)
            ));
    return;
  end
`ifdef EVB_BUILD_REDUCED
  foreach (bits[i]) link_flop_flip(place.bank, place.tile_row * tile_depth + place.row, bits[i]);
`else
  foreach (bits[i]) ram_flip(slot, place.row, bits[i]);
`endif
  done = 1'b1;
endtask

task automatic test_memory_errors();
  localparam int unsigned Events = 4;
  tb_frag frag;
  cell_place_t places[Events + 1][16];
  bit found;
  bit done;
  int bits[$];
  int word;
  int first_bit;
  int second_bit;
  int faults;
  int popped;
  int mismatches;
  logic [31:0] value;

  if (!$value$plusargs("faults=%d", faults)) faults = 'hF;
  note($sformatf("single and double errors in data and links of stored fragments, set 0x%0h",
                 faults));
  check_irq_at_finish = 1'b1;
  map_cell_tiles();
  cfg_write(RegPortEnable, 32'h1);
  cfg_write(RegDestEnable, 32'h1);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'h1, 60_000);

  // Store four fragments of 16 cells behind a stalled output
  plan_stall_outputs();
  for (int e = 1; e <= int'(Events); e++) begin
    frag = plan_fragment(0, 32'(e), 0, e, FaultFragWords);
    for (int i = 0; i < int'(FaultFragWords); i++) frag.words[3+i] = fault_word(e, i);
    frag.words[3+FaultFragWords] = crc32_words(frag.words, 0, 3 + FaultFragWords);
  end
  wait_links_idle();
  wait_cycles(100);
  for (int e = 1; e <= int'(Events); e++) begin
    for (int c = 0; c < 16; c++) begin
      find_cell(e, c, places[e][c], found);
      if (!found) end_test("stored cells not found");
    end
  end
  note("cells found, injecting past the cells an output reads ahead");

  // Event 1: one data bit of word 3 of cell 9
  if (faults[0]) begin
    word = 9 * int'(CellWords) + 3;
    first_bit = rng.range(0, 31);
    flip_cell_bit(places[1][9], word_bit(3) + first_bit);
    void'(evb_model_memory_fault(1, 0, 1, word, 0));
  end

  // Event 2: two data bits of word 6 of cell 10
  if (faults[1]) begin
    word = 10 * int'(CellWords) + 6;
    first_bit = rng.range(0, 15);
    second_bit = rng.range(16, 31);
    flip_cell_bit(places[2][10], word_bit(6) + first_bit);
    flip_cell_bit(places[2][10], word_bit(6) + second_bit);
    void'(evb_model_memory_fault(2, 0, 2, word, (1 << first_bit) | (1 << second_bit)));
  end

  // Event 3: one bit of the link of cell 8, which leads to cell 12
  if (faults[2]) begin
    bits = '{5};
    flip_link(places[3][8], places[3][12], bits, done);
    if (done) void'(evb_model_memory_fault(1, 0, 3, 8, 0));
  end

  // Event 4: two bits of the link of cell 9, which leads to cell 13
  if (faults[3]) begin
    bits = '{0, 3};
    flip_link(places[4][9], places[4][13], bits, done);
    if (done) void'(evb_model_memory_fault(3, 0, 4, 9, 0));
  end

  // Send the events, let the block drain and settle the model there
  plan_release_outputs();
  wait_drained();
  err_poll_enable = 1'b0;
  apb_lock();
  apb_locked = 1'b0;
  do drain_records(popped); while (popped > 0);
  flush_stalls();
  mismatches = evb_model_finish();
  if (mismatches != 0)
    tb_fail($sformatf("model at the drain: %0d mismatches, last: %s", mismatches,
                      evb_model_message()));
  err_poll_enable = 1'b1;
  reg_check(RegIrqStatus, "IRQ_STATUS");
  reg_check(AddrEccCorrected, "ECC_CORRECTED");
  reg_check(AddrEccUncorrectable, "ECC_UNCORRECTABLE");
  reg_check(AddrLeakedCells, "LEAKED_CELLS");
  reg_check(RegFreeCells, "FREE_CELLS");
  for (int e = 1; e <= int'(Events); e++) begin
    if (!emitted.exists(32'(e))) tb_fail($sformatf("event %0d was not sent", e));
  end
  reg_read(RegIrqStatus, value);
  note($sformatf("IRQ_STATUS = 0x%02h after the drain", value));
  if (value[IrqEccCorrected] != (faults[0] || faults[2]))
    tb_fail("ECC_CORRECTED cause does not follow the single-bit errors");
  if (value[IrqEccUncorrectable] != (faults[1] || faults[3]))
    tb_fail("ECC_UNCORRECTABLE cause does not follow the double-bit errors");
  if (value[IrqLeak] != faults[3]) tb_fail("LEAK cause does not follow the broken link");
  reg_read(AddrLeakedCells, value);
  note($sformatf("LEAKED_CELLS = %0d", value));
  if (faults[3] && value == 0) tb_fail("no leaked cell was counted");
  reg_read(RegFreeCells, value);
  if (value != NumCells) tb_fail($sformatf("FREE_CELLS reads %0d after the drain", value));

  // Clear the causes, load a new configuration and send traffic through every cell bank
  reg_write(RegIrqStatus, 32'h7F, found);
  reg_read(RegIrqStatus, value);
  if (value[IrqEccCorrected] || value[IrqEccUncorrectable] || value[IrqLeak])
    tb_fail($sformatf("IRQ_STATUS reads 0x%02h after the clear", value));
  cfg_write(RegPortEnable, 32'hF);
  cfg_write(RegDestEnable, 32'h3);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), 32'hF, 60_000);
  plan_gap_max = 8;
  for (int e = 10; e < 50; e++) plan_event(32'(e), 0, 32'hF, 0, 300, random_bcid());
endtask

// Lossless accepts that wait for admission past ORPHAN_WAIT while their fragments arrive
task automatic test_late_accept();
  localparam int unsigned Holders = 8;
  localparam int unsigned LateEvents = 4;
  localparam int unsigned Timeout = 4000;
  localparam int unsigned Latency = 200;
  localparam int unsigned FragmentLag = 200;
  localparam bit [31:0] HolderBase = 32'd100;
  localparam bit [31:0] LateBase = HolderBase + Holders;
  int unsigned share;
  int unsigned max_event;
  int index;
  int bcid;
  int popped;
  int opened_later;
  longint orphan_queued;
  longint timeout_queued;
  longint open_earliest;
  bit [31:0] event_id;
  tb_frag frag;

  // Size the share so that the holders reserve the whole buffer
  share = NumCells / (NumPorts * Holders);
  if (share > 256) share = 256;
  max_event = share * NumPorts;
  note($sformatf(
       "trigger-driven lossless class of %0d cells per event, %0d holders, no headroom, accept latency %0d",
       max_event,
       Holders,
       Latency
       ));
  cfg_write(RegMode, 32'h0);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 0), AllPorts, Timeout, share, NumCells);
  for (int c = 1; c < NumClasses; c++)
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, 60_000, 1);
  cfg_write(AddrXoffCells, max_event);
  cfg_write(AddrXonCells, 2 * max_event);
  cfg_write(RegHeadroomCells, 0);
  accept_latency = Latency;
  err_poll_gap = 64;
  wait_cycles(8);

  // Open holders by their accepts alone, which reserve every cell until they time out
  for (int k = 0; k < int'(Holders); k++) void'(add_accept(HolderBase + 32'(k), 0, random_bcid()));

  // Send the accepts that BUSY stops too late, each with fragments on its own
  // ports. The fragments start well after their accept was taken, so only
  // the wait for admission can make them orphans.
  for (int j = 0; j < int'(LateEvents); j++) begin
    event_id = LateBase + 32'(j);
    bcid = random_bcid();
    index = add_accept(event_id, 0, bcid);
    for (int p = j; p < NumPorts; p += int'(LateEvents)) begin
      frag = plan_fragment(p, event_id, 0, bcid, rng.range(0, 16), index);
      frag.accept_delay = int'(FragmentLag);
    end
  end
  wait_drained();
  err_poll_enable = 1'b0;
  apb_lock();
  apb_locked = 1'b0;
  do drain_records(popped); while (popped > 0);
  err_poll_enable = 1'b1;

  // Find the orphans whose accept opened their event later. The open lies no
  // earlier than the timeout record less the timeout, the close allowance
  // and the open allowance.
  opened_later = 0;
  for (int j = 0; j < int'(LateEvents); j++) begin
    event_id = LateBase + 32'(j);
    orphan_queued = -1;
    timeout_queued = -1;
    foreach (record_log[i]) begin
      if (record_log[i].event_id != event_id) continue;
      if (record_log[i].kind == RecordOrphan && orphan_queued < 0)
        orphan_queued = record_log[i].queued;
      if (record_log[i].kind == ErrTimeoutDiscarded) timeout_queued = record_log[i].queued;
    end
    open_earliest = timeout_queued - Timeout - TimeoutSlack - OpenSlack;
    if (orphan_queued >= 0 && timeout_queued >= 0 && open_earliest > orphan_queued) begin
      opened_later++;
      note($sformatf("event %0d: orphan record at %0d, opened from %0d, timeout record at %0d",
                     event_id, orphan_queued, open_earliest, timeout_queued));
    end else begin
      note($sformatf("event %0d: orphan record at %0d, timeout record at %0d", event_id,
                     orphan_queued, timeout_queued));
    end
  end
  $display("FIGURE late_accept_orphans_opened_later %0d target>=1 %s", opened_later,
           opened_later >= 1 ? "PASS" : "FAIL");
  if (opened_later == 0)
    tb_fail("no orphan record was followed by the open of its event by a waiting accept");
  accept_latency = 0;
endtask
