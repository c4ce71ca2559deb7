// Event IDs after the wrap

localparam bit [31:0] IdQuarter = 32'h4000_0000;
localparam bit [31:0] IdEighth = 32'h2000_0000;
localparam int unsigned ClassStatLate = 'h10;
localparam int unsigned WrapTimeout = 4000;

// Send one event on every port, by its accept in trigger-driven mode, and wait for the drain
task automatic wrap_send_event(bit [31:0] event_id, int cls, bit trigger, int min_length,
                               int max_length);
  int bcid;
  int index;
  bcid  = random_bcid();
  index = -1;
  if (trigger) index = add_accept(event_id, cls, bcid);
  plan_event(event_id, cls, AllPorts, min_length, max_length, bcid, index);
  wait_drained();
endtask

// Send an event a quarter of the IDs past the newest. In data-driven mode a
// hop event an eighth before it goes first, because a header may lie at most
// ID_WINDOW (2^29 at the widest) past the newest ID.
task automatic wrap_send_quarter(bit [31:0] event_id, int cls, bit trigger, int min_length,
                                 int max_length);
  if (!trigger) begin
    wrap_send_event(event_id - IdEighth, cls, 1'b0, 0, 24);
    wrap_expect_sent(event_id - IdEighth, 1);
  end
  wrap_send_event(event_id, cls, trigger, min_length, max_length);
endtask

// Check that an ID has left complete, with every port, a given number of times
function automatic void wrap_expect_sent(bit [31:0] event_id, int times);
  int count;
  count = emitted.exists(event_id) ? emitted[event_id] : 0;
  if (count != times) begin
    tb_fail($sformatf("event 0x%08h was sent %0d times, expected %0d", event_id, count, times));
  end else if (times > 0 && (emitted_partial[event_id] ||
                             emitted_received[event_id] != 16'(AllPorts))) begin
    tb_fail($sformatf(
            "event 0x%08h sent with partial %0b and ports %04h, expected a complete event",
            event_id,
            emitted_partial[event_id],
            emitted_received[event_id]
            ));
  end else begin
    note($sformatf("event 0x%08h sent %0d times as expected", event_id, times));
  end
endfunction

task automatic wrap_expect_class_stat(int cls, int offset, int expected, string name);
  logic [31:0] value;
  read_class_stat(cls, offset, value);
  if (value != 32'(expected)) begin
    tb_fail($sformatf("%s of class %0d reads %0d, expected %0d", name, cls, value, expected));
  end else begin
    note($sformatf("%s of class %0d = %0d as expected", name, cls, value));
  end
endtask

task automatic wrap_setup(bit trigger);
  set_class(0, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, WrapTimeout);
  set_class(1, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, WrapTimeout);
  if (trigger) cfg_write(RegMode, 32'h0);
  else set_id_window(IdWindowLargest);
  wait_cycles(8);
endtask

// An ID returns after the newest ID moved 3 x 2^30 past it
task automatic test_id_wrap_tombstone(bit trigger);
  bit [31:0] first;
  string mode;
  first = 32'hC000_0123;
  mode  = "data-driven";
  if (trigger) mode = "trigger-driven";
  note($sformatf("%s, class 0 steps from 0x%08h by 2^30 and comes back to it", mode, first));
  wrap_setup(trigger);
  wrap_send_event(first, 0, trigger, 0, 24);
  wrap_expect_sent(first, 1);

  // Step the watermark round, three events a quarter apart between the two
  // uses of the ID
  for (int k = 1; k < 4; k++) begin
    wrap_send_quarter(first + 32'(k) * IdQuarter, 0, trigger, 0, 24);
    wrap_expect_sent(first + 32'(k) * IdQuarter, 1);
  end

  // Send the first ID again, which must open and be built in full
  note($sformatf("event 0x%08h again after the IDs wrapped", first));
  wrap_send_quarter(first, 0, trigger, 8, 40);
  wrap_expect_sent(first, 2);
  wrap_expect_class_stat(0, ClassStatSent, trigger ? 5 : 9, "EVENTS_SENT");
  wrap_expect_class_stat(0, ClassStatLate, 0, "LATE_FRAGS");
  if (trigger) wrap_expect_class_stat(0, ClassStatRejected, 0, "ACCEPTS_REJECTED");
endtask

// A remembered ID of an idle class comes round and opens in another class
task automatic test_id_wrap_idle_class();
  bit [31:0] first;
  first = 32'h0000_0777;
  note($sformatf("class 1 closes 0x%08h, then class 0 moves the IDs on by 3 x 2^30", first));
  wrap_setup(1'b0);
  wrap_send_event(first, 1, 1'b0, 0, 24);
  wrap_expect_sent(first, 1);
  for (int k = 1; k < 4; k++) begin
    wrap_send_quarter(first + 32'(k) * IdQuarter, 0, 1'b0, 0, 24);
    wrap_expect_sent(first + 32'(k) * IdQuarter, 1);
  end

  // Send the idle class's ID with class field 0, which must open in class 0
  note($sformatf("event 0x%08h again in class 0 after the newest ID moved past it", first));
  wrap_send_quarter(first, 0, 1'b0, 8, 40);
  wrap_expect_sent(first, 2);
  wrap_expect_class_stat(0, ClassStatSent, 8, "EVENTS_SENT");
  wrap_expect_class_stat(1, ClassStatSent, 1, "EVENTS_SENT");
  wrap_expect_class_stat(0, ClassStatLate, 0, "LATE_FRAGS");
  wrap_expect_class_stat(1, ClassStatLate, 0, "LATE_FRAGS");
endtask

// A recently closed event still makes its ID late, counted under its own class
task automatic test_id_wrap_late_class();
  bit   [31:0] first;
  logic [31:0] value;
  first = 32'h0000_0999;
  note($sformatf(
       "class 1 closes 0x%08h and the next ID, then 0x%08h comes with class field 0", first, first
       ));
  wrap_setup(1'b0);
  wrap_send_event(first, 1, 1'b0, 0, 24);
  wrap_send_event(first + 1, 1, 1'b0, 0, 24);

  // Send the closed ID from every port with the other class field
  plan_event(first, 0, AllPorts, 0, 24, random_bcid());
  wait_drained();
  wrap_expect_sent(first, 1);
  wrap_expect_sent(first + 1, 1);
  wrap_expect_class_stat(1, ClassStatLate, NumPorts, "LATE_FRAGS");
  wrap_expect_class_stat(0, ClassStatLate, 0, "LATE_FRAGS");
  wrap_expect_class_stat(0, ClassStatSent, 0, "EVENTS_SENT");
  for (int p = 0; p < NumPorts; p++) begin
    read_port_stat(p, PortStatDropped, value);
    if (value != 1) tb_fail($sformatf("FRAGS_DROPPED of port %0d reads %0d, expected 1", p, value));
  end
endtask

// Accepts of an open or a remembered event's ID are rejected, whatever their classes
task automatic test_id_wrap_accept_meets();
  bit [31:0] closed;
  bit [31:0] open;
  int index;
  int bcid;
  tb_frag frag;
  closed = 32'h0000_0A00;
  open   = closed + 1;
  note($sformatf("trigger-driven: class 0 accepts 0x%08h after it closed in class 1", closed));
  wrap_setup(1'b1);
  wrap_send_event(closed, 1, 1'b1, 0, 24);
  void'(add_accept(closed, 0, random_bcid()));
  wait_drained();
  wrap_expect_class_stat(0, ClassStatRejected, 1, "ACCEPTS_REJECTED");

  // Accept the next ID in class 1 and in class 0 before its fragments arrive
  note($sformatf("class 0 accepts 0x%08h while it is open in class 1", open));
  bcid  = random_bcid();
  index = add_accept(open, 1, bcid);
  void'(add_accept(open, 0, random_bcid()));
  for (int p = 0; p < NumPorts; p++) begin
    frag = plan_fragment(p, open, 1, bcid, rng.range(0, 24), index);
    frag.not_before = cycle + 600;
  end
  wait_drained();
  wrap_expect_sent(closed, 1);
  wrap_expect_sent(open, 1);
  wrap_expect_class_stat(0, ClassStatRejected, 2, "ACCEPTS_REJECTED");
  wrap_expect_class_stat(1, ClassStatRejected, 0, "ACCEPTS_REJECTED");
  wrap_expect_class_stat(0, ClassStatSent, 0, "EVENTS_SENT");
endtask

// A remembered event exactly 2^30 behind the newest ID still makes its ID late
task automatic test_id_wrap_quarter();
  bit [31:0] first;
  first = 32'hBFFF_FFF0;
  note($sformatf("class 1 closes 0x%08h and class 0 closes the ID 2^30 past it", first));
  wrap_setup(1'b0);
  set_class(2, class_ctrl(1, 0, PolicyModulo, 1), AllPorts, WrapTimeout);
  wrap_send_event(first, 1, 1'b0, 0, 24);
  wrap_send_quarter(first + IdQuarter, 0, 1'b0, 0, 24);

  // Send the remembered ID with class field 2, which has no watermark
  note($sformatf("headers of 0x%08h with class field 2, 2^30 behind the newest ID", first));
  plan_event(first, 2, AllPorts, 0, 24, random_bcid());
  wait_drained();
  wrap_expect_sent(first, 1);
  wrap_expect_class_stat(1, ClassStatLate, NumPorts, "LATE_FRAGS");
  wrap_expect_class_stat(2, ClassStatLate, 0, "LATE_FRAGS");
  wrap_expect_class_stat(2, ClassStatSent, 0, "EVENTS_SENT");
endtask

// A class's watermark comes round past an old ID before another class reuses it
task automatic test_id_wrap_two_classes();
  bit [31:0] first;
  first = 32'h2000_0040;
  note($sformatf("class 1 steps from 0x%08h round to the next ID, then class 0 reuses it", first));
  wrap_setup(1'b0);
  wrap_send_event(first, 1, 1'b0, 0, 24);
  wrap_expect_sent(first, 1);
  for (int k = 1; k < 4; k++) begin
    wrap_send_quarter(first + 32'(k) * IdQuarter, 1, 1'b0, 0, 24);
    wrap_expect_sent(first + 32'(k) * IdQuarter, 1);
  end

  // Reach the next ID in steps within the window, passing round the first ID
  wrap_send_event(first - IdEighth, 1, 1'b0, 0, 24);
  wrap_send_event(first - 1, 1, 1'b0, 0, 24);
  wrap_send_event(first + 1, 1, 1'b0, 0, 24);
  wrap_expect_sent(first - IdEighth, 1);
  wrap_expect_sent(first - 1, 1);
  wrap_expect_sent(first + 1, 1);

  // Send the first ID in class 0, which the class 1 watermark now passes
  note($sformatf("event 0x%08h again in class 0", first));
  wrap_send_event(first, 0, 1'b0, 8, 40);
  wrap_expect_sent(first, 2);
  wrap_expect_class_stat(0, ClassStatSent, 1, "EVENTS_SENT");
  wrap_expect_class_stat(1, ClassStatSent, 10, "EVENTS_SENT");
  wrap_expect_class_stat(0, ClassStatLate, 0, "LATE_FRAGS");
  wrap_expect_class_stat(1, ClassStatLate, 0, "LATE_FRAGS");
endtask
