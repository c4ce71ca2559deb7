// Scheduler testbench

module tb_evb_sched;
  import evb_pkg::*;

  localparam int unsigned MinCloseDelay = 8;
  localparam int unsigned TimeoutCycles = 3_000_000;

  // Cycles with events waiting and no handle released before a run is called stuck, far longer
  // than the slowest event takes at the heaviest stall
  localparam int unsigned StuckCycles = 20_000;

  // Close in to the event taken by an idle, ready output, counted as check_dispatch does
  localparam int unsigned IdleCloseToTakeMax = 2;

  typedef struct {
    bit          live;
    int          serial;
    open_rec_t   open;
    longint      open_cycle;
    int          want_dest;
    bit          close_queued;
    bit          closed;
    int          close_serial;
    longint      close_cycle;
    close_rec_t  rec;
    bit          sent;
    bit          done;
    dest_t       dest;
    int unsigned bytes;
  } event_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic open_valid;
  open_rec_t open_rec;
  logic [NumCommitSlots-1:0] closed_valid;
  close_rec_t [NumCommitSlots-1:0] closed;
  logic [NumDests-1:0] event_valid;
  event_rec_t [NumDests-1:0] event_rec;
  logic [NumDests-1:0] event_ready;
  logic [NumDests-1:0] done_valid;
  egress_done_t [NumDests-1:0] done;
  logic release_valid;
  handle_t release_handle;
  side_count_t [NumClasses-1:0] out_of_order_freed;
  logic idle;

  // Test settings
  string test_name;
  int seed;
  int num_events;
  int discard_pct;
  int stall_pct;
  bit ahead;

  // Reference state
  event_t events[NumHandles];
  handle_t free_handles[$];
  open_rec_t open_requests[$];
  close_rec_t close_requests[$];
  int open_serial;
  int close_serial;
  event_id_t next_id;
  int last_open_serial[NumDests][NumClasses];
  int last_close_serial[NumDests][NumClasses];
  int unsigned event_bytes[NumHandles];
  longint cycle;
  longint min_latency;
  bit measure_latency;
  longint max_latency;
  int errors;
  int opened;
  int sent_count;
  int discarded;
  int released;
  int policy_checked[3];
  longint unsigned class_bytes[NumClasses];
  bit egress_hold[NumDests];

  // Egress models, each holding one event being sent and, ahead, one more taken early
  bit egress_busy[NumDests];
  int egress_left[NumDests];
  handle_t egress_handle[NumDests];
  bit egress_next_valid[NumDests];
  handle_t egress_next_handle[NumDests];
  int back_to_back;
  int dones;

  evb_sched dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .open_valid_i    (open_valid),
      .open_i          (open_rec),
      .closed_valid_i  (closed_valid),
      .closed_i        (closed),
      .event_valid_o   (event_valid),
      .event_o         (event_rec),
      .event_ready_i   (event_ready),
      .done_valid_i    (done_valid),
      .done_i          (done),
      .release_valid_o (release_valid),
      .release_handle_o(release_handle),
      .out_of_order_freed_o(out_of_order_freed),
      .idle_o          (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Report a mismatch
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("tb_evb_sched: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Enabled destinations in ascending order, an empty mask meaning destination 0
  function automatic int enabled_count();
    int n;
    n = 0;
    for (int d = 0; d < NumDests; d++) begin
      if (cfg.dest_enable[d] || (cfg.dest_enable == '0 && d == 0)) n++;
    end
    return n;
  endfunction

  function automatic bit dest_enabled(int d);
    return cfg.dest_enable[d] || (cfg.dest_enable == '0 && d == 0);
  endfunction

  function automatic int modulo_dest(event_id_t id);
    int k;
    k = int'(id % enabled_count());
    for (int d = 0; d < NumDests; d++) begin
      if (dest_enabled(d)) begin
        if (k == 0) return d;
        k--;
      end
    end
    return -1;
  endfunction

  // Destination the specification fixes, or -1 where any enabled one is allowed
  function automatic int expected_dest(open_rec_t rec);
    case (cfg.cls[rec.cls].policy)
      PolicyHint:
      return (rec.hint_valid && cfg.mode == ModeTrigger) ? int'(rec.hint) : modulo_dest(
          rec.event_id
      );
      PolicyLeastLoaded: return -1;
      default: return modulo_dest(rec.event_id);
    endcase
  endfunction

  // Queue an open of a new event on a free handle
  function automatic handle_t request_open(class_t cls, int unsigned bytes);
    open_rec_t rec;
    handle_t   h;
    h = free_handles.pop_front();
    rec.handle = h;
    rec.event_id = next_id;
    next_id += $urandom_range(3, 1);
    rec.cls = cls;
    rec.bcid = bcid_t'($urandom);
    rec.hint = dest_t'($urandom);
    rec.hint_valid = chance(70);
    rec.out_of_order = 1'b0;
    open_requests.push_back(rec);
    event_bytes[h] = bytes;
    return h;
  endfunction

  // Queue the close of an open event
  function automatic void request_close(handle_t h, bit discard);
    close_rec_t rec;
    rec.handle = h;
    rec.reason = discard ? CloseTimedOut : CloseCompleted;
    rec.discard = discard;
    rec.received = port_mask_t'($urandom);
    rec.expected = rec.received | port_mask_t'($urandom);
    rec.status = event_status_t'($urandom);
    events[h].close_queued = 1;
    close_requests.push_back(rec);
  endfunction

  // Drive the queued opens and closes, one open and two closes per cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      open_valid <= 1'b0;
      open_rec <= open_rec_t'({$urandom, $urandom});
      closed_valid <= '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        closed[s] <= close_rec_t'({$urandom, $urandom});
      end

      if (open_requests.size() != 0 && chance(80)) begin
        open_rec_t rec;
        rec = open_requests.pop_front();
        open_valid <= 1'b1;
        open_rec   <= rec;
        events[rec.handle].live = 1;
        events[rec.handle].serial = open_serial++;
        events[rec.handle].open = rec;
        events[rec.handle].open_cycle = cycle + 1;
        events[rec.handle].want_dest = expected_dest(rec);
        events[rec.handle].close_queued = 0;
        events[rec.handle].closed = 0;
        events[rec.handle].sent = 0;
        events[rec.handle].done = 0;
        events[rec.handle].bytes = event_bytes[rec.handle];
        opened++;
      end

      for (int s = 0; s < NumCommitSlots; s++) begin
        if (close_requests.size() != 0 &&
            cycle + 1 >= events[close_requests[0].handle].open_cycle + MinCloseDelay &&
            events[close_requests[0].handle].live) begin
          close_rec_t rec;
          rec = close_requests.pop_front();
          closed_valid[s] <= 1'b1;
          closed[s] <= rec;
          events[rec.handle].closed = 1;
          events[rec.handle].close_serial = close_serial++;
          events[rec.handle].close_cycle = cycle + 1;
          events[rec.handle].rec = rec;
          if (rec.discard) discarded++;
        end
      end
    end
  end

  // Check a dispatched event and its order within its queue
  function automatic void check_dispatch(int d, event_rec_t rec);
    event_t e;
    int c;
    e = events[rec.handle];
    c = int'(rec.cls);
    if (!e.live || !e.closed || e.sent || e.rec.discard) begin
      fail($sformatf(
           "dispatch of handle %0d live %0d closed %0d sent %0d discard %0d",
           rec.handle,
           e.live,
           e.closed,
           e.sent,
           e.rec.discard
           ));
      return;
    end
    if (rec.event_id !== e.open.event_id || rec.cls !== e.open.cls || rec.bcid !== e.open.bcid ||
        rec.dest !== dest_t'(d) || rec.received !== e.rec.received ||
        rec.expected !== e.rec.expected || rec.status !== e.rec.status) begin
      fail($sformatf("record of handle %0d: got %p", rec.handle, rec));
    end
    if (e.want_dest >= 0 && e.want_dest != d) begin
      fail($sformatf("handle %0d went to destination %0d, expected %0d", rec.handle, d, e.want_dest
           ));
    end
    if (!dest_enabled(
            d
        ) && !(cfg.cls[c].policy == PolicyHint && e.open.hint_valid &&
               cfg.mode == ModeTrigger)) begin
      fail($sformatf("handle %0d went to disabled destination %0d", rec.handle, d));
    end
    policy_checked[cfg.cls[c].policy]++;
    if (cfg.cls[c].id_ordered) begin
      if (e.serial <= last_open_serial[d][c]) begin
        fail($sformatf("ID order broken on destination %0d class %0d", d, c));
      end
      last_open_serial[d][c] = e.serial;
    end else begin
      if (e.close_serial <= last_close_serial[d][c]) begin
        fail($sformatf("completion order broken on destination %0d class %0d", d, c));
      end
      last_close_serial[d][c] = e.close_serial;
    end
    if (cycle - e.close_cycle < min_latency) min_latency = cycle - e.close_cycle;
    if (measure_latency && cycle - e.close_cycle > max_latency) begin
      max_latency = cycle - e.close_cycle;
    end
    events[rec.handle].sent = 1;
    events[rec.handle].dest = dest_t'(d);
    sent_count++;
  endfunction

  // Model the egresses and watch the releases
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDests; d++) begin
        done_valid[d] <= 1'b0;
        done[d] <= egress_done_t'({$urandom, $urandom});
        if (event_valid[d] && event_ready[d] && egress_busy[d]) begin
          check_dispatch(d, event_rec[d]);
          egress_next_valid[d]  = 1;
          egress_next_handle[d] = event_rec[d].handle;
        end else if (event_valid[d] && event_ready[d]) begin
          check_dispatch(d, event_rec[d]);
          egress_busy[d]   = 1;
          egress_handle[d] = event_rec[d].handle;
          egress_left[d]   = events[event_rec[d].handle].bytes / BeatBytes;
        end
        if (egress_busy[d] && !egress_hold[d]) begin
          if (egress_left[d] > 0) begin
            egress_left[d]--;
          end else begin
            egress_done_t rec;
            rec.handle = egress_handle[d];
            rec.cls = events[egress_handle[d]].open.cls;
            rec.bytes = event_bytes_t'(events[egress_handle[d]].bytes);
            done_valid[d] <= 1'b1;
            done[d] <= rec;
            events[egress_handle[d]].done = 1;
            class_bytes[rec.cls] += rec.bytes;
            egress_busy[d] = 0;
            dones++;

            // Start the event taken ahead in the next cycle
            if (egress_next_valid[d]) begin
              egress_busy[d] = 1;
              egress_handle[d] = egress_next_handle[d];
              egress_left[d] = events[egress_next_handle[d]].bytes / BeatBytes;
              egress_next_valid[d] = 0;
              back_to_back++;
            end
          end
        end
        event_ready[d] <= (!egress_busy[d] || (ahead && !egress_next_valid[d])) && !chance(
            stall_pct
        );
      end

      if (release_valid) begin
        event_t e;
        e = events[release_handle];
        if (!e.live) begin
          fail($sformatf("release of handle %0d that is not in use", release_handle));
        end else if (!((e.closed && e.rec.discard) || e.done)) begin
          fail($sformatf(
               "early release of handle %0d closed %0d done %0d", release_handle, e.closed, e.done
               ));
        end else begin
          events[release_handle].live = 0;
          free_handles.push_back(release_handle);
          released++;
        end
      end
    end
  end

  // Set up one class
  function automatic void set_class(int c, bit id_ordered, dest_policy_e policy, int quantum);
    cfg.cls[c].id_ordered = id_ordered;
    cfg.cls[c].policy = policy;
    cfg.cls[c].quantum = 16'(quantum);
  endfunction

  // Wait until every event has been released
  task automatic drain(string what);
    longint start;
    start = cycle;
    while ((released < opened || open_requests.size() != 0 || close_requests.size() != 0) &&
           cycle < start + TimeoutCycles) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (released != opened || open_requests.size() != 0) begin
      fail($sformatf("%s: %0d opened, %0d released", what, opened, released));
    end
    if (!idle) fail($sformatf("%s: scheduler not idle after draining", what));
    $display("tb_evb_sched: %s drained at cycle %0d: %0d opened, %0d sent, %0d discarded", what,
             cycle, opened, sent_count, discarded);
  endtask

  // Random opens and closes of the configured classes
  task automatic random_traffic(int count);
    int issued;
    handle_t open_list[$];
    issued = 0;
    while (issued < count || open_list.size() != 0) begin
      @(posedge clk);
      if (issued < count && free_handles.size() > 4 && open_requests.size() < 4 && chance(40)) begin
        open_list.push_back(request_open(class_t'($urandom), $urandom_range(8000, 32)));
        issued++;
        if (issued % 500 == 0) begin
          $display("tb_evb_sched: %0d of %0d events opened, %0d sent, %0d released", issued, count,
                   sent_count, released);
        end
      end
      if (open_list.size() != 0 && close_requests.size() < 6 && chance(45)) begin
        int pick;
        pick = $urandom_range(open_list.size() - 1);
        if (events[open_list[pick]].live && cycle >= events[open_list[pick]].open_cycle) begin
          request_close(open_list[pick], chance(discard_pct));
          open_list.delete(pick);
        end
      end
    end
  endtask

  // Design-review case: a discarded middle event of an ID-ordered queue
  task automatic directed_discard_middle();
    handle_t a;
    handle_t b;
    handle_t c;
    handle_t d;
    int dest;
    cfg.dest_enable = 4'b0100;
    dest = 2;
    set_class(1, 1, PolicyModulo, 4096);
    a = request_open(1, 2048);
    b = request_open(1, 2048);
    c = request_open(1, 2048);
    repeat (20) @(posedge clk);

    // Send A and keep its destination busy
    egress_hold[dest] = 1;
    request_close(a, 0);
    while (!events[a].sent) @(posedge clk);
    $display("tb_evb_sched: A sent and held on destination %0d", dest);

    // Discard B while A is held, then close C
    request_close(b, 1);
    request_close(c, 0);
    repeat (40) @(posedge clk);
    if (events[c].sent) fail("C sent while A held its destination");
    if (events[b].live) begin
      fail("discarded B not released while A was held");
    end

    // Reuse B's handle at once for a later event of the same queue
    for (int i = 0; i < free_handles.size(); i++) begin
      if (free_handles[i] == b) begin
        free_handles.delete(i);
        break;
      end
    end
    free_handles.push_front(b);
    d = request_open(1, 1024);
    if (d != b) fail("handle B was not reused");
    repeat (20) @(posedge clk);
    request_close(d, 0);
    repeat (20) @(posedge clk);
    if (events[c].sent || events[d].sent) fail("later events sent while A held");

    // Let A finish, then C and D must follow in ID order
    egress_hold[dest] = 0;
    drain("discarded middle event");
    if (!events[c].done || !events[d].done) fail("C or D not sent after A");
    if (last_open_serial[dest][1] != events[d].serial) fail("D was not the last sent");
  endtask

  // Completion-ordered events one at a time, each to an idle and ready destination
  task automatic idle_latency(int count);
    handle_t h;
    stall_pct = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, 0, dest_policy_e'(c % 3), 8192);
    end
    measure_latency = 1'b1;
    max_latency = 0;
    for (int i = 0; i < count; i++) begin
      h = request_open(class_t'($urandom), $urandom_range(512, 32));
      while (!events[h].live || cycle < events[h].open_cycle + MinCloseDelay) @(posedge clk);
      request_close(h, 0);
      while (events[h].live) @(posedge clk);
      repeat ($urandom_range(3)) @(posedge clk);
    end
    measure_latency = 1'b0;
    drain("idle latency");
    $display(
        "tb_evb_sched: longest time from close to the event taken by an idle output: %0d cycles",
        max_latency);
    if (max_latency > IdleCloseToTakeMax) begin
      fail($sformatf(
           "close to event taken in %0d cycles on an idle output, limit %0d",
           max_latency,
           IdleCloseToTakeMax
           ));
    end
  endtask

  // Backlogged events on one destination, each offered while the one before is sent
  task automatic back_to_back_events(int count);
    int queued;
    int issued;
    int first_dones;
    int first_back_to_back;
    cfg.dest_enable = 4'b0001;
    stall_pct = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], PolicyModulo, 1024 << c);
    end
    issued = 0;
    first_dones = dones;
    first_back_to_back = back_to_back;
    while (issued < count) begin
      @(posedge clk);
      queued = 0;
      for (int h = 0; h < NumHandles; h++) begin
        if (events[h].live && !events[h].sent) queued++;
      end
      queued += open_requests.size();
      if (queued < 8 && free_handles.size() > 8) begin
        handle_t h;
        h = request_open(class_t'($urandom), 32 * $urandom_range(64, 16));
        request_close(h, 0);
        issued++;
      end
    end
    drain("back to back");
    $display("tb_evb_sched: %0d of %0d events found their successor already taken",
             back_to_back - first_back_to_back, dones - first_dones);
    if (back_to_back - first_back_to_back < dones - first_dones - 1) begin
      fail($sformatf(
           "only %0d of %0d events were followed without a gap",
           back_to_back - first_back_to_back,
           dones - first_dones
           ));
    end
  endtask

  // Shares of four always-busy classes on one destination
  task automatic drr_shares(int count);
    int quanta[NumClasses] = '{2048, 4096, 8192, 16384};
    int queued[NumClasses];
    int issued;
    longint unsigned total;
    longint unsigned start_bytes[NumClasses];
    int quantum_sum;
    cfg.dest_enable = 4'b0001;
    quantum_sum = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, 0, PolicyModulo, quanta[c]);
      quantum_sum += quanta[c];
    end
    issued = 0;

    // Keep every class backlogged
    while (issued < count) begin
      @(posedge clk);
      for (int c = 0; c < NumClasses; c++) begin
        queued[c] = 0;
      end
      for (int h = 0; h < NumHandles; h++) begin
        if (events[h].live && !events[h].sent) queued[events[h].open.cls]++;
      end
      foreach (open_requests[i]) queued[open_requests[i].cls]++;
      for (int c = 0; c < NumClasses; c++) begin
        if (queued[c] < 6 && free_handles.size() > 8) begin
          handle_t h;
          h = request_open(class_t'(c), 32 * $urandom_range(400, 8));
          request_close(h, 0);
          issued++;
        end
      end
      if (issued == count / 10) begin
        for (int c = 0; c < NumClasses; c++) start_bytes[c] = class_bytes[c];
      end
    end

    // Measure over the backlogged window, leaving out the start
    total = 0;
    for (int c = 0; c < NumClasses; c++) begin
      start_bytes[c] = class_bytes[c] - start_bytes[c];
      total += start_bytes[c];
    end
    for (int c = 0; c < NumClasses; c++) begin
      real share;
      real target;
      share  = real'(start_bytes[c]) / real'(total);
      target = real'(quanta[c]) / real'(quantum_sum);
      $display("tb_evb_sched: class %0d quantum %0d: %0d bytes, share %0.4f, target %0.4f", c,
               quanta[c], start_bytes[c], share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("class %0d share %0.4f is not within 5%% of %0.4f", c, share, target));
      end
    end
    drain("DRR shares");
  endtask

  // Reset in mid-traffic, then an open in the first cycle after reset
  task automatic reset_midway();
    open_rec_t rec;
    fork
      random_traffic(num_events);
    join_none
    repeat (2000) @(posedge clk);
    disable fork;
    $display("tb_evb_sched: reset at cycle %0d with %0d opened and %0d released", cycle, opened,
             released);
    rst_n <= 1'b0;
    @(posedge clk);

    // Forget every event, as the reset does
    open_requests  = {};
    close_requests = {};
    free_handles   = {};
    for (int h = 0; h < NumHandles; h++) begin
      events[h].live = 0;
      free_handles.push_back(handle_t'(h));
    end
    for (int d = 0; d < NumDests; d++) begin
      egress_busy[d] = 0;
      egress_next_valid[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        last_open_serial[d][c]  = -1;
        last_close_serial[d][c] = -1;
      end
    end
    opened = 0;
    released = 0;
    sent_count = 0;
    discarded = 0;
    repeat (2) @(posedge clk);
    open_valid   <= 1'b0;
    closed_valid <= '0;
    event_ready  <= '0;
    done_valid   <= '0;
    @(negedge clk);
    if (!idle) fail("not idle in reset");

    // Release the reset and open an event in the same cycle
    rst_n = 1'b1;
    rec = '{
        handle: free_handles.pop_front(),
        event_id: next_id,
        cls: 0,
        bcid: 12'h5A5,
        hint: 1,
        hint_valid: 1,
        out_of_order: 0
    };
    next_id++;
    event_bytes[rec.handle] = 256;
    open_valid = 1'b1;
    open_rec = rec;
    events[rec.handle].live = 1;
    events[rec.handle].serial = open_serial++;
    events[rec.handle].open = rec;
    events[rec.handle].open_cycle = cycle;
    events[rec.handle].want_dest = expected_dest(rec);
    events[rec.handle].closed = 0;
    events[rec.handle].sent = 0;
    events[rec.handle].done = 0;
    events[rec.handle].bytes = 256;
    opened++;
    repeat (MinCloseDelay + 2) @(posedge clk);
    request_close(rec.handle, 0);
    random_traffic(num_events / 2);
    drain("after reset");
    if (!events[rec.handle].done) fail("event opened in the first cycle after reset was not sent");
  endtask

  // Stop a run that has events waiting and releases none
  initial begin
    longint quiet_since;
    int released_before;
    quiet_since = 0;
    released_before = 0;
    forever begin
      @(posedge clk);
      if (released != released_before || released == opened) begin
        released_before = released;
        quiet_since = cycle;
      end else if (cycle - quiet_since > StuckCycles) begin
        fail($sformatf(
             "no handle released for %0d cycles, %0d opened and %0d released",
             StuckCycles,
             opened,
             released
             ));
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("events=%d", num_events)) num_events = 3000;
    if (!$value$plusargs("discard=%d", discard_pct)) discard_pct = 10;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    ahead = $test$plusargs("ahead");
    void'($urandom(seed));
    $display("tb_evb_sched: test %s, seed %0d, %0d events, egress takes ahead %0d", test_name,
             seed, num_events, ahead);

    cycle = 0;
    min_latency = 1000000;
    measure_latency = 1'b0;
    max_latency = 0;
    errors = 0;
    opened = 0;
    sent_count = 0;
    discarded = 0;
    released = 0;
    open_serial = 0;
    close_serial = 0;
    next_id = 32'hFFFF_FF00;
    for (int h = 0; h < NumHandles; h++) begin
      events[h].live = 0;
      free_handles.push_back(handle_t'(h));
    end
    back_to_back = 0;
    dones = 0;
    for (int d = 0; d < NumDests; d++) begin
      egress_busy[d] = 0;
      egress_next_valid[d] = 0;
      egress_hold[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        last_open_serial[d][c]  = -1;
        last_close_serial[d][c] = -1;
      end
    end
    foreach (class_bytes[c]) class_bytes[c] = 0;
    foreach (policy_checked[p]) policy_checked[p] = 0;

    cfg = '0;
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], dest_policy_e'(c % 3), 8192);
    end
    open_valid = 1'b0;
    open_rec = '0;
    closed_valid = '0;
    closed = '0;
    event_ready = '0;
    done_valid = '0;
    done = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");

    case (test_name)
      "o2": directed_discard_middle();
      "reset": reset_midway();
      "drr": drr_shares(num_events);
      "latency": idle_latency(num_events);
      "ahead": back_to_back_events(num_events);
      "policies": begin
        // Each policy in trigger mode, then hint falling back in data mode
        cfg.dest_enable = 4'b1011;
        set_class(0, 0, PolicyHint, 8192);
        set_class(1, 0, PolicyModulo, 8192);
        set_class(2, 0, PolicyLeastLoaded, 8192);
        set_class(3, 1, PolicyModulo, 8192);
        random_traffic(num_events / 2);
        drain("trigger mode");
        cfg.mode = ModeData;
        cfg.dest_enable = 4'b0110;
        set_class(0, 1, PolicyHint, 8192);
        set_class(1, 0, PolicyHint, 8192);
        random_traffic(num_events / 4);
        drain("data mode");
        cfg.dest_enable = 4'b0000;
        random_traffic(num_events / 4);
        drain("empty destination mask");
        $display("tb_evb_sched: dispatches checked per policy: hint %0d, modulo %0d, least %0d",
                 policy_checked[0], policy_checked[1], policy_checked[2]);
        if (policy_checked[0] == 0 || policy_checked[1] == 0 || policy_checked[2] == 0) begin
          fail("a policy was never exercised");
        end
      end
      default: begin
        // Mixed orders and policies with discards and stalls
        random_traffic(num_events);
        drain("random");
      end
    endcase

    $display("tb_evb_sched: %0d opened, %0d sent, %0d discarded, %0d released, errors %0d", opened,
             sent_count, discarded, released, errors);
    $display("tb_evb_sched: shortest time from close to the event taken by its output: %0d cycles",
             min_latency);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
