// Scheduler testbench: monitoring copies

  typedef struct {
    handle_t     handle;
    longint      due;
    cell_count_t unreached;
  } walk_t;

  // Admission and walker models
  longint mon_cap;
  longint mon_shared;
  longint mon_charged;
  longint mon_total_charged;
  longint mon_total_returned;
  longint mon_total_unreached;
  longint mon_total_leaked;
  longint mon_last_return;
  int mon_return_count;
  longint prev_room;
  logic [NumCommitSlots-1:0] prev_charge_valid;
  cell_count_t [NumCommitSlots-1:0] prev_charge_cells;
  int walk_stall_pct;
  int walk_leak_pct;
  walk_t walk_jobs[$];
  bit walk_meet;
  bit egress_refuse[NumDests];

  // Reference state of the monitoring choice
  int mon_count[NumClasses];
  handle_t stat_pending[$];
  handle_t copy_order[$];
  int chosen_count[NumClasses];
  int mon_only_count;
  int rtl_monitored[NumClasses];
  int copies_made[NumClasses];
  int skips_queue[NumClasses];
  int skips_charge[NumClasses];
  int copies_offered;
  int copies_sent;
  int copies_done;
  int kept_count;
  int unkept_count;
  int walks_issued;
  int walks_done;
  int whole_returns_expected;
  longint unsigned mon_bytes;

  // Cycles in which both commit slots carry a close chosen for a copy, and in which both slots
  // report a copy
  int paired_choices;
  int paired_copies;

  function automatic void clear_mon_fields(handle_t h);
    events[h].chosen = 0;
    events[h].mon_only = 0;
    events[h].copied = 0;
    events[h].copy_offered = 0;
    events[h].copy_sent = 0;
    events[h].copy_done = 0;
    events[h].offered = 0;
    events[h].keep = 0;
    events[h].walk_issued = 0;
    events[h].walk_done = 0;
    events[h].frozen = 0;
    events[h].unfrozen = 0;
    events[h].spy_returned = 0;
  endfunction

  // Forget every copy, charge and walk, as a reset does
  function automatic void clear_mon_model();
    mon_charged = 0;
    mon_total_charged = 0;
    mon_total_returned = 0;
    mon_total_unreached = 0;
    mon_total_leaked = 0;
    mon_last_return = -1;
    mon_return_count = 0;
    prev_room = 0;
    prev_charge_valid = '0;
    walk_jobs = {};
    walk_meet = 0;
    stat_pending = {};
    copy_order = {};
    mon_only_count = 0;
    copies_offered = 0;
    copies_sent = 0;
    copies_done = 0;
    kept_count = 0;
    unkept_count = 0;
    walks_issued = 0;
    walks_done = 0;
    whole_returns_expected = 0;
    mon_bytes = 0;
    paired_choices = 0;
    paired_copies = 0;
    for (int c = 0; c < NumClasses; c++) begin
      mon_count[c] = 0;
      chosen_count[c] = 0;
      rtl_monitored[c] = 0;
      copies_made[c] = 0;
      skips_queue[c] = 0;
      skips_charge[c] = 0;
    end
  endfunction

  // Count a close against its class prescale; every Nth sent event is chosen
  function automatic void model_choice(handle_t h, bit discard);
    class_t c;
    int prescale;
    c = events[h].open.cls;
    prescale = int'(cfg.cls[c].mon_prescale);
    if (discard || prescale == 0) return;
    mon_count[c]++;
    if (mon_count[c] < prescale) return;
    mon_count[c] = 0;
    chosen_count[c]++;
    events[h].chosen = 1;
    if (events[h].want_dest < 0) begin
      fail($sformatf("handle %0d chosen with no fixed destination", h));
    end else if (events[h].want_dest == int'(cfg.mon_dest)) begin
      events[h].mon_only = 1;
      mon_only_count++;
    end else begin
      stat_pending.push_back(h);
    end
  endfunction

  // Clear the counts with a run start
  task automatic pulse_run_start();
    @(posedge clk);
    run_start <= 1'b1;
    for (int c = 0; c < NumClasses; c++) mon_count[c] = 0;
    @(posedge clk);
    run_start <= 1'b0;
  endtask

  // Note the first offer of each primary and copy
  function automatic void note_offer(int d, event_rec_t rec);
    if (rec.copy) begin
      if (!events[rec.handle].copy_offered) begin
        events[rec.handle].copy_offered = 1;
        copies_offered++;
      end
    end else if (!events[rec.handle].offered) begin
      events[rec.handle].offered = 1;
      events[rec.handle].offer_cycle = cycle;
      spy_judge(d, rec);
    end
  endfunction

  // Check the header bits of a primary against the copy's progress and the spy's freeze, which
  // was judged as the record was first offered
  function automatic void check_primary_bits(int d, event_rec_t rec);
    event_t e;
    bit copy_before;
    bit copy_after;
    e = events[rec.handle];
    if (rec.monitored !== (e.chosen && e.mon_only)) begin
      fail($sformatf("primary of handle %0d on destination %0d: monitored %0d, expected %0d",
                     rec.handle, d, rec.monitored, e.chosen && e.mon_only));
    end
    events[rec.handle].keep = rec.keep;
    if (rec.keep) kept_count++;
    if (!e.copied) begin
      if (rec.keep !== e.frozen) begin
        fail($sformatf("primary of handle %0d with no copy: keep %0d, frozen %0d", rec.handle,
                       rec.keep, e.frozen));
      end
      return;
    end
    copy_after  = !e.copy_done || e.copy_done_cycle >= e.offer_cycle;
    copy_before = e.copy_done && e.copy_done_cycle + OfferLag + 2 < e.offer_cycle;
    if (copy_after && !rec.keep) begin
      fail($sformatf("primary of handle %0d not kept while its copy is pending", rec.handle));
    end
    if (copy_before && rec.keep && !e.frozen) begin
      fail($sformatf("primary of handle %0d kept after its copy was done", rec.handle));
    end
    if (e.frozen && !rec.keep) fail($sformatf("frozen primary of handle %0d not kept", rec.handle));
    if (!rec.keep) begin
      unkept_count++;
      whole_returns_expected++;
    end
  endfunction

  // Check a copy: its order, its route and its header
  function automatic void check_copy(int d, event_rec_t rec);
    event_t e;
    e = events[rec.handle];
    if (d != int'(cfg.mon_dest)) fail($sformatf("copy of handle %0d on destination %0d", rec.handle, d));
    if (!e.live || !e.copied || e.copy_sent) begin
      fail($sformatf("copy of handle %0d live %0d copied %0d sent %0d", rec.handle, e.live,
                     e.copied, e.copy_sent));
      return;
    end
    if (copy_order.size() == 0 || copy_order[0] != rec.handle) begin
      fail($sformatf("copy of handle %0d out of choice order", rec.handle));
    end else begin
      void'(copy_order.pop_front());
    end
    if (!rec.copy || !rec.monitored || !rec.keep) begin
      fail($sformatf("copy of handle %0d with copy %0d monitored %0d keep %0d", rec.handle,
                     rec.copy, rec.monitored, rec.keep));
    end
    if (int'(rec.dest) != e.want_dest || rec.event_id !== e.open.event_id ||
        rec.cls !== e.open.cls || rec.bcid !== e.open.bcid || rec.received !== e.rec.received ||
        rec.expected !== e.rec.expected || rec.status !== e.rec.status) begin
      fail($sformatf("copy record of handle %0d: got %p", rec.handle, rec));
    end
    events[rec.handle].copy_sent = 1;
    copies_sent++;
  endfunction

  function automatic void note_copy_done(handle_t h);
    if (!events[h].copy_sent || events[h].copy_done) begin
      fail($sformatf("copy done of handle %0d sent %0d done %0d", h, events[h].copy_sent,
                     events[h].copy_done));
    end
    events[h].copy_done = 1;
    events[h].copy_done_cycle = cycle;
    copies_done++;
  endfunction

  // Model admission: the room is the cap less the charge, and never above the free shared cells
  always @(posedge clk) begin
    if (rst_n) begin
      longint sum;
      longint room;
      sum = 0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (mon_charge_valid[s]) begin
          sum += longint'(mon_charge_cells[s]);
        end
      end
      if (sum > longint'(mon_room)) begin
        fail($sformatf("charges of %0d cells against a room of %0d", sum, mon_room));
      end
      mon_charged += sum;
      mon_total_charged += sum;
      if (mon_return_valid) begin
        mon_charged -= longint'(mon_return_cells);
        mon_total_returned += longint'(mon_return_cells);
        mon_last_return = longint'(mon_return_cells);
        mon_return_count++;
        if (mon_charged < 0) fail($sformatf("returns exceed charges by %0d cells", -mon_charged));
      end

      // Take the walk's unreached cells once, with the returns of the walk done a cycle before
      check_walk_returns();

      // Judge the outcomes reported for the choices of the cycle before
      if (mon_stat.copied == '1) paired_copies++;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (mon_stat.copied[s] || mon_stat.skip_queue[s] || mon_stat.skip_charge[s]) begin
          check_outcome(s);
        end else if (prev_charge_valid[s]) begin
          fail($sformatf("charge on slot %0d with no copy reported", s));
        end
      end

      // Judge the spy's matches of the cycle before against the copies decided with them
      check_spy_fits();

      prev_room = longint'(mon_room);
      prev_charge_valid = mon_charge_valid;
      prev_charge_cells = mon_charge_cells;
      room = mon_cap - mon_charged;
      if (room > mon_shared) room = mon_shared;
      if (room < 0) room = 0;
      mon_room <= cell_count_t'(room);
      step_spy_room();
    end
  end

  // Match an outcome with the oldest chosen event waiting for one
  function automatic void check_outcome(int s);
    handle_t h;
    class_t c;
    longint need;
    if ((int'(mon_stat.copied[s]) + int'(mon_stat.skip_queue[s]) + int'(mon_stat.skip_charge[s])) != 1)
    begin
      fail($sformatf("slot %0d reports more than one outcome", s));
    end
    if (stat_pending.size() == 0) begin
      fail($sformatf("outcome on slot %0d with no chosen event", s));
      return;
    end
    h = stat_pending.pop_front();
    c = events[h].open.cls;
    if (mon_stat.cls[s] != c) begin
      fail($sformatf("outcome of handle %0d for class %0d, expected %0d", h, mon_stat.cls[s], c));
    end
    need = longint'(cfg.cls[c].max_event_cells);
    if (s == 1 && prev_charge_valid[0]) need += longint'(prev_charge_cells[0]);
    if (mon_stat.copied[s]) begin
      copies_made[c]++;
      events[h].copied = 1;
      copy_order.push_back(h);
      if (!prev_charge_valid[s] || prev_charge_cells[s] != cfg.cls[c].max_event_cells) begin
        fail($sformatf("copy of handle %0d charged %0d/%0d, expected %0d cells", h,
                       prev_charge_valid[s], prev_charge_cells[s], cfg.cls[c].max_event_cells));
      end
      if (need > prev_room) fail($sformatf("copy of handle %0d made without room", h));
    end else begin
      if (prev_charge_valid[s]) fail($sformatf("skip of handle %0d charged", h));
    end
    if (mon_stat.skip_charge[s]) begin
      skips_charge[c]++;
      if (need <= prev_room) begin
        fail($sformatf("handle %0d skipped for its charge of %0d with %0d cells of room", h, need,
                       prev_room));
      end
    end
    if (mon_stat.skip_queue[s]) skips_queue[c]++;
  endfunction

  // Model the walker: take held jobs, check them, and finish them after a while. With walk_meet
  // set, a job waits for the next copy done on an output and finishes in the cycle after it,
  // which is when the copy's whole charge returns if its primary has not started.
  always @(posedge clk) begin
    if (rst_n) begin
      walk_done_valid <= 1'b0;
      walk_done <= walk_done_t'({$urandom, $urandom});
      if (release_walk_valid && release_walk_ready) begin
        walk_t job;
        event_t e;
        e = events[release_walk.handle];
        if (!e.live || !e.keep || (e.copied && !e.copy_done) || !e.done || e.walk_issued ||
            (!e.copied && !e.frozen) || (e.frozen && !e.unfrozen)) begin
          fail($sformatf("walk of handle %0d live %0d copied %0d keep %0d copy done %0d done %0d issued %0d frozen %0d released %0d",
                         release_walk.handle, e.live, e.copied, e.keep, e.copy_done, e.done,
                         e.walk_issued, e.frozen, e.unfrozen));
        end
        if (!release_walk.held || release_walk.ports !== e.rec.received ||
            release_walk.cls !== e.open.cls) begin
          fail($sformatf("walk job of handle %0d: got %p", release_walk.handle, release_walk));
        end
        events[release_walk.handle].walk_issued = 1;
        walks_issued++;
        job.handle = release_walk.handle;
        job.due = walk_meet ? cycle + TimeoutCycles : cycle + $urandom_range(20, 1);
        job.unreached = chance(walk_leak_pct) ?
            cell_count_t'($urandom_range(int'(cfg.cls[e.open.cls].max_event_cells), 1)) : '0;
        walk_jobs.push_back(job);
      end
      if (walk_meet && walk_jobs.size() != 0) begin
        for (int d = 0; d < NumDests; d++) begin
          if (done_valid[d] && done[d].copy) walk_jobs[0].due = cycle;
        end
      end
      if (walk_jobs.size() != 0 && walk_jobs[0].due <= cycle) begin
        walk_t job;
        job = walk_jobs.pop_front();
        walk_done_valid <= 1'b1;
        walk_done <= '{handle: job.handle, held: 1'b1, unreached: job.unreached};
        walk_done_sent.push_back('{handle: job.handle, due: cycle + 2, unreached: job.unreached});
        events[job.handle].walk_done = 1;
        mon_total_unreached += longint'(job.unreached);
        walks_done++;
      end
      release_walk_ready <= !chance(walk_stall_pct);
    end
  end

  // Count primaries sent with the monitored bit, for the choice counts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDests; d++) begin
        if (event_valid[d] && event_ready[d] && !event_rec[d].copy && event_rec[d].monitored) begin
          rtl_monitored[event_rec[d].cls]++;
        end
      end
    end
  end

  // Check that every copy, charge and walk has come to its end
  function automatic void check_mon_drained(string what);
    longint expected_return;
    if (stat_pending.size() != 0) fail($sformatf("%s: %0d choices with no outcome", what, stat_pending.size()));
    if (copy_order.size() != 0) fail($sformatf("%s: %0d copies never sent", what, copy_order.size()));
    if (copies_done != copies_made.sum()) begin
      fail($sformatf("%s: %0d copies made, %0d done", what, copies_made.sum(), copies_done));
    end
    if (walks_issued != kept_count || walks_done != kept_count || walk_jobs.size() != 0) begin
      fail($sformatf("%s: %0d kept primaries, %0d walks issued, %0d done", what, kept_count,
                     walks_issued, walks_done));
    end
    expected_return = mon_total_charged;
    if (mon_total_returned != expected_return || mon_charged != 0 ||
        mon_total_leaked != mon_total_unreached || walk_done_sent.size() != 0) begin
      fail($sformatf("%s: %0d cells charged, %0d returned, %0d unreached, %0d leaked", what,
                     mon_total_charged, mon_total_returned, mon_total_unreached,
                     mon_total_leaked));
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (chosen_count[c] != copies_made[c] + skips_queue[c] + skips_charge[c] + rtl_monitored[c])
      begin
        fail($sformatf("%s: class %0d: %0d chosen, %0d copies, %0d skips, %0d sent monitored",
                       what, c, chosen_count[c], copies_made[c],
                       skips_queue[c] + skips_charge[c], rtl_monitored[c]));
      end
    end
  endfunction

  function automatic void report_mon();
    $display("tb_evb_sched: monitoring: %0d chosen, %0d copies, %0d skipped for the queue, %0d for the charge, %0d sent monitored",
             chosen_count.sum(), copies_made.sum(), skips_queue.sum(), skips_charge.sum(),
             rtl_monitored.sum());
    $display("tb_evb_sched: monitoring: %0d primaries kept, %0d not kept, %0d walks, %0d cells charged, %0d returned, %0d unreached",
             kept_count, unkept_count, walks_done, mon_total_charged, mon_total_returned,
             mon_total_unreached);
  endfunction

  // Set up monitoring at one destination with a cap and the free shared cells
  task automatic mon_setup(int mon_dest, longint cap, longint shared, int quantum);
    // Turn off the bound order checks, which model a scheduler without copies; the checks of this
    // testbench still cover the order and records of every primary. Their results are forced
    // rather than the checker being turned off by $assertoff, because Verilator applies $assertoff
    // to every assertion and cover of the design, whatever scope it is given.
    force dut.u_sched_check.order_ok = '1;
    force dut.u_sched_check.monotonic_ok = '1;
    force dut.u_sched_check.sent_ok = '1;
    force dut.u_sched_check.once_ok = '1;
    force dut.u_sched_check.fields_ok = '1;
    force dut.u_sched_check.id_ok = '1;
    force dut.u_sched_check.release_ok = 1'b1;
    force dut.u_sched_check.idle_late = '0;
    $display("tb_evb_sched: bound scheduler checks off for monitoring");
    cfg.mon_dest = dest_t'(mon_dest);
    cfg.mon_cells = cell_count_t'(cap);
    cfg.mon_quantum = 16'(quantum);
    mon_cap = cap;
    mon_shared = shared;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].max_event_cells = cell_count_t'(8 + 4 * c);
      cfg.cls[c].mon_prescale = '0;
    end
    walk_stall_pct = 20;
    walk_leak_pct = 0;
  endtask

  // Queue an open whose destination is set by the hint
  function automatic handle_t request_open_to(class_t cls, int unsigned bytes, int dest);
    handle_t h;
    h = request_open(cls, bytes);
    open_requests[$].hint = dest_t'(dest);
    open_requests[$].hint_valid = 1'b1;
    return h;
  endfunction

  // Open events of one class to one destination and close them together, two per cycle
  task automatic burst(class_t cls, int count, int dest, int unsigned bytes, output handle_t hs[$]);
    hs = {};
    for (int i = 0; i < count; i++) hs.push_back(request_open_to(cls, bytes, dest));
    wait_opens();
    repeat (MinCloseDelay) @(posedge clk);
    foreach (hs[i]) request_close(hs[i], 0);
    while (close_requests.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Every sent event of a class with prescale 1 and of others with larger prescales
  task automatic mon_basic();
    mon_setup(3, 4000, 4000, 8192);
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) set_class(c, c[0], PolicyModulo, 8192);
    cfg.cls[0].mon_prescale = 1;
    cfg.cls[1].mon_prescale = 2;
    cfg.cls[2].mon_prescale = 3;
    random_traffic(num_events);
    drain("monitoring basic");
    if (copies_made.sum() == 0 || rtl_monitored.sum() == 0) fail("no copy or no monitored primary");
    if (chosen_count[3] != 0) fail("class 3 chosen with monitoring off");
  endtask

  // Counts across two closes per cycle, a run start and a newly loaded prescale
  task automatic mon_count_test();
    handle_t hs[$];
    int expected;
    mon_setup(3, 4000, 4000, 8192);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1001;
    set_class(0, 0, PolicyHint, 8192);
    cfg.cls[0].mon_prescale = 3;

    // Seven events: the third and sixth are chosen, one is left in the count
    burst(0, 7, 0, 256, hs);
    pulse_run_start();

    // Two after the run start are not enough, a third is chosen
    burst(0, 2, 0, 256, hs);
    burst(0, 1, 3, 256, hs);

    // Two more, then a lower prescale chooses the next event at once
    burst(0, 2, 0, 256, hs);
    cfg.cls[0].mon_prescale = 2;
    burst(0, 1, 0, 256, hs);

    // Every event with a prescale of one, two in a cycle
    cfg.cls[0].mon_prescale = 1;
    burst(0, 6, 0, 256, hs);
    drain("monitoring counts");
    expected = 2 + 1 + 1 + 6;
    if (copies_made[0] + skips_queue[0] + skips_charge[0] + rtl_monitored[0] != expected) begin
      fail($sformatf("%0d events chosen, expected %0d", copies_made[0] + skips_queue[0] +
                     skips_charge[0] + rtl_monitored[0], expected));
    end
    if (rtl_monitored[0] != 1) fail($sformatf("%0d primaries sent monitored, expected 1", rtl_monitored[0]));
  endtask

  // A stalled monitoring destination fills the monitor queue
  task automatic mon_queue_full();
    handle_t hs[$];
    int total;
    mon_setup(3, 30000, 30000, 8192);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1001;
    set_class(0, 0, PolicyHint, 8192);
    cfg.cls[0].mon_prescale = 1;
    egress_refuse[3] = 1;
    total = (NumHandles < 40) ? NumHandles - 8 : 30;
    burst(0, total, 0, 512, hs);
    repeat (200) @(posedge clk);
    $display("tb_evb_sched: queue full: %0d copies, %0d offered, %0d skipped for the queue",
             copies_made[0], copies_offered, skips_queue[0]);
    if (copies_made[0] - copies_offered != int'(MonQueueDepth)) begin
      fail($sformatf("%0d copies waiting with the output stalled, expected %0d",
                     copies_made[0] - copies_offered, MonQueueDepth));
    end
    if (skips_queue[0] != total - copies_made[0] || skips_charge[0] != 0) begin
      fail($sformatf("%0d skips for the queue and %0d for the charge, expected %0d and 0",
                     skips_queue[0], skips_charge[0], total - copies_made[0]));
    end
    if (idle) fail("idle while copies wait");
    egress_refuse[3] = 0;
    drain("monitor queue full");
  endtask

  // The charge room and the free shared cells limit the copies
  task automatic mon_charge_limit();
    handle_t hs[$];
    mon_setup(3, 0, 30000, 8192);
    mon_cap = 3 * 8 + 5;
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1001;
    set_class(0, 0, PolicyHint, 8192);
    cfg.cls[0].mon_prescale = 1;
    egress_refuse[3] = 1;
    burst(0, 10, 0, 512, hs);
    repeat (100) @(posedge clk);
    if (copies_made[0] != 3 || skips_charge[0] != 7 || skips_queue[0] != 0) begin
      fail($sformatf("%0d copies and %0d skips for the charge, expected 3 and 7", copies_made[0],
                     skips_charge[0]));
    end
    if (mon_charged != 24) fail($sformatf("%0d cells charged, expected 24", mon_charged));

    // No free shared cells: every copy is skipped for its charge
    egress_refuse[3] = 0;
    drain("charge cap");
    mon_shared = 0;
    burst(0, 4, 0, 512, hs);
    drain("no shared cells");
    if (copies_made[0] != 3 || skips_charge[0] != 11) begin
      fail($sformatf("%0d copies and %0d skips for the charge, expected 3 and 11", copies_made[0],
                     skips_charge[0]));
    end

    // Room for one of two events that close together: the first takes it
    mon_shared = 30000;
    mon_cap = mon_charged + 8 + 7;
    burst(0, 2, 0, 512, hs);
    drain("room for one of two");
    if (copies_made[0] != 4 || skips_charge[0] != 12) begin
      fail($sformatf("%0d copies and %0d skips for the charge, expected 4 and 12", copies_made[0],
                     skips_charge[0]));
    end
  endtask

  // The orders in which a copy and its primary finish
  task automatic mon_hold_orders();
    handle_t hs[$];
    int walks_before;
    mon_setup(3, 30000, 30000, 8192);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1001;
    set_class(1, 0, PolicyHint, 8192);
    set_class(2, 0, PolicyHint, 8192);
    cfg.cls[1].mon_prescale = 1;
    stall_pct = 0;

    // Copy done before the primary starts: the whole charge returns, no walk. An event of an
    // unmonitored class is offered first and not taken, which holds the primary in its queue.
    egress_refuse[0] = 1;
    walks_before = walks_done;
    burst(2, 1, 0, 256, hs);
    burst(1, 1, 0, 256, hs);
    while (!events[hs[0]].copy_done) @(posedge clk);
    repeat (10) @(posedge clk);
    if (mon_last_return != 12 || mon_charged != 0) begin
      fail($sformatf("copy done first: return %0d, charged %0d, expected 12 and 0",
                     mon_last_return, mon_charged));
    end
    egress_refuse[0] = 0;
    drain("copy before primary");
    if (events[hs[0]].keep || walks_done != walks_before) fail("primary kept after its copy");
    if (unkept_count != 1) fail($sformatf("%0d primaries sent without keep, expected 1", unkept_count));

    // Primary done before the copy: the walk frees the cells, returns the charge and reports
    // the cells it could not reach
    egress_refuse[3] = 1;
    walk_leak_pct = 100;
    burst(1, 1, 0, 256, hs);
    while (!events[hs[0]].done) @(posedge clk);
    repeat (20) @(posedge clk);
    if (walks_issued != walks_before || !events[hs[0]].live) fail("walk issued before the copy");
    egress_refuse[3] = 0;
    while (events[hs[0]].live) @(posedge clk);
    repeat (4) @(posedge clk);
    if (walks_done != walks_before + 1) fail("no walk for a kept primary");
    if (mon_charged != 0 || mon_total_leaked != mon_total_unreached) begin
      fail("charge not returned whole or unreached cells not reported as leaked");
    end
    walk_leak_pct = 0;
    drain("primary before copy");

    // Both sends racing, many times
    for (int i = 0; i < 40; i++) begin
      burst(1, 2, 0, 32 * $urandom_range(4, 1), hs);
      repeat ($urandom_range(6)) @(posedge clk);
    end
    drain("copy and primary racing");

    // The primary taken around the cycle its copy finishes: a held event of an unmonitored class
    // keeps the primary queued until the hold ends near the end of the copy
    for (int i = 0; i < 60; i++) begin
      handle_t filler[$];
      egress_refuse[0] = 1;
      burst(2, 1, 0, 64, filler);
      burst(1, 1, 0, 32 * 8, hs);
      while (!events[hs[0]].copy_sent) @(posedge clk);
      repeat (8 + $urandom_range(4) - 2) @(posedge clk);
      egress_refuse[0] = 0;
      while (events[hs[0]].live) @(posedge clk);
    end
    drain("primary taken as its copy finishes");

    // The primary and the copy finishing around the same cycle: the copy starts when an event of
    // random length, closed with the chosen one, ends at the monitoring destination, and the
    // primary's output takes it after a random hold
    for (int i = 0; i < 60; i++) begin
      handle_t filler;
      handle_t chosen;
      filler = request_open_to(2, 32 * $urandom_range(6, 1), 3);
      chosen = request_open_to(1, 32 * 8, 0);
      wait_opens();
      repeat (MinCloseDelay) @(posedge clk);
      egress_refuse[0] = 1;
      request_close(filler, 0);
      request_close(chosen, 0);
      repeat ($urandom_range(12, 4)) @(posedge clk);
      egress_refuse[0] = 0;
      while (events[chosen].live) @(posedge clk);
    end
    drain("primary and copy finishing together");
  endtask

  // The monitor queue against a backlogged class at the monitoring destination
  task automatic mon_drr_share(int count);
    int issued;
    int queued[NumClasses];
    longint unsigned start_mon;
    longint unsigned start_class;
    real share;
    real target;
    mon_setup(0, 30000, 30000, 4096);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b0011;
    set_class(0, 0, PolicyHint, 8192);
    set_class(1, 0, PolicyHint, 12288);
    cfg.cls[0].mon_prescale = 1;
    stall_pct = 0;
    issued = 0;
    while (issued < count) begin
      @(posedge clk);
      for (int c = 0; c < 2; c++) queued[c] = 0;
      for (int h = 0; h < NumHandles; h++) begin
        if (events[h].live && !events[h].sent) queued[events[h].open.cls]++;
      end
      foreach (open_requests[i]) queued[open_requests[i].cls]++;
      for (int c = 0; c < 2; c++) begin
        if (queued[c] < 4 && free_handles.size() > 8) begin
          handle_t h;
          h = request_open_to(class_t'(c), 32 * $urandom_range(200, 8), 1 - c);
          request_close(h, 0);
          issued++;
        end
      end
      if (issued == count / 10) begin
        start_mon = mon_bytes;
        start_class = class_bytes[1];
      end
    end
    start_mon = mon_bytes - start_mon;
    start_class = class_bytes[1] - start_class;
    share = real'(start_mon) / real'(start_mon + start_class);
    target = 4096.0 / (4096.0 + 12288.0);
    $display("tb_evb_sched: monitor queue %0d bytes, class 1 %0d bytes, share %0.4f, target %0.4f",
             start_mon, start_class, share, target);
    if (share < target * 0.9 || share > target * 1.1) begin
      fail($sformatf("monitor share %0.4f is not within 10%% of %0.4f", share, target));
    end
    drain("monitor share");
  endtask

  // Mixed traffic with every class monitored, stalls, discards, tight room and leaks
  task automatic mon_random(int count);
    mon_setup($urandom_range(3), 200, 30000, 8192);
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], (c == 2) ? PolicyHint : PolicyModulo, 8192);
      cfg.cls[c].mon_prescale = 16'($urandom_range(3, 1));
    end
    walk_leak_pct = 10;
    walk_stall_pct = 50;
    fork
      random_traffic(count);
      begin
        // Vary the free shared cells and stall the monitoring destination at times
        while (opened < count) begin
          repeat ($urandom_range(400, 50)) @(posedge clk);
          mon_shared = chance(30) ? longint'($urandom_range(40)) : 30000;
          egress_refuse[cfg.mon_dest] = chance(30);
        end
        mon_shared = 30000;
        egress_refuse[cfg.mon_dest] = 0;
      end
    join
    mon_shared = 30000;
    egress_refuse[cfg.mon_dest] = 0;
    drain("monitoring random");
    if (skips_queue.sum() == 0 || skips_charge.sum() == 0 || kept_count == 0 || unkept_count == 0)
    begin
      $display("tb_evb_sched: note: not every monitoring outcome was reached");
    end
  endtask

  // Reset with copies waiting and cells kept
  task automatic mon_reset();
    mon_setup(2, 300, 30000, 8192);
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], PolicyModulo, 8192);
      cfg.cls[c].mon_prescale = 16'($urandom_range(2, 1));
    end
    walk_stall_pct = 60;
    reset_midway();
  endtask

  // Two chosen closes in one cycle, both off the monitoring destination, with places and room for
  // both: the pair is copied in one cycle, each charged its class maximum event size
  task automatic mon_pair_closes(int count);
    handle_t hs[$];
    int classes[3][2] = '{'{0, 0}, '{0, 1}, '{1, 1}};
    mon_setup(3, 30000, 30000, 8192);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1111;
    set_class(0, 0, PolicyHint, 8192);
    set_class(1, 0, PolicyHint, 8192);
    cfg.cls[0].mon_prescale = 1;
    cfg.cls[1].mon_prescale = 1;
    stall_pct = 0;

    // Close each pair together once both opens are in, and drain before the next pair
    for (int i = 0; i < count; i++) begin
      hs = {};
      for (int k = 0; k < 2; k++) begin
        hs.push_back(request_open_to(class_t'(classes[i%3][k]), 32 * $urandom_range(16, 1),
                                     $urandom_range(2)));
      end
      wait_opens();
      repeat (MinCloseDelay) @(posedge clk);
      request_close(hs[0], 0);
      request_close(hs[1], 0);
      drain($sformatf("pair %0d", i));
    end

    // Check every pair was chosen and copied together
    $display("tb_evb_sched: %0d pairs closed together, %0d chosen together, %0d copied together",
             count, paired_choices, paired_copies);
    if (paired_choices != count) begin
      fail($sformatf("%0d pairs chosen in one cycle, expected %0d", paired_choices, count));
    end
    if (paired_copies != count) begin
      fail($sformatf("%0d pairs copied in one cycle, expected %0d", paired_copies, count));
    end
    if (copies_made.sum() != 2 * count || skips_queue.sum() != 0 || skips_charge.sum() != 0) begin
      fail($sformatf("%0d copies, %0d skips for the queue, %0d for the charge, expected %0d, 0, 0",
                     copies_made.sum(), skips_queue.sum(), skips_charge.sum(), 2 * count));
    end
  endtask

  // A whole return meeting a walk return: the walk of a kept primary finishes in the cycle in
  // which another event's copy, done before its primary started, returns its charge
  task automatic mon_returns_meet(int count);
    handle_t kept[$];
    handle_t filler[$];
    handle_t early[$];
    int walks_before;
    int returns_before;
    longint expected;
    mon_setup(3, 30000, 30000, 8192);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1001;
    set_class(1, 0, PolicyHint, 8192);
    set_class(2, 0, PolicyHint, 8192);
    set_class(3, 0, PolicyHint, 8192);
    cfg.cls[1].mon_prescale = 1;
    cfg.cls[3].mon_prescale = 1;
    expected = longint'(cfg.cls[1].max_event_cells) + longint'(cfg.cls[3].max_event_cells);
    stall_pct = 0;
    walk_stall_pct = 0;
    walk_meet = 1;
    for (int i = 0; i < count; i++) begin
      // Keep a primary by holding its copy back until the primary is done, then hold its walk
      walks_before = walks_issued;
      egress_refuse[3] = 1;
      burst(1, 1, 0, 32 * $urandom_range(8, 1), kept);
      while (!events[kept[0]].done) @(posedge clk);
      egress_refuse[3] = 0;
      while (walks_issued == walks_before) @(posedge clk);
      repeat (4) @(posedge clk);

      // Finish a copy while its primary waits behind a refused event of an unmonitored class
      returns_before = mon_return_count;
      egress_refuse[0] = 1;
      burst(2, 1, 0, 64, filler);
      burst(3, 1, 0, 32 * $urandom_range(8, 1), early);
      while (!events[early[0]].copy_done) @(posedge clk);
      repeat (10) @(posedge clk);
      if (mon_return_count != returns_before + 1 || mon_last_return != expected) begin
        fail($sformatf("meeting returns: %0d returns, the last of %0d cells, expected 1 of %0d",
                       mon_return_count - returns_before, mon_last_return, expected));
      end
      if (walks_done != walks_before + 1) fail("held walk not done with the copy");
      egress_refuse[0] = 0;
      drain($sformatf("returns meeting %0d", i));
      if (events[early[0]].keep) fail("primary kept after its copy was done");
    end
    walk_meet = 0;
    $display("tb_evb_sched: %0d whole returns met a walk return, %0d primaries kept, %0d not kept",
             count, kept_count, unkept_count);
    if (kept_count != count || unkept_count != count) begin
      fail($sformatf("%0d primaries kept and %0d not, expected %0d of each", kept_count,
                     unkept_count, count));
    end
  endtask
