// Scheduler testbench: spy

  // Note the dones of the handle that a release is timed against, and delay them
  always_comb begin
    spy_done_hit = 1'b0;
    for (int d = 0; d < NumDests; d++) begin
      if (done_valid[d] && done[d].handle == spy_release_with &&
          ((spy_release_with_done && !done[d].copy) || (spy_release_with_copy && done[d].copy)))
      begin
        spy_done_hit = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    spy_done_hits_q <= {spy_done_hits_q[2:0], spy_done_hit};
  end

  // Drive the spy control, adding a release that meets a chosen done, or a pulse that meets the
  // next record read
  always_comb begin
    spy_ctrl = spy_ctrl_q;
    if (dut.read_primary) begin
      case (spy_meet)
        MeetArm: spy_ctrl.arm = 1'b1;
        MeetDisarm: spy_ctrl.disarm = 1'b1;
        MeetRelease: spy_ctrl.unfreeze = 1'b1;
        default: ;
      endcase
    end
    if ((spy_release_delay == 0) ? spy_done_hit : spy_done_hits_q[spy_release_delay-1]) begin
      spy_ctrl.unfreeze = 1'b1;
    end
  end

  // Forget the arming, the freeze and every charge, as a reset does
  function automatic void clear_spy_model();
    spy_ctrl_q = '0;
    spy_meet = MeetNone;
    spy_release_with_done = 0;
    spy_release_with_copy = 0;
    spy_release_delay = 0;
    spy_meets = '{default: 0};
    spy_release_done_meets = 0;
    spy_release_copy_meets = 0;
    spy_fits_with_copies = 0;
    spy_model_armed = 0;
    spy_model_frozen = 0;
    spy_judged = 0;
    spy_fits = {};
    walk_done_sent = {};
    spy_charged = 0;
    spy_total_charged = 0;
    spy_total_returned = 0;
    spy_freezes = 0;
    spy_misses = 0;
    spy_returns = 0;
    spy_matches_frozen = 0;
  endfunction

  // Whether the arming matches a primary: its ID, its class or its own destination
  function automatic bit spy_hits(handle_t h, int d);
    case (spy_ctrl.mode)
      SpyMatchId: return events[h].open.event_id == spy_ctrl.match;
      SpyMatchClass: return int'(events[h].open.cls) == int'(spy_ctrl.match[1:0]);
      SpyMatchDest: return d == int'(spy_ctrl.match[1:0]);
      default: return 0;
    endcase
  endfunction

  // Judge the first offer of a primary, the cycle its record is read. The match uses the arming
  // before any pulse of this cycle, and its fit is checked a cycle later, once the copies decided
  // in this cycle are reported.
  function automatic void spy_judge(int d, event_rec_t rec);
    handle_t h;
    bit match;
    h = rec.handle;
    match = spy_model_armed && !spy_model_frozen && spy_hits(h, d);
    if (spy_model_armed && spy_model_frozen && spy_hits(h, d)) spy_matches_frozen++;
    spy_judged = 1;
    spy_judged_handle = h;
    spy_judged_freeze = 0;
    if (!match) begin
      if (spy_freeze_valid || spy_miss || spy_charge_valid) begin
        fail($sformatf("spy freeze %0d, miss %0d for handle %0d with no match", spy_freeze_valid,
                       spy_miss, h));
      end
      return;
    end
    if (spy_freeze_valid == spy_miss) begin
      fail($sformatf("match of handle %0d: freeze %0d, miss %0d", h, spy_freeze_valid, spy_miss));
      return;
    end
    spy_fits.push_back('{
        cycle: cycle,
        handle: h,
        cls: events[h].open.cls,
        room: longint'(spy_room),
        froze: spy_freeze_valid
    });
    if (spy_freeze_valid) begin
      if (spy_freeze !== rec || !rec.keep) begin
        fail($sformatf("freeze of handle %0d: got %p, offered %p", h, spy_freeze, rec));
      end
      if (!spy_charge_valid || spy_charge_cells != cfg.cls[events[h].open.cls].max_event_cells) begin
        fail($sformatf("freeze of handle %0d charged %0d/%0d, expected %0d cells", h,
                       spy_charge_valid, spy_charge_cells,
                       cfg.cls[events[h].open.cls].max_event_cells));
      end
      events[h].frozen = 1;
      spy_judged_freeze = 1;
      spy_freezes++;
    end else begin
      if (spy_charge_valid) fail($sformatf("miss of handle %0d charged", h));
      spy_misses++;
    end
  endfunction

  // Step the arming and the freeze after the judgement of the cycle. A release that meets a
  // freeze finds nothing frozen, and an arm or disarm pulse sets the arming after the match.
  function automatic void spy_step();
    bit was_frozen;
    if (!spy_judged && (spy_freeze_valid || spy_miss || spy_charge_valid)) begin
      fail($sformatf("spy freeze %0d, miss %0d with no record read", spy_freeze_valid, spy_miss));
    end
    if (spy_armed !== spy_model_armed || spy_frozen !== spy_model_frozen) begin
      fail($sformatf("spy armed %0d frozen %0d, expected %0d and %0d", spy_armed, spy_frozen,
                     spy_model_armed, spy_model_frozen));
    end
    if (spy_judged && spy_ctrl.arm) spy_meets[MeetArm]++;
    if (spy_judged && spy_ctrl.disarm) spy_meets[MeetDisarm]++;
    if (spy_judged && spy_ctrl.unfreeze) spy_meets[MeetRelease]++;
    if (spy_judged && spy_meet != MeetNone) spy_meet <= MeetNone;

    was_frozen = spy_model_frozen;
    if (spy_ctrl.unfreeze && was_frozen) begin
      for (int d = 0; d < NumDests; d++) begin
        if (done_valid[d] && done[d].handle == spy_model_handle) begin
          if (done[d].copy) begin
            spy_release_copy_meets++;
          end else begin
            spy_release_done_meets++;
          end
        end
      end
      spy_model_frozen = 0;
      events[spy_model_handle].unfrozen = 1;
      events[spy_model_handle].unfreeze_cycle = cycle;
    end
    if (spy_judged && spy_judged_freeze) begin
      spy_model_frozen = 1;
      spy_model_handle = spy_judged_handle;
    end
    if (spy_ctrl.disarm) begin
      spy_model_armed = 0;
    end else if (spy_ctrl.arm) begin
      spy_model_armed = 1;
    end else if (spy_judged && spy_judged_freeze) begin
      spy_model_armed = 0;
    end
    spy_judged = 0;
  endfunction

  // Check each match of the cycle before: the class maximum event size and the charges of the
  // choices decided with it must fit in the room, and a room of zero fits nothing
  function automatic void check_spy_fits();
    while (spy_fits.size() != 0 && spy_fits[0].cycle < cycle) begin
      spy_fit_t m;
      longint need;
      bit fit;
      m = spy_fits.pop_front();
      need = longint'(cfg.cls[m.cls].max_event_cells);
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (mon_stat.copied[s] || mon_stat.skip_queue[s] || mon_stat.skip_charge[s]) begin
          need += longint'(cfg.cls[mon_stat.cls[s]].max_event_cells);
        end
      end
      fit = (m.room != 0) && (need <= m.room);
      if (need != longint'(cfg.cls[m.cls].max_event_cells)) spy_fits_with_copies++;
      if (fit != m.froze) begin
        fail($sformatf("match of handle %0d needs %0d cells with a room of %0d: freeze %0d",
                       m.handle, need, m.room, m.froze));
      end
    end
  endfunction

  // Check the returns and the leak of each walk done, in the cycle after the walker reports it
  function automatic void check_walk_returns();
    longint leak;
    bit spy_due;
    bit walk_due;
    handle_t h;
    leak = 0;
    spy_due = 0;
    walk_due = 0;
    h = '0;
    if (walk_done_sent.size() != 0 && walk_done_sent[0].due == cycle) begin
      walk_return_t w;
      w = walk_done_sent.pop_front();
      h = w.handle;
      walk_due = 1;
      leak = longint'(w.unreached);
      spy_due = events[h].frozen && !events[h].spy_returned;
    end
    if (longint'(hold_leak_cells) != leak) begin
      fail($sformatf("%0d cells reported leaked, expected %0d", hold_leak_cells, leak));
    end
    mon_total_leaked += longint'(hold_leak_cells);
    if (spy_return_valid !== spy_due) begin
      fail($sformatf("spy return %0d, expected %0d for the walk of handle %0d", spy_return_valid,
                     spy_due, h));
    end
    if (walk_due && !spy_due && !mon_return_valid) begin
      fail($sformatf("walk of handle %0d returned no charge", h));
    end
    if (spy_return_valid && spy_due) begin
      if (spy_return_cells != cfg.cls[events[h].open.cls].max_event_cells) begin
        fail($sformatf("spy return of %0d cells for handle %0d, expected %0d", spy_return_cells, h,
                       cfg.cls[events[h].open.cls].max_event_cells));
      end
      if (!events[h].unfrozen || !events[h].done) begin
        fail($sformatf("spy charge of handle %0d returned with release %0d, done %0d", h,
                       events[h].unfrozen, events[h].done));
      end
      events[h].spy_returned = 1;
      spy_returns++;
      spy_charged -= longint'(spy_return_cells);
      spy_total_returned += longint'(spy_return_cells);
      if (spy_charged < 0) fail("spy returns exceed the charges");
    end
    if (leak > 0 && spy_due && leak > longint'(spy_return_cells)) begin
      fail($sformatf("%0d cells leaked with a spy return of %0d", leak, spy_return_cells));
    end
    if (leak > 0 && mon_return_valid && leak > longint'(mon_return_cells)) begin
      fail($sformatf("%0d cells leaked with a return of %0d", leak, mon_return_cells));
    end
  endfunction

  // Model admission for the spy: the cap less the charge, never above the free shared cells
  function automatic void step_spy_room();
    longint room;
    if (spy_charge_valid) begin
      spy_charged += longint'(spy_charge_cells);
      spy_total_charged += longint'(spy_charge_cells);
      if (spy_charged > spy_cap) begin
        fail($sformatf("%0d cells charged to the spy, cap %0d", spy_charged, spy_cap));
      end
    end
    room = spy_cap - spy_charged;
    if (room > spy_shared) room = spy_shared;
    if (room < 0) room = 0;
    spy_room <= cell_count_t'(room);
  endfunction

  // Check that every freeze was released and walked and its charge returned
  function automatic void check_spy_drained(string what);
    if (spy_model_frozen || spy_returns != spy_freezes || spy_charged != 0 ||
        spy_total_returned != spy_total_charged || spy_fits.size() != 0) begin
      fail($sformatf("%s: frozen %0d, %0d freezes, %0d spy returns, %0d cells charged, %0d returned",
                     what, spy_model_frozen, spy_freezes, spy_returns, spy_total_charged,
                     spy_total_returned));
    end
  endfunction

  function automatic void report_spy();
    $display("tb_evb_sched: spy: %0d freezes, %0d misses, %0d returns, %0d matches while frozen, %0d beside copies",
             spy_freezes, spy_misses, spy_returns, spy_matches_frozen, spy_fits_with_copies);
    $display("tb_evb_sched: spy: pulses meeting a match: arm %0d, disarm %0d, release %0d; releases meeting a done: primary %0d, copy %0d",
             spy_meets[MeetArm], spy_meets[MeetDisarm], spy_meets[MeetRelease],
             spy_release_done_meets, spy_release_copy_meets);
  endfunction

  // Pulse one control bit for a cycle
  task automatic spy_pulse(spy_meet_e kind);
    @(posedge clk);
    case (kind)
      MeetArm: spy_ctrl_q.arm <= 1'b1;
      MeetDisarm: spy_ctrl_q.disarm <= 1'b1;
      MeetRelease: spy_ctrl_q.unfreeze <= 1'b1;
      default: ;
    endcase
    @(posedge clk);
    spy_ctrl_q.arm <= 1'b0;
    spy_ctrl_q.disarm <= 1'b0;
    spy_ctrl_q.unfreeze <= 1'b0;
  endtask

  // Arm with a mode and a match, which take effect with the pulse
  task automatic spy_arm(spy_mode_e mode, event_id_t match);
    @(posedge clk);
    spy_ctrl_q.mode <= mode;
    spy_ctrl_q.match <= match;
    spy_ctrl_q.arm <= 1'b1;
    @(posedge clk);
    spy_ctrl_q.arm <= 1'b0;
  endtask

  // Monitoring off, class sizes as the monitor tests set them, and the spy's cap
  task automatic spy_setup(longint cap, longint shared);
    mon_setup(3, 30000, 30000, 8192);
    spy_cap = cap;
    spy_shared = shared;
    cfg.spy_cells = cell_count_t'(cap);
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) set_class(c, 0, PolicyHint, 8192);
    stall_pct = 0;
    walk_stall_pct = 20;
    repeat (2) @(posedge clk);
  endtask

  // Wait for a condition with a limit
  task automatic wait_frozen(handle_t h, string what);
    longint start;
    start = cycle;
    while (!(spy_model_frozen && spy_model_handle == h) && cycle < start + 2000) @(posedge clk);
    if (!(spy_model_frozen && spy_model_handle == h)) fail($sformatf("%s: handle %0d not frozen", what, h));
  endtask

  // Release the freeze and check the charge comes back once the walk is done
  task automatic spy_release_and_drain(string what);
    spy_pulse(MeetRelease);
    drain(what);
  endtask

  // Count the freezes since a mark, by handle
  function automatic int frozen_among(handle_t hs[$]);
    int n;
    n = 0;
    foreach (hs[i]) n += int'(events[hs[i]].frozen);
    return n;
  endfunction

  // Arm by ID, by class and by destination
  task automatic spy_modes();
    handle_t hs[$];
    handle_t target;
    spy_setup(1000, 30000);

    // By ID: the fifth of eight events, on random destinations
    for (int i = 0; i < 8; i++) begin
      hs.push_back(request_open_to(class_t'($urandom_range(3)), 32 * $urandom_range(8, 1),
                                   $urandom_range(3)));
    end
    target = hs[4];
    wait_opens();
    spy_arm(SpyMatchId, events[target].open.event_id);
    foreach (hs[i]) request_close(hs[i], 0);
    wait_frozen(target, "by ID");
    while (!events[target].done) @(posedge clk);
    repeat (40) @(posedge clk);
    if (frozen_among(hs) != 1 || !events[target].frozen) fail("by ID: wrong events frozen");
    if (!events[target].live || events[target].walk_issued) fail("by ID: frozen event released");
    if (spy_charged != longint'(cfg.cls[events[target].open.cls].max_event_cells)) begin
      fail($sformatf("by ID: %0d cells charged", spy_charged));
    end
    if (idle) fail("by ID: idle while an event is frozen");
    spy_release_and_drain("spy by ID");

    // By ID with no such event: nothing freezes and the spy stays armed
    spy_arm(SpyMatchId, next_id + 1000);
    hs = {};
    for (int i = 0; i < 6; i++) hs.push_back(request_open_to(0, 64, $urandom_range(3)));
    wait_opens();
    foreach (hs[i]) request_close(hs[i], 0);
    drain("spy by ID, no match");
    if (!spy_armed || frozen_among(hs) != 0) fail("by ID: armed spy lost its arming");

    // By class: the first event of class 2 offered; later ones pass while it is frozen
    spy_arm(SpyMatchClass, 32'h0000_0006);
    hs = {};
    for (int i = 0; i < 12; i++) begin
      hs.push_back(request_open_to(class_t'(i % 4), 32 * $urandom_range(8, 1), $urandom_range(3)));
    end
    wait_opens();
    foreach (hs[i]) request_close(hs[i], 0);
    while (close_requests.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);

    // Armed again while frozen: later events of the class match nothing and count no miss
    spy_arm(SpyMatchClass, 32'h0000_0002);
    for (int i = 0; i < 4; i++) hs.push_back(request_open_to(2, 64, $urandom_range(3)));
    wait_opens();
    for (int i = 12; i < 16; i++) request_close(hs[i], 0);
    while (close_requests.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    if (frozen_among(hs) != 1 || !spy_model_frozen || events[spy_model_handle].open.cls != 2) begin
      fail($sformatf("by class: %0d frozen", frozen_among(hs)));
    end
    if (spy_matches_frozen != 4 || spy_misses != 0) begin
      fail($sformatf("by class: %0d matches while frozen, %0d misses, expected 4 and 0",
                     spy_matches_frozen, spy_misses));
    end
    spy_pulse(MeetDisarm);
    spy_release_and_drain("spy by class");

    // By destination: an event that closed before the arming and waits behind a stalled output
    // is caught. The first event is offered to the stalled output before the arming.
    egress_refuse[2] = 1;
    hs = {};
    for (int i = 0; i < 3; i++) hs.push_back(request_open_to(1, 128, 2));
    wait_opens();
    foreach (hs[i]) request_close(hs[i], 0);
    repeat (100) @(posedge clk);
    if (!events[hs[0]].offered || events[hs[1]].offered) fail("by destination: setup failed");
    spy_arm(SpyMatchDest, 32'hFFFF_FFFE);
    repeat (20) @(posedge clk);
    egress_refuse[2] = 0;
    wait_frozen(hs[1], "by destination");
    if (frozen_among(hs) != 1) fail("by destination: wrong events frozen");
    spy_release_and_drain("spy by destination");

    // Mode 3 matches nothing and stays armed
    spy_arm(SpyMatchNone, '0);
    hs = {};
    for (int i = 0; i < 6; i++) hs.push_back(request_open_to(class_t'(i % 4), 64, i % 4));
    wait_opens();
    foreach (hs[i]) request_close(hs[i], 0);
    drain("spy mode 3");
    if (frozen_among(hs) != 0 || spy_misses != 0 || !spy_armed) fail("mode 3 matched");
    spy_pulse(MeetDisarm);
    repeat (2) @(posedge clk);
    if (spy_armed) fail("disarm did not disarm");
  endtask

  // A room too small for the charge misses every match and keeps the arming
  task automatic spy_miss_room();
    handle_t hs[$];
    spy_setup(10, 30000);
    spy_arm(SpyMatchClass, 32'h1);

    // Class 1 needs 12 cells with a cap of 10: each match misses
    for (int i = 0; i < 5; i++) hs.push_back(request_open_to(1, 64, $urandom_range(3)));
    wait_opens();
    foreach (hs[i]) request_close(hs[i], 0);
    drain("spy misses");
    if (spy_misses != 5 || spy_freezes != 0 || !spy_armed) begin
      fail($sformatf("%0d misses, %0d freezes, armed %0d, expected 5, 0, 1", spy_misses,
                     spy_freezes, spy_armed));
    end
    foreach (hs[i]) if (events[hs[i]].keep) fail("missed event kept");

    // No free shared cells: still a miss
    spy_cap = 1000;
    spy_shared = 0;
    hs = {};
    hs.push_back(request_open_to(1, 64, 0));
    wait_opens();
    request_close(hs[0], 0);
    drain("spy misses with no shared cells");
    if (spy_misses != 6) fail("no miss with no shared cells");

    // A class of size zero still needs room: a room of zero fits nothing
    cfg.cls[1].max_event_cells = '0;
    hs = {};
    hs.push_back(request_open_to(1, 64, 0));
    wait_opens();
    request_close(hs[0], 0);
    drain("spy misses with a room of zero");
    if (spy_misses != 7) fail("no miss with a room of zero");
    cfg.cls[1].max_event_cells = 12;

    // Room again: the next match freezes
    spy_shared = 30000;
    hs = {};
    hs.push_back(request_open_to(1, 64, 0));
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "room again");
    spy_release_and_drain("spy freeze after misses");
    if (spy_freezes != 1) fail("no freeze once the room was there");
  endtask

  // Freeze one event of class 0 on destination 1 and wait for it
  task automatic spy_freeze_one(int unsigned bytes, output handle_t h);
    handle_t hs[$];
    spy_arm(SpyMatchClass, 32'h0);
    hs.push_back(request_open_to(0, bytes, 1));
    h = hs[0];
    wait_opens();
    request_close(h, 0);
    wait_frozen(h, "freeze one");
  endtask

  // The release before, after and in the cycle of the primary's done
  task automatic spy_release_orders();
    handle_t h;
    spy_setup(1000, 30000);

    // Before: the output holds the event while the release is written
    egress_hold[1] = 1;
    spy_freeze_one(256, h);
    while (!events[h].sent) @(posedge clk);
    spy_pulse(MeetRelease);
    repeat (30) @(posedge clk);
    if (!events[h].live || events[h].walk_issued || spy_returns != 0) fail("walk before the done");
    egress_hold[1] = 0;
    drain("release before the done");

    // After: the done first, then a wait, then the release
    spy_freeze_one(256, h);
    while (!events[h].done) @(posedge clk);
    repeat (30) @(posedge clk);
    if (!events[h].live || events[h].walk_issued) fail("walk before the release");
    spy_release_and_drain("release after the done");

    // In the cycle of the done, and one to three cycles after it
    for (int late = 0; late < 4; late++) begin
      for (int i = 0; i < 5; i++) begin
        spy_freeze_one(32 * $urandom_range(8, 1), h);
        spy_release_with <= h;
        spy_release_delay <= late;
        spy_release_with_done <= 1;
        while (!events[h].unfrozen) @(posedge clk);
        spy_release_with_done <= 0;
        drain($sformatf("release %0d cycles after the done", late));
      end
    end
    if (spy_returns != spy_freezes || spy_freezes != 22 || spy_release_done_meets != 5) begin
      fail($sformatf("%0d freezes, %0d returns, %0d releases with the done, expected 22, 22, 5",
                     spy_freezes, spy_returns, spy_release_done_meets));
    end
  endtask

  // A frozen event that is also copied: each charge comes back once
  task automatic spy_with_copy();
    handle_t hs[$];
    handle_t filler[$];
    handle_t h;
    spy_setup(1000, 30000);
    cfg.dest_enable = 4'b1001;
    cfg.cls[1].mon_prescale = 1;
    walk_leak_pct = 30;

    // Copy pending at the take, done first, then the primary, then the release
    egress_refuse[3] = 1;
    spy_arm(SpyMatchClass, 32'h1);
    burst(1, 1, 0, 256, hs);
    h = hs[0];
    wait_frozen(h, "with copy");
    while (!events[h].done) @(posedge clk);
    egress_refuse[3] = 0;
    while (!events[h].copy_done) @(posedge clk);
    repeat (20) @(posedge clk);
    if (events[h].walk_issued) fail("walk before the release of a copied event");
    spy_release_and_drain("frozen with a copy");
    if (mon_charged != 0 || spy_charged != 0) fail("charges left after the walk");

    // The release and the copy done in one cycle, and one to two cycles apart. The hold judges a
    // copy done a cycle after it, so the second case meets that judgement.
    for (int late = 0; late < 3; late++) begin
      for (int i = 0; i < 4; i++) begin
        egress_refuse[3] = 1;
        spy_arm(SpyMatchClass, 32'h1);
        burst(1, 1, 0, 32 * $urandom_range(8, 1), hs);
        h = hs[0];
        wait_frozen(h, "release with the copy done");
        while (!events[h].done) @(posedge clk);
        spy_release_with <= h;
        spy_release_delay <= late;
        spy_release_with_copy <= 1;
        egress_refuse[3] = 0;
        while (!events[h].unfrozen) @(posedge clk);
        spy_release_with_copy <= 0;
        drain($sformatf("release %0d cycles after the copy done", late));
      end
    end
    if (spy_release_copy_meets != 4) begin
      fail($sformatf("%0d releases in the cycle of the copy done, expected 4",
                     spy_release_copy_meets));
    end

    // The copy done before the take: its charge returns whole and the walk returns the spy's
    egress_refuse[0] = 1;
    spy_arm(SpyMatchClass, 32'h1);
    burst(2, 1, 0, 64, filler);
    burst(1, 1, 0, 256, hs);
    h = hs[0];
    while (!events[h].copy_done) @(posedge clk);
    repeat (10) @(posedge clk);
    if (mon_charged != 0) fail("copy done first: charge not returned whole");
    egress_refuse[0] = 0;
    wait_frozen(h, "copy done first");
    spy_release_and_drain("frozen after the copy was done");

    // A spy walk done in the cycle in which another event's copy, done before its primary
    // started, returns its charge whole
    walk_stall_pct = 0;
    for (int i = 0; i < 4; i++) begin
      int returns_before;
      walk_meet = 1;
      spy_freeze_one(256, h);
      while (!events[h].done) @(posedge clk);
      spy_pulse(MeetRelease);
      while (!events[h].walk_issued) @(posedge clk);
      returns_before = spy_returns;
      egress_refuse[0] = 1;
      burst(2, 1, 0, 64, filler);
      burst(1, 1, 0, 32 * $urandom_range(8, 1), hs);
      while (!events[hs[0]].copy_done) @(posedge clk);
      repeat (10) @(posedge clk);
      if (spy_returns != returns_before + 1 || mon_charged != 0) begin
        fail("spy walk meeting a whole return");
      end
      walk_meet = 0;
      egress_refuse[0] = 0;
      drain($sformatf("spy walk meeting a whole return %0d", i));
    end
    walk_stall_pct = 20;

    // Copies decided in the cycle of a match: the spy's charge fits only beside them. Class 3 is
    // chosen too, and its close is spread around the match of the class 1 event.
    spy_cap = 12 + 10;
    cfg.cls[3].mon_prescale = 1;
    for (int i = 0; i < 40; i++) begin
      handle_t x;
      handle_t y;
      x = request_open_to(1, 32 * $urandom_range(4, 1), 0);
      y = request_open_to(3, 32 * $urandom_range(4, 1), 0);
      wait_opens();
      repeat (MinCloseDelay) @(posedge clk);
      spy_arm(SpyMatchId, events[x].open.event_id);
      request_close(x, 0);
      repeat (1 + i % 8) @(posedge clk);
      request_close(y, 0);
      repeat (60) @(posedge clk);
      spy_pulse(MeetDisarm);
      if (spy_model_frozen) spy_pulse(MeetRelease);
      drain($sformatf("match beside copies %0d", i));
    end
    if (spy_freezes == 0 || spy_misses == 0 || spy_fits_with_copies == 0) begin
      fail($sformatf("%0d freezes, %0d misses, %0d matches beside copies", spy_freezes,
                     spy_misses, spy_fits_with_copies));
    end
  endtask

  // Arm, disarm and release pulses that meet a match
  task automatic spy_pulses();
    handle_t hs[$];
    handle_t h;
    spy_setup(1000, 30000);

    // Arm in the cycle of the match: the event freezes and the spy stays armed
    spy_arm(SpyMatchClass, 32'h2);
    spy_meet <= MeetArm;
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "arm meets a match");
    repeat (4) @(posedge clk);
    if (!spy_armed) fail("arm meeting a freeze left the spy disarmed");

    // Still armed: no match while frozen, then the next event after the release freezes
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    while (!events[hs[0]].done) @(posedge clk);
    if (events[hs[0]].frozen) fail("match while frozen");
    spy_pulse(MeetRelease);
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "armed after the release");
    spy_release_and_drain("arm meeting a match");

    // Disarm in the cycle of the match: the event freezes and the spy is disarmed
    spy_arm(SpyMatchClass, 32'h2);
    spy_meet <= MeetDisarm;
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "disarm meets a match");
    spy_pulse(MeetRelease);
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    drain("disarm meeting a match");
    if (events[hs[0]].frozen || spy_armed) fail("disarmed spy froze an event");

    // Disarm in the cycle of a miss: the event is sent and the spy disarmed
    spy_cap = 4;
    spy_arm(SpyMatchClass, 32'h2);
    spy_meet <= MeetDisarm;
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    drain("disarm meeting a miss");
    if (spy_misses != 1 || spy_armed) fail("disarm meeting a miss");

    // Arm in the cycle of a miss: still armed
    spy_arm(SpyMatchClass, 32'h2);
    spy_meet <= MeetArm;
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    drain("arm meeting a miss");
    if (spy_misses != 2 || !spy_armed) fail("arm meeting a miss");
    spy_cap = 1000;

    // A release that meets a freeze is ignored: the new event stays frozen
    spy_arm(SpyMatchClass, 32'h2);
    spy_meet <= MeetRelease;
    hs = {request_open_to(2, 256, 1)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "release meets a freeze");
    repeat (50) @(posedge clk);
    if (!spy_frozen) fail("release meeting a freeze ended it");
    spy_release_and_drain("release meeting a freeze");

    // Arm while frozen: the spy is armed and frozen, and matches again after the release
    spy_arm(SpyMatchClass, 32'h2);
    spy_freeze_one(256, h);
    spy_arm(SpyMatchClass, 32'h2);
    hs = {request_open_to(2, 256, 2)};
    wait_opens();
    request_close(hs[0], 0);
    while (!events[hs[0]].done) @(posedge clk);
    if (events[hs[0]].frozen || !spy_armed) fail("arm while frozen");
    spy_pulse(MeetRelease);
    hs = {request_open_to(2, 256, 2)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "armed while frozen");
    spy_release_and_drain("arm while frozen");
    if (spy_meets[MeetArm] < 2 || spy_meets[MeetDisarm] < 2 || spy_meets[MeetRelease] < 1) begin
      fail("a pulse never met a match");
    end
  endtask

  // Reset with an event frozen and the spy armed again, then an arm in the first cycle after it
  task automatic spy_reset();
    handle_t h;
    handle_t hs[$];
    spy_setup(1000, 30000);
    cfg.cls[1].mon_prescale = 1;
    egress_refuse[3] = 1;
    spy_freeze_one(256, h);
    spy_arm(SpyMatchClass, 32'h1);
    burst(1, 2, 0, 256, hs);
    repeat (20) @(posedge clk);
    if (!spy_frozen || !spy_armed) fail("setup for the reset failed");
    $display("tb_evb_sched: reset with handle %0d frozen and the spy armed", h);
    reset_dut();

    // Arm in the first cycle after the reset; it reads disarmed and unfrozen in that cycle
    spy_ctrl_q.mode = SpyMatchClass;
    spy_ctrl_q.match = 32'h3;
    spy_ctrl_q.arm = 1'b1;
    rst_n = 1'b1;
    #1;
    if (spy_armed || spy_frozen) fail("spy armed or frozen in the first cycle after the reset");
    @(posedge clk);
    spy_ctrl_q.arm <= 1'b0;
    @(negedge clk);
    if (!spy_armed) fail("arm in the first cycle after the reset lost");
    hs = {request_open_to(3, 256, 2)};
    wait_opens();
    request_close(hs[0], 0);
    wait_frozen(hs[0], "after the reset");
    spy_release_and_drain("spy after reset");
  endtask

  // Mixed traffic with monitoring, random arming, releases, rooms and leaks
  task automatic spy_random(int count);
    mon_setup($urandom_range(3), 200, 30000, 8192);
    spy_cap = 200;
    spy_shared = 30000;
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], (c == 2) ? PolicyHint : PolicyModulo, 8192);
      cfg.cls[c].mon_prescale = 16'($urandom_range(3));
    end
    walk_leak_pct = 10;
    walk_stall_pct = 50;
    fork
      random_traffic(count);
      begin
        // Arm, disarm and release at random, with the rooms and the monitoring output varied
        while (opened < count) begin
          repeat ($urandom_range(120, 10)) @(posedge clk);
          case ($urandom_range(9))
            0, 1, 2, 3: spy_arm(spy_mode_e'($urandom_range(2)), chance(50) ?
                                    next_id - event_id_t'($urandom_range(8)) : 32'($urandom_range(3)));
            4: spy_pulse(MeetDisarm);
            5: spy_meet <= spy_meet_e'($urandom_range(3, 1));
            6: begin
              spy_shared = chance(40) ? longint'($urandom_range(30)) : 30000;
              mon_shared = spy_shared;
            end
            default: if (spy_model_frozen) spy_pulse(MeetRelease);
          endcase
          egress_refuse[cfg.mon_dest] = chance(20);
        end
        spy_shared = 30000;
        mon_shared = 30000;
        egress_refuse[cfg.mon_dest] = 0;
        spy_meet <= MeetNone;
      end
    join
    spy_pulse(MeetDisarm);
    if (spy_model_frozen) spy_pulse(MeetRelease);
    drain("spy random");
    if (spy_freezes == 0 || spy_misses == 0) begin
      $display("tb_evb_sched: note: %0d freezes and %0d misses", spy_freezes, spy_misses);
    end
    if (spy_freezes == 0) fail("no freeze in the random run");
  endtask
