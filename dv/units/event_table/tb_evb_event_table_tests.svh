// Event table test scenarios

// Headers of one event back to back, two new events interleaved, and the rate
task automatic test_back_to_back();
  int  events;
  real rate;
  $display("back_to_back: one event from every port in consecutive cycles");
  set_config(ModeData, '1, '0, '0, 4);
  for (int p = 0; p < P; p++) send_header(p, 32'd100, 0, 40);
  wait_cycles(P + 10);
  for (int p = 1; p < P; p++) begin
    if (last_rsp[p].handle != last_rsp[0].handle) fail("joins did not find the opened handle");
    expect_rsp(p, DispAccept);
  end

  $display("back_to_back: two new events interleaved, first fragments in consecutive cycles");
  for (int p = 0; p < P; p++) send_header(p, (p % 2 == 0) ? 32'd200 : 32'd201, 1, 16);
  wait_cycles(P + 10);
  for (int p = 2; p < P; p++) begin
    if (last_rsp[p].handle != last_rsp[p%2].handle) fail("interleaved joins lost their event");
  end
  if (last_rsp[0].handle == last_rsp[1].handle) fail("two events share a handle");
  drain();

  $display("back_to_back: header rate with every port offering headers");
  responses = 0;
  first_rsp_cycle = -1;
  events = (H / 2 < 64) ? H / 2 : 64;
  for (int e = 0; e < events; e++) begin
    for (int p = 0; p < P; p++) send_header(p, 32'd1000 + e, e % C, rand_range(0, 300));
  end
  while (header_queue.size() > 0 || inflight.size() > 0) @(posedge clk);
  rate = real'(responses) / real'(last_any_rsp_cycle - first_rsp_cycle + 1);
  $display("back_to_back: %0d headers answered in %0d cycles, %.3f headers per cycle", responses,
           last_any_rsp_cycle - first_rsp_cycle + 1, rate);
  if (rate < 0.999) fail("header rate below one per cycle");
endtask

// Trigger-driven mode: accept and header together, retry, orphans, rejection, duplicates
task automatic test_trigger();
  int h;
  $display("trigger: accept and header of one ID in the same cycle");
  set_config(ModeTrigger, 4'b0111, '0, '0, 4);
  auto_close = 1'b0;
  send_accept(32'd10, 0, 12'h10, 2);
  send_header(0, 32'd10, 0, 64, 12'h10);
  wait_cycles(12);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;

  $display("trigger: accept and header of one ID with the accept queued behind others");
  send_accept(32'd11, 0);
  send_accept(32'd12, 0);
  send_accept(32'd13, 0);
  send_header(1, 32'd13, 0, 16);
  wait_cycles(16);

  $display("trigger: header ahead of its accept is retried, then joins");
  send_header(0, 32'd20, 0, 16);
  wait_cycles(10);
  expect_rsp(0, DispRetry);
  send_accept(32'd20, 0);
  wait_cycles(20);
  expect_rsp(0, DispAccept);

  $display("trigger: duplicate header");
  send_header(0, 32'd10, 0, 16, 12'h10);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropDuplicate);

  $display("trigger: orphan at once, behind a processed accept");
  send_header(2, 32'd15, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropOrphan);

  $display("trigger: orphan after the wait limit");
  send_header(3, 32'd40, 0, 16);
  wait_cycles(8);
  expect_rsp(3, DispRetry);
  wait_cycles(int'(cfg.orphan_wait) + 20);
  expect_rsp(3, DispDrop, DropOrphan);

  $display("trigger: accept not newer than the newest accepted ID is rejected");
  send_accept(32'd18, 0);
  send_accept(32'd20, 0);
  wait_cycles(12);

  $display("trigger: BCID mismatch and truncation flags");
  send_header(3, 32'd10, 0, 16 * 4 + 1, 12'h11);
  wait_cycles(8);
  if (!last_rsp[3].bcid_mismatch || !last_rsp[3].truncated) fail("flags missing on the join");

  $display("trigger: lossy accept refused at open, its header dropped");
  admit_next = 4'b0111;
  send_accept(32'd50, 3);
  wait_cycles(10);
  send_header(0, 32'd50, 3, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropRefused);

  $display("trigger: lossless accept waits for admission");
  admit_next = 4'b0110;
  send_accept(32'd60, 0);
  send_accept(32'd61, 1);
  wait_cycles(30);
  if (trig_sent.size() == 0) fail("accept did not wait");
  admit_next = '1;
  wait_cycles(20);
  if (trig_sent.size() != 0) fail("waiting accept never opened");
  auto_close = 1'b1;
  for (int hh = 0; hh < H; hh++) begin
    if (mh[hh].used && !mh[hh].closed) begin
      for (int p = 0; p < P; p++) begin
        if (mh[hh].seen[p] && !mh[hh].done[p]) close_fragment(p, hh, 1);
      end
    end
  end
endtask

// Set overflow into the CAM, a full CAM, and the retry wake on release
task automatic test_overflow();
  int opened;
  int h;
  $display("overflow: fill one set and the CAM with one lossless class");
  set_config(ModeData, 4'b0001, '0, '0, 2);
  for (int c = 1; c < C; c++) cfg.cls[c].expected_enabled = '0;
  auto_close  = 1'b0;
  auto_commit = 1'b0;
  for (int k = 0; k < NumWays + E + 1; k++) send_header(0, 32'(k * S + 3), 0, 16);
  wait_cycles(NumWays + E + 12);
  $display("overflow: CAM holds %0d entries", cam_used);
  if (int'(cam_used) != E) fail("CAM not full");
  expect_rsp(0, DispRetry);

  $display("overflow: a close frees the CAM entry and the retried header opens");
  h = -1;
  for (int hh = 0; hh < H; hh++) if (mh[hh].used && mh[hh].in_cam && h < 0) h = hh;
  commit_handle(h, 1'b1, 0);
  wait_cycles(60);
  expect_rsp(0, DispAccept);

  $display("overflow: lossy class with reservations for the lossless classes");
  set_config(ModeData, 4'b0011, '0, '0, 2);
  for (int k = 0; k < 6; k++) send_header(1, 32'(k * S + 5), 2, 16);
  wait_cycles(20);
  auto_commit = 1'b1;
  for (int hh = 0; hh < H; hh++) begin
    if (mh[hh].used && !mh[hh].closed) commit_handle(hh, 1'b1, rand_range(0, 10));
  end
  wait_cycles(40);
  auto_close = 1'b1;
endtask

// Lateness by watermark, tombstone and order, and the lossy drop at open
task automatic test_late();
  int h;
  $display("late: complete an event, then send it again");
  set_config(ModeData, 4'b0011, 4'b0010, '0, 2);
  cfg.id_window = id_window_t'(IdWindowMax);
  for (int p = 0; p < P; p++) send_header(p, 32'd50, 0, 16);
  wait_cycles(P + 60);
  send_header(0, 32'd50, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropLate);

  $display("late: an older ID after the watermark moved");
  send_header(1, 32'd40, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispDrop, DropLate);

  $display("late: ID-ordered class opens an older event out of order");
  send_header(0, 32'd70, 1, 16);
  wait_cycles(8);
  send_header(0, 32'd65, 1, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);

  $display("late: lossy class drops the whole event at open");
  admit_next = 4'b1011;
  send_header(2, 32'd80, 2, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  admit_next = '1;
  send_header(3, 32'd80, 2, 16);
  wait_cycles(8);
  expect_rsp(3, DispDrop, DropRefused);

  $display("late: an ID more than a quarter of the range behind the newest opened ID");
  header_to(2, 32'h2000_0040, 3);
  header_to(2, 32'h4000_0040, 3);
  send_header(0, 32'h6000_0032, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'h1000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropLate);

  $display("late: ID-ordered IDs a quarter apart, the third half the range past the watermark");
  close_all();
  drain();
  for (int p = 0; p < P; p++) send_header(p, 32'h4000_0000, 1, 16);
  wait_cycles(P + 10);
  for (int p = 0; p < P - 1; p++) send_header(p, 32'h8000_0000, 1, 16);
  wait_cycles(P + 100);

  // Send one header ahead, which is out of window, so that the next port confirms the jump
  send_header(P - 1, 32'hC000_0000, 1, 16);
  wait_cycles(8);
  expect_rsp(P - 1, DispDrop, DropOutOfWindow);
  for (int p = 0; p < P; p++) begin
    send_header(p, 32'hC000_0000, 1, 16);
    wait_cycles(8);
    expect_rsp(p, DispAccept);
  end

  $display("late: a watermark a quarter of the range behind the newest ID is cleared");
  send_header(0, 32'h7000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(1, 32'hB000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  send_header(2, 32'hC800_0000, 2, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);

  $display("late: start of run clears watermarks and tombstones");
  drain();
  close_all();
  drain();
  run_start_pulse();
  send_header(0, 32'd50, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
endtask

// A close in the commit cycle is in the event, one a cycle later is late
task automatic test_commit_race();
  int h;
  for (int forward = 0; forward < 2; forward++) begin
    $display("commit_race: timeout with the last two ports closing at the commit, forward %0d",
             forward);
    set_config(ModeData, '1, '0, 4'(forward ? 4'b1111 : 4'b0000), 2);
    auto_close  = 1'b0;
    auto_commit = 1'b0;
    for (int p = 0; p < P; p++) send_header(p, 32'(300 + 2 * forward), 0, 16);
    wait_cycles(P + 10);
    h = last_rsp[0].handle;
    for (int p = 0; p < P - 2; p++) close_fragment(p, h, 0);
    wait_cycles(5);
    close_fragment(P - 2, h, 0);
    commit_handle(h, 1'b1, 0);
    close_fragment(P - 1, h, 1);
    wait_cycles(40);

    $display("commit_race: timeout with the last port closing after the commit cycle, forward %0d",
             forward);
    for (int p = 0; p < P; p++) send_header(p, 32'(301 + 2 * forward), 0, 16);
    wait_cycles(P + 10);
    h = last_rsp[0].handle;
    for (int p = 0; p < P - 1; p++) close_fragment(p, h, 0);
    wait_cycles(5);
    commit_handle(h, 1'b1, 0);
    close_fragment(P - 1, h, 2);
    wait_cycles(40);
    auto_close  = 1'b1;
    auto_commit = 1'b1;
  end
endtask

// The close status carries the fragment errors of the ports in the event alone
task automatic test_fragment_error();
  int h;
  int errors_before;
  int erroneous;
  int reused;
  close_error_pct = 0;
  set_config(ModeData, '1, '0, 4'b1111, 2);
  cfg.cls[1].expected_enabled = port_mask_t'(1);
  cfg.cls[1].max_event_cells  = cell_count_t'(2);
  auto_close  = 1'b0;
  auto_commit = 1'b1;

  $display("fragment_error: one port of a completed event closes with an error");
  for (int p = 0; p < P; p++) send_header(p, 32'd700, 0, 16);
  wait_cycles(P + 10);
  h = last_rsp[0].handle;
  for (int p = 0; p < P; p++) close_fragment(p, h, p, p == P / 2);
  wait_cycles(P + 20);
  if (last_closed[h].reason != CloseCompleted || !last_closed[h].status.fragment_error) begin
    fail("completed event lost the fragment error of one port");
  end

  $display("fragment_error: timeout with an erroneous port closing in the commit cycle");
  auto_commit = 1'b0;
  for (int p = 0; p < P; p++) send_header(p, 32'd701, 0, 16);
  wait_cycles(P + 10);
  h = last_rsp[0].handle;
  for (int p = 0; p < P - 2; p++) close_fragment(p, h, 0);
  wait_cycles(5);
  close_fragment(P - 2, h, 0, 1'b1);
  commit_handle(h, 1'b1, 0);
  close_fragment(P - 1, h, 2);
  wait_cycles(40);
  if (last_closed[h].reason != CloseTimedOut || !last_closed[h].status.fragment_error ||
      !last_closed[h].received[P-2]) begin
    fail("partial event lost the fragment error of a port closing in the commit cycle");
  end

  $display("fragment_error: timeout with an erroneous port closing after the commit cycle");
  for (int p = 0; p < P; p++) send_header(p, 32'd702, 0, 16);
  wait_cycles(P + 10);
  h = last_rsp[0].handle;
  for (int p = 0; p < P - 1; p++) close_fragment(p, h, 0);
  wait_cycles(5);
  commit_handle(h, 1'b1, 0);
  close_fragment(P - 1, h, 2, 1'b1);
  wait_cycles(40);
  if (last_closed[h].reason != CloseTimedOut || last_closed[h].status.fragment_error ||
      last_closed[h].received[P-1]) begin
    fail("late port set the fragment error of a closed event");
  end
  auto_commit = 1'b1;
  drain();

  $display("fragment_error: handles closed with an error, then reused with clean closes");
  for (int hh = 0; hh < H; hh++) opens_of[hh] = 0;
  for (int e = 0; e < H; e++) send_header(0, 32'(703 + e), 1, 16);
  wait_cycles(H + 20);
  errors_before = error_close_records;
  erroneous = 0;
  for (int hh = 0; hh < H; hh++) begin
    if (mh[hh].used && !mh[hh].closed) begin
      close_fragment(0, hh, rand_range(0, 20), 1'b1);
      erroneous++;
    end
  end
  auto_close = 1'b1;
  drain();
  if (error_close_records - errors_before != erroneous) begin
    fail($sformatf("%0d events closed with the fragment error, expected %0d",
                   error_close_records - errors_before, erroneous));
  end
  errors_before = error_close_records;
  for (int e = 0; e < H; e++) send_header(0, 32'(703 + H + e), 1, 16);
  drain();
  reused = 0;
  for (int hh = 0; hh < H; hh++) if (opens_of[hh] > 1) reused++;
  $display("fragment_error: %0d events with an error, %0d handles reused", erroneous, reused);
  if (reused == 0) fail("no handle reused");
  if (error_close_records != errors_before) begin
    fail($sformatf("%0d clean events closed with the fragment error",
                   error_close_records - errors_before));
  end
  close_error_pct = 12;
endtask

// A handle is reused only after every release condition holds
task automatic test_reuse();
  $display("reuse: one expected port, every handle opened");
  set_config(ModeData, '1, '0, '0, 2);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected_enabled = port_mask_t'(1);
    cfg.cls[c].max_event_cells  = cell_count_t'(2);
  end
  auto_close = 1'b0;
  auto_sched = 1'b0;
  for (int e = 0; e < H; e++) send_header(0, 32'(5000 + e), 0, 16);
  send_header(0, 32'(5000 + H), 0, 16);
  wait_cycles(H + 20);
  expect_rsp(0, DispRetry);

  $display("reuse: close, commit and release in a spread order");
  for (int h = 0; h < H; h++) begin
    if (mh[h].used) close_fragment(0, h, rand_range(0, 40));
  end
  wait_cycles(60);
  for (int h = 0; h < H; h++) begin
    if (mh[h].used && mh[h].closed) sched_release(h, rand_range(10, 80));
  end
  wait_cycles(200);
  expect_rsp(0, DispAccept);
  auto_close = 1'b1;
  auto_sched = 1'b1;

endtask

// A handle is not released while a port still has its descriptor to write
task automatic test_release_pending();
  int h;
  int held;
  $display("release_pending: one expected port, the descriptor of the close still pending");
  set_config(ModeData, '1, '0, '0, 2);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected_enabled = port_mask_t'(1);
    cfg.cls[c].max_event_cells  = cell_count_t'(2);
  end
  auto_close = 1'b0;
  auto_sched = 1'b0;
  for (int round = 0; round < 4; round++) begin
    send_header(0, 32'(6000 + round), 0, 16);
    wait_cycles(8);
    expect_rsp(0, DispAccept);
    h = last_rsp[0].handle;

    // Close with the descriptor pending in the back or the front record
    if (round % 2 == 0) begin
      desc_pending[0] = '{back_valid: 1'b1, back_handle: handle_t'(h), front_valid: 1'b0,
                          front_handle: '0};
    end else begin
      desc_pending[0] = '{back_valid: 1'b1, back_handle: handle_t'(h ^ 1), front_valid: 1'b1,
                          front_handle: handle_t'(h)};
    end
    pending_hold = 1'b1;
    close_fragment(0, h, 0);
    wait_cycles(40);
    sched_release(h, 0);

    held = 0;
    repeat (120) begin
      wait_cycles(1);
      if (!dut.in_use[h]) begin
        fail($sformatf("handle %0d released with its descriptor pending", h));
        break;
      end
      if (dut.u_pool.release_valid_q && dut.u_pool.release_handle_q == handle_t'(h)) held++;
    end
    if (held == 0) begin
      fail($sformatf("handle %0d was never picked for release while pending", h));
    end

    // Write the descriptor: the handle goes
    desc_pending[0] = '0;
    wait_cycles(600);
    pending_hold = 1'b0;
    if (dut.in_use[h]) begin
      fail($sformatf("handle %0d kept after its descriptor was written", h));
    end
  end
  auto_close = 1'b1;
  auto_sched = 1'b1;
endtask

// A header joins an open event by ID alone, whatever its class field
task automatic test_class_field();
  int h;
  $display("class_field: classes 0 and 1 expect ports 0 and 1, class 2 expects none");
  set_config(ModeData, 4'b0111, '0, '0, 4);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected = '0;
    cfg.cls[c].expected_enabled = '0;
    cfg.cls[c].max_event_cells = '0;
  end
  for (int c = 0; c < 2; c++) begin
    cfg.cls[c].expected = port_mask_t'(2'b11);
    cfg.cls[c].expected_enabled = port_mask_t'(2'b11);
    cfg.cls[c].frag_max_cells = frag_cells_t'(2 + 2 * c);
    cfg.cls[c].max_event_cells = cell_count_t'(2 * (2 + 2 * c));
  end

  $display("class_field: event 451 opened as class 0, joined by a class 2 header");
  send_header(0, 32'd451, 0, 64);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;
  wait_cycles(300);
  send_header(1, 32'd451, 2, 64);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != handle_t'(h)) fail("class 2 header did not join event 451");

  $display("class_field: event 452 opened as class 0, joined by a class 1 header");
  send_header(0, 32'd452, 0, 64);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;
  wait_cycles(300);
  send_header(1, 32'd452, 1, 64);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != handle_t'(h)) fail("class 1 header opened a second event 452");

  $display("class_field: headers of classes 1 and 0 for event 453 in consecutive cycles");
  send_header(0, 32'd453, 1, 64);
  send_header(1, 32'd453, 0, 64);
  wait_cycles(12);
  expect_rsp(0, DispAccept);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != last_rsp[0].handle) fail("back-to-back header missed event 453");

  $display("class_field: duplicate with another class field");
  send_header(0, 32'd453, 2, 64);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropDuplicate);
  drain();

  $display("class_field: trigger-driven accept of class 0, header of class 3");
  cfg.mode = ModeTrigger;
  send_accept(32'd460, 0);
  wait_cycles(10);
  send_header(1, 32'd460, 3, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
endtask

// Mixed traffic against the model
task automatic test_random(int operations);
  build_mode_e mode;
  event_id_t base;
  int live[$];
  mode = (rand_range(0, 1) == 0) ? ModeData : ModeTrigger;
  set_config(mode, 4'(rand_range(0, 15)), 4'(rand_range(0, 15)), 4'(rand_range(0, 15)), rand_range(
             1, 8));
  for (int c = 0; c < C; c++) begin
    port_mask_t mask;
    mask = port_mask_t'(rand_next()) | port_mask_t'(1);
    cfg.cls[c].expected_enabled = mask;
    cfg.cls[c].max_event_cells = cell_count_t'(popcount(mask) * int'(cfg.cls[c].frag_max_cells));
  end
  $display("random: %s mode, lossless %b, ordered %b, forward %b, share %0d, %0d operations",
           mode == ModeData ? "data-driven" : "trigger-driven", {
           cfg.cls[3].lossless, cfg.cls[2].lossless, cfg.cls[1].lossless, cfg.cls[0].lossless}, {
           cfg.cls[3].id_ordered, cfg.cls[2].id_ordered, cfg.cls[1].id_ordered,
           cfg.cls[0].id_ordered}, {cfg.cls[3].forward_partial, cfg.cls[2].forward_partial,
                                    cfg.cls[1].forward_partial, cfg.cls[0].forward_partial},
           cfg.cls[0].frag_max_cells, operations);
  timeout_cycles = rand_range(100, 600);
  base = rand_next();

  // Start half the data-driven runs with the agreement wait
  first_expired = rand_range(0, 1);
  $display("random: first header %s",
           first_expired ? "sent with wait_expired" : "waits for agreement");
  for (int op = 0; op < operations; op++) begin
    int kind;
    event_id_t id;
    int c;
    kind = rand_range(0, 99);
    id = base + event_id_t'(op / 3) + event_id_t'(rand_range(0, 4));
    c = int'(id % C);
    if (kind < 70) begin
      int p;
      p = rand_range(0, P - 1);
      // Corrupt an ID now and then, far past the window
      if (rand_range(0, 39) == 0) begin
        id = id + 32'h0010_0000 + event_id_t'(rand_range(0, 32'h000F_FFFF));
      end
      if (cfg.cls[c].expected_enabled[p] || rand_range(0, 9) == 0) begin
        send_header(p, id, c, rand_range(0, 200), 12'(rand_range(0, 1)));
      end
    end else if (kind < 85 && (mode == ModeTrigger || kind < 72)) begin
      send_accept(id + event_id_t'(rand_range(0, 3)), c, '0, rand_range(-1, 3));
    end else if (kind < 88) begin
      int h;
      h = rand_range(0, H - 1);
      if (mh[h].used && !mh[h].closed && !committed[h]) commit_handle(h, 1'b1);
    end else if (kind < 90) begin
      admit_next = 4'(rand_next());
      admit_wait_next = 4'(rand_next()) & ~admit_next;
    end else if (kind < 92) begin
      admit_next = '1;
      admit_wait_next = '0;
    end
    if (rand_range(0, 2) == 0) @(posedge clk);
    for (int waited = 0; header_queue.size() > 8 || trig_queue.size() > 4; waited++) begin
      if (waited > 200) begin
        admit_next = '1;
        admit_wait_next = '0;
      end
      @(posedge clk);
    end
  end
  admit_next = '1;
  admit_wait_next = '0;
endtask

// A lossy header waits while admission is held off without a shortage, and is refused only
// once the wait ends with admission still off
task automatic test_lossy_wait();
  $display("lossy_wait: lossy header answered retry while admission waits, then opens");
  set_config(ModeData, 4'b0001, '0, '0, 4);
  admit_next = 4'b1011;
  admit_wait_next = 4'b0100;
  send_header(2, 32'd80, 2, 16);
  wait_cycles(12);
  expect_rsp(2, DispRetry);
  if (last_rsp[2].wake_on_accept) fail("lossy retry should wake on release");
  wait_cycles(20);
  if (got_refused[2] != 0) fail("lossy event refused while admission waits");
  expect_rsp(2, DispRetry);
  admit_next = '1;
  admit_wait_next = '0;
  wait_cycles(20);
  expect_rsp(2, DispAccept);
  if (!open_events.exists(key_of(32'd80))) fail("event 80 did not open after the wait");

  $display("lossy_wait: the wait ends with admission off, and the retried header is refused");
  admit_next = 4'b1011;
  admit_wait_next = 4'b0100;
  send_header(3, 32'd90, 2, 16);
  wait_cycles(12);
  expect_rsp(3, DispRetry);
  admit_wait_next = '0;
  wait_cycles(20);
  expect_rsp(3, DispDrop, DropRefused);
  if (got_refused[2] != 1)
    fail($sformatf("class 2 refused %0d events, expected 1", got_refused[2]));

  $display("lossy_wait: a wait of another class does not hold a lossy header off");
  admit_wait_next = 4'b1000;
  send_header(4, 32'd100, 2, 16);
  wait_cycles(12);
  expect_rsp(4, DispDrop, DropRefused);
  admit_next = '1;
  admit_wait_next = '0;
  wait_cycles(20);
endtask

// A lossy accept waits at the head of the queue while admission is held off without a
// shortage, and is refused only once the wait ends with admission still off
task automatic test_lossy_wait_trigger();
  $display("lossy_wait_trigger: lossy accept waits while admission waits, then opens");
  set_config(ModeTrigger, 4'b0001, '0, '0, 4);

  // Open one event first, so that the newest ID is set before an accept waits
  send_accept(32'd40, 2);
  wait_cycles(20);
  admit_next = 4'b1011;
  admit_wait_next = 4'b0100;
  send_accept(32'd50, 2);
  send_accept(32'd51, 1);
  wait_cycles(30);
  if (trig_sent.size() != 2) fail("lossy accept did not wait at the head");
  admit_next = '1;
  admit_wait_next = '0;
  wait_cycles(20);
  if (trig_sent.size() != 0) fail("waiting lossy accept never opened");
  if (!open_events.exists(key_of(32'd50))) fail("event 50 did not open after the wait");
  if (!open_events.exists(key_of(32'd51))) fail("event 51 did not open after the wait");

  $display("lossy_wait_trigger: the wait ends with admission off, and the accept is refused");
  admit_next = 4'b1011;
  admit_wait_next = 4'b0100;
  send_accept(32'd60, 2);
  wait_cycles(30);
  if (trig_sent.size() != 1) fail("lossy accept did not wait at the head");
  admit_wait_next = '0;
  wait_cycles(20);
  if (trig_sent.size() != 0) fail("lossy accept not decided after the wait");
  if (open_events.exists(key_of(32'd60))) fail("event 60 opened while admission was off");
  admit_next = '1;
  wait_cycles(20);
endtask

// Handle of the open event with an ID
function automatic int handle_of(event_id_t id);
  if (!open_events.exists(key_of(id))) begin
    fail($sformatf("no open event with id %h", id));
    return 0;
  end
  return open_events[key_of(id)];
endfunction

// Out-of-order opens, running out of places, and the return of a place
task automatic test_out_of_order();
  int h;
  $display("out_of_order: an older ID of an ID-ordered class opens out of order");
  set_config(ModeData, 4'b0001, 4'b0011, '0, 2);
  send_header(0, 32'd100, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'd90, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);

  $display("out_of_order: a lossless class takes every place, then is answered retry");
  for (int i = 1; i < NumSideEntries; i++) begin
    send_header(0, 32'd90 - event_id_t'(i), 0, 16);
    wait_cycles(8);
    expect_rsp(0, DispAccept);
  end
  send_header(1, 32'd95, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispRetry);

  // Close the oldest, so that the watermark stays below the retried ID
  $display("out_of_order: a returned place wakes the retried port, which opens");
  h = handle_of(32'd90 - event_id_t'(NumSideEntries - 1));
  commit_handle(h, 1'b1);
  wait_cycles(60);
  expect_rsp(1, DispAccept);
  if (!open_events.exists(key_of(32'd95))) fail("retried out-of-order header did not open");

  $display("out_of_order: a lossy class without a place drops the whole event");
  send_header(2, 32'd300, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  send_header(2, 32'd290, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  send_header(3, 32'd290, 1, 16);
  wait_cycles(8);
  expect_rsp(3, DispDrop, DropRefused);
  close_all();
  drain();

  // Leave the last free place to the lossless class, which holds none
  $display("out_of_order: a lossy class leaves the last place to a lossless class");
  send_header(2, 32'd1000, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  for (int i = 1; i < NumSideEntries; i++) begin
    send_header(2, 32'd1000 - event_id_t'(i), 1, 16);
    wait_cycles(8);
    expect_rsp(2, DispAccept);
  end
  send_header(2, 32'd900, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  send_header(0, 32'd2000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'd1999, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  close_all();
  drain();

  $display("out_of_order: the first open after a run start is in order");
  run_start_pulse();
  send_header(0, 32'd10, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  close_all();
  drain();
endtask

// Out-of-order opens across the wrap of the 32-bit ID
task automatic test_out_of_order_wrap();
  int h;
  $display("out_of_order_wrap: IDs on both sides of zero");
  set_config(ModeData, 4'b0000, 4'b0001, '0, 2);
  send_header(0, 32'h0000_0005, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'hFFFF_FFF0, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(1, 32'h0000_0009, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  send_header(1, 32'hFFFF_FFFE, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);

  $display("out_of_order_wrap: the watermark past zero makes older IDs late");
  h = handle_of(32'hFFFF_FFFE);
  commit_handle(h, 1'b1);
  wait_cycles(40);
  send_header(2, 32'hFFFF_FFF8, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropLate);
  send_header(2, 32'h0000_0007, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  send_header(3, 32'hFFFF_FFF0, 0, 16);
  wait_cycles(8);
  expect_rsp(3, DispAccept);
  close_all();
  drain();
endtask

// Tombstone tests: classes 0 to 2 lossless, class 3 lossy, every class expecting ports 0 to 3
localparam int TombPorts = 4;

// The window is the largest, so that IDs can step 2^30 at a time
task automatic tomb_config(build_mode_e mode);
  set_config(mode, 4'b0111, '0, '0, 4);
  cfg.id_window = id_window_t'(IdWindowMax);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected = port_mask_t'((1 << TombPorts) - 1);
    cfg.cls[c].expected_enabled = port_mask_t'((1 << TombPorts) - 1);
    cfg.cls[c].max_event_cells = cell_count_t'(TombPorts * 4);
  end
endtask

// Close every event and start a new run
// A remembered event is kept for sure only while fewer than four other events have opened
// since the run start, so each case that counts on one starts a run of its own.
task automatic tomb_fresh_run();
  drain();
  close_all();
  drain();
  run_start_pulse();
endtask

// Open, complete and close one event from ports 0 to 3
task automatic tomb_event(event_id_t id, int cls);
  $display("tombstone: event %h of class %0d opened, completed and closed", id, cls);
  if (cfg.mode == ModeTrigger) send_accept(id, cls);

  tomb_scout(id, cls);
  for (int p = 0; p < TombPorts; p++) send_header(p, id, cls, 16);
  drain();
  for (int p = 0; p < TombPorts; p++) expect_rsp(p, DispAccept);
  if (open_events.exists(key_of(id))) fail($sformatf("event %h did not close", id));
endtask

// Send an ID past the window once from the last port, so that another port confirms the jump
task automatic tomb_scout(event_id_t id, int cls);
  if (cfg.mode == ModeData && newest_seen.valid && newer(id, newest_seen.id) &&
      event_id_t'(id - newest_seen.id) > window()) begin
    send_header(TombPorts - 1, id, cls, 16);
    wait_cycles(8);
    expect_rsp(TombPorts - 1, DispDrop, DropOutOfWindow);
  end
endtask

// Send the missing ports of an open event so that it completes
task automatic tomb_complete(event_id_t id, int first_port);
  for (int p = first_port; p < TombPorts; p++) send_header(p, id, 0, 16);
  drain();
endtask

function automatic int total_opened();
  int n = 0;
  for (int c = 0; c < C; c++) n += got_opened[c];
  return n;
endfunction

function automatic int total_rejected();
  int n = 0;
  for (int c = 0; c < C; c++) n += got_rejected[c];
  return n;
endfunction

// The first of two headers opened the event under a class and the second joined it
task automatic expect_open_join(int first, int second, event_id_t id, int cls, int opened_before);
  expect_rsp(first, DispAccept);
  expect_rsp(second, DispAccept);
  if (last_rsp[second].handle != last_rsp[first].handle) begin
    fail($sformatf("id %h: port %0d got handle %0d, port %0d handle %0d", id, first,
                   last_rsp[first].handle, second, last_rsp[second].handle));
  end
  if (total_opened() != opened_before + 1) begin
    fail($sformatf("id %h: %0d opens, expected one", id, total_opened() - opened_before));
  end
  if (!open_events.exists(key_of(id))) begin
    fail($sformatf("id %h is not open", id));
  end else if (mh[open_events[key_of(id)]].cls != cls) begin
    fail($sformatf("id %h opened as class %0d, expected %0d", id, mh[open_events[key_of(id)]].cls,
                   cls));
  end
endtask

// Fail unless every offset from 1 to 4 was reached
function automatic void expect_offsets(string what, bit reached[int]);
  for (int k = 1; k <= 4; k++) begin
    if (!reached.exists(k)) fail($sformatf("%s: offset %0d not reached", what, k));
  end
endfunction

// A header of a closed ID decided around the retire and watermark update of its close
// Offsets count decide cycles from the retire, so offset 1 is the first decide after it.
task automatic test_tomb_close_race();
  bit reached[int];
  $display("tomb_close_race: header of a timed-out ID around its close, data-driven");
  tomb_config(ModeData);
  for (int field = 0; field < 2; field++) begin
    for (int step = -2; step <= 8; step++) begin
      event_id_t id;
      int h, offset, late_field;
      id = 32'h0000_2000 + event_id_t'(32 * field + step + 2);
      tomb_fresh_run();
      send_header(0, id, 0, 16);
      wait_cycles(8);
      expect_rsp(0, DispAccept);
      h = last_rsp[0].handle;
      late_field = got_late[field];
      commit_handle(h, 1'b1, 8);
      send_header(1, id, field, 16, 12'h123, 4 + step);
      wait_cycles(30);
      offset = last_rsp_cycle[1] - 1 - (commit_cycle_of[h] + 2);
      $display("tomb_close_race: id %h class field %0d decided at retire %0d, disp %0d reason %0d",
               id, field, offset, last_rsp[1].disp, last_rsp[1].reason);
      reached[offset] = 1'b1;
      if (offset >= 1) begin
        expect_rsp(1, DispDrop, DropLate);
        if (field != 0 && got_late[field] != late_field) fail("late counted under the class field");
      end
      if (open_events.exists(key_of(id))) fail($sformatf("id %h opened again", id));
    end
  end
  expect_offsets("tomb_close_race", reached);
endtask

// The same in trigger-driven mode, for a header of another class and an accept of another class
task automatic test_tomb_close_race_trigger();
  bit header_reached[int];
  bit accept_reached[int];
  $display("tomb_close_race_trigger: header and accept of a closed ID around its close");
  tomb_config(ModeTrigger);
  for (int step = -2; step <= 8; step++) begin
    event_id_t id;
    int h, offset, late_field;
    id = 32'h0000_3000 + event_id_t'(4 * (step + 2));
    tomb_fresh_run();
    send_accept(id, 0);
    send_header(0, id, 0, 16);
    wait_cycles(12);
    expect_rsp(0, DispAccept);
    h = last_rsp[0].handle;
    late_field = got_late[1];
    commit_handle(h, 1'b1, 8);
    send_header(1, id, 1, 16, 12'h123, 4 + step);
    wait_cycles(30);
    offset = last_rsp_cycle[1] - 1 - (commit_cycle_of[h] + 2);
    $display("tomb_close_race_trigger: header id %h decided at retire %0d, disp %0d reason %0d",
             id, offset, last_rsp[1].disp, last_rsp[1].reason);
    header_reached[offset] = 1'b1;
    if (offset >= 1) begin
      expect_rsp(1, DispDrop, DropLate);
      if (got_late[1] != late_field) fail("late counted under the class field");
    end
    drain();
  end
  for (int step = 0; step <= 10; step++) begin
    event_id_t id;
    int h, offset, rejected;
    id = 32'h0000_3100 + event_id_t'(4 * step);
    tomb_fresh_run();
    send_accept(id, 0);
    send_header(0, id, 0, 16);
    wait_cycles(12);
    expect_rsp(0, DispAccept);
    h = last_rsp[0].handle;
    rejected = total_rejected();
    commit_handle(h, 1'b1, 8);
    wait_cycles(step);
    send_accept(id, 1);
    wait_cycles(30);
    offset = last_accept_decide - (commit_cycle_of[h] + 2);
    $display("tomb_close_race_trigger: accept id %h class 1 decided at retire %0d", id, offset);
    accept_reached[offset] = 1'b1;
    if (total_rejected() != rejected + 1) fail($sformatf("accept of closed id %h not rejected", id));
    if (open_events.exists(key_of(id))) fail($sformatf("id %h opened again", id));
    drain();
  end
  expect_offsets("tomb_close_race_trigger headers", header_reached);
  expect_offsets("tomb_close_race_trigger accepts", accept_reached);
endtask

// A lossy event refused at open, then headers of other ports in the next cycles
task automatic test_tomb_refused();
  int base;
  $display("tomb_refused: refused open, admission back for the following headers");
  tomb_config(ModeData);
  for (int gap = 1; gap <= 4; gap++) begin
    event_id_t id;
    int opened;
    id = 32'h0000_4000 + event_id_t'(8 * gap);
    tomb_fresh_run();
    opened = total_opened();
    admit_next = 4'b0111;
    base = cycle;
    send_header(0, id, 3, 16, 12'h123, 2);
    admit_at[base+7] = '1;
    send_header(1, id, 3, 16, 12'h123, 2 + gap);
    send_header(2, id, 0, 16, 12'h123, 2 + gap);
    wait_cycles(gap + 20);
    $display("tomb_refused: id %h, headers %0d and %0d cycles after the refused one", id,
             last_sent_cycle[1] - last_sent_cycle[0], last_sent_cycle[2] - last_sent_cycle[0]);
    if (admit_history[last_rsp_cycle[0]-1][3] || !admit_history[last_rsp_cycle[1]-1][3]) begin
      fail("admission did not change between the two decides");
    end
    expect_rsp(0, DispDrop, DropRefused);
    expect_rsp(1, DispDrop, DropRefused);
    expect_rsp(2, DispDrop, DropRefused);
    if (total_opened() != opened) fail($sformatf("refused id %h opened", id));
    drain();
  end

  $display("tomb_refused: refused accept, then an accept and headers of other classes");
  tomb_config(ModeTrigger);
  for (int gap = 0; gap <= 2; gap++) begin
    event_id_t id;
    int opened, rejected;
    id = 32'h0000_4100 + event_id_t'(8 * gap);
    tomb_fresh_run();
    opened = total_opened();
    rejected = total_rejected();
    admit_next = 4'b0111;
    send_accept(id, 3);
    wait_cycles(gap);
    send_accept(id, 0);
    send_header(0, id, 0, 16);
    send_header(1, id, 3, 16);
    wait_cycles(30);
    admit_next = '1;
    expect_rsp(0, DispDrop, DropRefused);
    expect_rsp(1, DispDrop, DropRefused);
    if (total_opened() != opened) fail($sformatf("refused id %h opened", id));
    if (total_rejected() != rejected + 1) fail($sformatf("second accept of id %h not rejected", id));
    drain();
  end
endtask

// Trigger-driven mode: a lossy refusal for space moves the newest accepted ID of its class
task automatic test_trigger_refused();
  int opened;
  int rejected;
  int refused;
  $display("trigger_refused: older accepts after a lossy refusal are rejected");
  tomb_config(ModeTrigger);
  tomb_fresh_run();
  opened = total_opened();
  rejected = total_rejected();
  refused = got_refused[3];
  admit_next = 4'b0111;
  send_accept(32'd200, 3);
  wait_cycles(40);
  if (got_refused[3] != refused + 1) fail("accept 200 of class 3 not refused for space");

  $display("trigger_refused: an older accept while space is still short");
  send_accept(32'd150, 3);
  wait_cycles(40);
  if (got_refused[3] != refused + 1) fail("older accept 150 refused, not rejected");
  if (total_rejected() != rejected + 1) fail("older accept 150 not rejected");

  $display("trigger_refused: an older accept once space allows");
  admit_next = '1;
  send_accept(32'd120, 3);
  wait_cycles(40);
  if (total_rejected() != rejected + 2) fail("older accept 120 not rejected");
  if (total_opened() != opened) fail("older accept 120 opened");

  $display("trigger_refused: a newer refusal moves the ID again");
  admit_next = 4'b0111;
  send_accept(32'd210, 3);
  wait_cycles(40);
  admit_next = '1;
  send_accept(32'd205, 3);
  wait_cycles(40);
  if (got_refused[3] != refused + 2) fail("accept 210 of class 3 not refused for space");
  if (total_rejected() != rejected + 3) fail("older accept 205 not rejected");
  if (total_opened() != opened) fail("older accept 205 opened");
endtask

// Trigger-driven mode: an accept is counted from its transfer until its open, also while it
// waits for space
task automatic test_accept_idle();
  int opened;
  $display("accept_idle: a lossless accept waiting for space is not idle");
  tomb_config(ModeTrigger);
  tomb_fresh_run();
  opened = total_opened();

  // Open one event first, because the model counts the wake-up of the first ID of a run only
  // when its accept is decided
  send_accept(32'd299, 0);
  wait_cycles(20);
  if (total_opened() != opened + 1) fail("accept 299 not opened");
  admit_next = 4'b1110;
  send_accept(32'd300, 0);
  for (int n = 0; n < 60; n++) begin
    @(negedge clk);
    if (n > 2 && accepts_idle) fail("waiting accept 300 reads idle");
  end
  if (total_opened() != opened + 1) fail("accept 300 opened without space");
  admit_next = '1;
  wait_cycles(20);
  if (total_opened() != opened + 2) fail("accept 300 not opened once space allows");
  if (!accepts_idle) fail("accept queue not idle after the open");

  $display("accept_idle: accepts back to back, decided in turn");
  for (int n = 0; n < 6; n++) send_accept(32'd310 + n, n % 3);
  wait_cycles(40);
  if (total_opened() != opened + 8) fail("accepts 310 to 315 not opened");
endtask

// Forgotten tombstones: the returning ID opens once, and a back-to-back header joins it
task automatic test_tomb_stale();
  event_id_t x;
  int opened;
  tomb_config(ModeData);

  $display("tomb_stale: IDs of another class step 2^30 round the ID space");
  x = 32'h0000_5000;
  tomb_event(x, 0);
  for (int k = 0; k < 4; k++) tomb_event(x + 1 + event_id_t'(k) * 32'h4000_0000, 1);
  tomb_scout(x, 0);
  opened = total_opened();
  send_header(0, x, 0, 16);
  send_header(1, x, 0, 16);
  wait_cycles(12);
  expect_open_join(0, 1, x, 0, opened);
  tomb_complete(x, 2);

  $display("tomb_stale: IDs of the same class step 2^30 - 1 round the ID space");
  tomb_fresh_run();
  x = 32'h8000_5005;
  tomb_event(x, 0);
  for (int k = 1; k <= 4; k++) tomb_event(x + event_id_t'(k) * 32'h3FFF_FFFF, 0);
  opened = total_opened();
  send_header(2, x, 0, 16);
  send_header(3, x, 0, 16);
  wait_cycles(12);
  expect_open_join(2, 3, x, 0, opened);
  tomb_complete(x, 0);

  $display("tomb_stale: IDs 2^30 apart, the oldest forgotten, the reopen keeps the others");
  tomb_fresh_run();
  x = 32'h0000_500A;
  for (int k = 0; k < 3; k++) tomb_event(x + event_id_t'(k) * 32'h4000_0000, 0);
  opened = total_opened();
  send_header(1, x, 0, 16);
  send_header(0, x, 0, 16);
  send_header(2, x + 32'h4000_0000, 1, 16);
  send_header(3, x + 32'h8000_0000, 1, 16);
  wait_cycles(14);
  expect_open_join(1, 0, x, 0, opened);
  expect_rsp(2, DispDrop, DropLate);
  expect_rsp(3, DispDrop, DropLate);
  tomb_complete(x, 2);
endtask

// Trigger-driven: the accept of a returning ID opens and its headers join
task automatic test_tomb_stale_trigger();
  event_id_t x;
  int opened, rejected;
  tomb_config(ModeTrigger);

  $display("tomb_stale_trigger: IDs of another class step round, header in the accept cycle");
  x = 32'h0000_6000;
  tomb_event(x, 0);
  for (int k = 0; k < 4; k++) tomb_event(x + 1 + event_id_t'(k) * 32'h4000_0000, 1);
  opened = total_opened();
  rejected = total_rejected();
  send_accept(x, 0);
  send_header(0, x, 0, 16);
  send_header(1, x, 0, 16);
  wait_cycles(30);
  expect_open_join(0, 1, x, 0, opened);
  if (total_rejected() != rejected) fail("accept of the returning id rejected");
  tomb_complete(x, 2);

  $display("tomb_stale_trigger: accept of another class while the tombstone counts");
  tomb_fresh_run();
  x = 32'h8000_6006;
  tomb_event(x, 0);
  rejected = total_rejected();
  send_accept(x, 1);
  wait_cycles(12);
  if (total_rejected() != rejected + 1) fail("accept of a remembered id not rejected");

  $display("tomb_stale_trigger: IDs of the same class step round, header a cycle after the accept");
  for (int k = 1; k <= 4; k++) tomb_event(x + event_id_t'(k) * 32'h3FFF_FFFF, 0);
  opened = total_opened();
  rejected = total_rejected();
  send_accept(x, 0);
  send_header(2, x, 0, 16, 12'h123, 1);
  send_header(3, x, 0, 16, 12'h123, 1);
  wait_cycles(30);
  expect_open_join(2, 3, x, 0, opened);
  if (total_rejected() != rejected) fail("accept of the returning id rejected");
  tomb_complete(x, 0);
endtask

// A header whose class field differs from the remembered event's class
task automatic test_tomb_class_field();
  event_id_t x;
  int late0, late1, opened;
  tomb_config(ModeData);

  $display("tomb_class_field: remembered, late under the remembered class");
  x = 32'h0000_7000;
  tomb_event(x, 0);
  tomb_event(x + 8, 0);
  late0 = got_late[0];
  late1 = got_late[1];
  send_header(0, x, 1, 16);
  send_header(1, x, 3, 16);
  wait_cycles(12);
  expect_rsp(0, DispDrop, DropLate);
  expect_rsp(1, DispDrop, DropLate);
  if (got_late[0] != late0 + 2 || got_late[1] != late1) begin
    fail($sformatf("late counts %0d and %0d, expected %0d and %0d", got_late[0], got_late[1],
                   late0 + 2, late1));
  end

  $display("tomb_class_field: newest ID 2^30 past, still remembered");
  tomb_event(x + 32'h4000_0000, 2);
  late0 = got_late[0];
  send_header(2, x, 1, 16);
  wait_cycles(12);
  expect_rsp(2, DispDrop, DropLate);
  if (got_late[0] != late0 + 1 || got_late[1] != late1) fail("late not counted under class 0");

  $display("tomb_class_field: newest ID 1.5 times 2^30 past, either outcome");
  tomb_event(x + 32'h6000_0000, 2);
  send_header(3, x + 8, 1, 16);
  wait_cycles(12);
  $display("tomb_class_field: header of id %h answered disp %0d reason %0d", x + 8, last_rsp[3].disp,
           last_rsp[3].reason);

  $display("tomb_class_field: newest ID 2^31 past, forgotten, opens under its own class");
  tomb_event(x + 32'h8000_0000, 2);
  opened = total_opened();
  send_header(0, x, 1, 16);
  send_header(1, x, 0, 16);
  wait_cycles(12);
  expect_open_join(0, 1, x, 1, opened);
  tomb_complete(x, 2);

  $display("tomb_class_field: IDs of the remembered class step 2^30 twice");
  tomb_fresh_run();
  x = 32'h0000_7007;
  tomb_event(x, 0);
  tomb_event(x + 32'h4000_0000, 0);
  late0 = got_late[0];
  late1 = got_late[1];
  send_header(0, x, 1, 16);
  wait_cycles(12);
  expect_rsp(0, DispDrop, DropLate);
  if (got_late[0] != late0 + 1 || got_late[1] != late1) fail("late not counted under class 0");
  tomb_event(x + 32'h8000_0000, 0);
  opened = total_opened();
  send_header(2, x, 1, 16);
  send_header(3, x, 2, 16);
  wait_cycles(12);
  expect_open_join(2, 3, x, 1, opened);
  tomb_complete(x, 0);
endtask

// A header of a remembered ID in the cycles after the newest ID has moved 2^31 past it
// The table forgets within 2 cycles of the move, so the first two cycles allow either outcome.
task automatic test_tomb_forget_race();
  bit reached[int];
  tomb_config(ModeData);
  for (int gap = 1; gap <= 5; gap++) begin
    event_id_t x;
    int offset;
    x = 32'h0000_9000 + event_id_t'(16 * gap);
    tomb_fresh_run();
    tomb_event(x, 0);
    tomb_event(x + 1, 2);

    // Step the newest ID to 2^30 past x, then send x + 2^31 from port 3 to be confirmed by port 0
    header_to(3, x + 32'h2000_0001, 2);
    header_to(3, x + 32'h4000_0000, 2);
    send_header(3, x + 32'h8000_0000, 2, 16);
    wait_cycles(8);
    expect_rsp(3, DispDrop, DropOutOfWindow);
    send_header(0, x + 32'h8000_0000, 2, 16, 12'h123, 1);
    send_header(1, x, 1, 16, 12'h123, 1 + gap);
    wait_cycles(gap + 12);
    offset = last_sent_cycle[1] - last_sent_cycle[0];
    $display("tomb_forget_race: id %h %0d cycles behind id %h, disp %0d reason %0d", x, offset,
             x + 32'h8000_0000, last_rsp[1].disp, last_rsp[1].reason);
    reached[offset] = 1'b1;
    expect_rsp(0, DispAccept);
    if (offset > 2 || last_rsp[1].disp == DispAccept) begin
      expect_rsp(1, DispAccept);
      if (!open_events.exists(key_of(x)) || mh[open_events[key_of(x)]].cls != 1) begin
        fail($sformatf("id %h did not open under class 1", x));
      end
    end else begin
      expect_rsp(1, DispDrop, DropLate);
    end
  end
  expect_offsets("tomb_forget_race", reached);
endtask

// Expiry cases: the boundary at 2^30, a refused event against an accept, and an event that
// the newest ID passed while it was open
task automatic test_tomb_expiry();
  event_id_t x;
  int h, late0, late1, opened, rejected;
  tomb_config(ModeData);

  $display("tomb_expiry: a timed-out event, the newest ID exactly 2^30 past it");
  tomb_fresh_run();
  x = 32'h0000_A000;
  send_header(0, x, 0, 16);
  wait_cycles(8);
  h = last_rsp[0].handle;
  commit_handle(h, 1'b1, 2);
  drain();
  tomb_event(x + 32'h2000_0000, 1);
  tomb_event(x + 32'h4000_0000, 1);
  late0 = got_late[0];
  late1 = got_late[1];
  send_header(1, x, 0, 16);
  send_header(2, x, 1, 16);
  wait_cycles(12);
  expect_rsp(1, DispDrop, DropLate);
  expect_rsp(2, DispDrop, DropLate);
  if (got_late[0] != late0 + 2 || got_late[1] != late1) fail("late not counted under class 0");

  $display("tomb_expiry: an event open while the newest ID passes 1.5 times 2^30");
  tomb_fresh_run();
  x = 32'h0000_A100;
  send_header(0, x, 0, 16);
  wait_cycles(8);
  h = last_rsp[0].handle;
  tomb_event(x + 32'h4000_0000, 1);
  tomb_event(x + 32'h6000_0000, 1);
  commit_handle(h, 1'b1, 2);
  drain();
  tomb_event(x + 32'h8000_0100, 1);

  // Step on, so that x lies within 2^30 ahead of the newest ID and can be confirmed
  tomb_event(x + 32'hC000_0001, 1);
  tomb_scout(x, 1);
  opened = total_opened();
  send_header(1, x, 1, 16);
  send_header(2, x, 0, 16);
  wait_cycles(12);
  expect_open_join(1, 2, x, 1, opened);
  tomb_complete(x, 3);

  $display("tomb_expiry: an accept of a refused event's ID in another class");
  tomb_config(ModeTrigger);
  tomb_fresh_run();
  x = 32'h0000_A200;
  admit_next = 4'b0111;
  send_accept(x, 3);
  wait_cycles(12);
  admit_next = '1;
  rejected = total_rejected();
  opened = total_opened();
  send_accept(x, 1);
  wait_cycles(12);
  if (total_rejected() != rejected + 1) fail("accept of a refused event's id not rejected");
  if (total_opened() != opened) fail("accept of a refused event's id opened");
endtask

// A run start between the close of an ID and its returning headers
task automatic test_tomb_run_start();
  bit reached[int];
  event_id_t x;
  int opened;
  x = 32'h0000_8000;
  tomb_config(ModeData);
  tomb_event(x, 0);
  for (int delay = 2; delay <= 6; delay++) begin
    int field, offset;
    field = delay % 2;
    $display("tomb_run_start: run start after the close, headers of class field %0d", field);
    opened = total_opened();
    run_start_next = 1'b1;
    send_header(0, x, field, 16, 12'h123, delay);
    send_header(1, x, 0, 16, 12'h123, delay);
    wait_cycles(delay + 12);
    offset = last_sent_cycle[0] - run_start_cycle;
    $display("tomb_run_start: first header %0d cycles after the run start", offset);
    reached[offset] = 1'b1;
    expect_open_join(0, 1, x, field, opened);
    tomb_complete(x, 2);
    if (open_events.exists(key_of(x))) fail($sformatf("event %h did not close", x));
  end
  expect_offsets("tomb_run_start", reached);

  $display("tomb_run_start: trigger-driven, accept of the closed ID after a run start");
  tomb_config(ModeTrigger);
  tomb_fresh_run();
  tomb_event(x, 0);
  opened = total_opened();
  run_start_pulse();
  send_accept(x, 0);
  send_header(0, x, 1, 16);
  send_header(1, x, 0, 16);
  wait_cycles(30);
  expect_open_join(0, 1, x, 0, opened);
  tomb_complete(x, 2);
endtask

task automatic run_test();
  rst_n = 1'b0;
  wait_cycles(4);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  case (test_name)
    "back_to_back": test_back_to_back();
    "trigger": test_trigger();
    "overflow": test_overflow();
    "late": test_late();
    "commit_race": test_commit_race();
    "reuse": test_reuse();
    "fragment_error": test_fragment_error();
    "release_pending": test_release_pending();
    "class_field": test_class_field();
    "out_of_order": test_out_of_order();
    "out_of_order_wrap": test_out_of_order_wrap();
    "random": test_random(3000);
    "lossy_wait": test_lossy_wait();
    "lossy_wait_trigger": test_lossy_wait_trigger();
    "tomb_close_race": test_tomb_close_race();
    "tomb_close_race_trigger": test_tomb_close_race_trigger();
    "tomb_refused": test_tomb_refused();
    "trigger_refused": test_trigger_refused();
    "accept_idle": test_accept_idle();
    "tomb_stale": test_tomb_stale();
    "tomb_stale_trigger": test_tomb_stale_trigger();
    "tomb_class_field": test_tomb_class_field();
    "tomb_run_start": test_tomb_run_start();
    "tomb_forget_race": test_tomb_forget_race();
    "tomb_expiry": test_tomb_expiry();
    "window_out": test_window_out();
    "window_confirm": test_window_confirm();
    "window_replace": test_window_replace();
    "window_back_to_back": test_window_back_to_back();
    "window_accept": test_window_accept();
    "window_single_port": test_window_single_port();
    "window_agree": test_window_agree();
    "window_wake": test_window_wake();
    "window_run_start": test_window_run_start();
    "window_trigger": test_window_trigger();
    "window_wrap": test_window_wrap();
    "window_precedence": test_window_precedence();
    default: fail({"unknown test ", test_name});
  endcase
endtask

// Header ID window tests: class 0 lossless, so that it can take every handle of the smallest
// build, every class expecting every port, no automatic wait_expired
task automatic window_config(int window = IdWindowReset);
  set_config(ModeData, 4'b0001, '0, '0, 4);
  cfg.id_window = id_window_t'(window);
  first_expired = 1'b0;
endtask

// Close every event, forget held retries and start a new run
task automatic window_fresh_run();
  retries.delete();
  auto_resend = 1'b1;
  drain();
  close_all();
  drain();
  run_start_pulse();
endtask

// Send one header alone and wait for its answer
task automatic header_answer(int port, event_id_t id, int cls = 0, bit expired = 1'b0);
  send_header(port, id, cls, 16, 12'h123, 0, expired);
  wait_cycles(10);
endtask

function automatic int total_out_of_window();
  int n = 0;
  for (int c = 0; c < C; c++) n += got_out_of_window[c];
  return n;
endfunction

function automatic event_id_t window();
  return event_id_t'(cfg.id_window);
endfunction

task automatic expect_out_of_window(int port, int dropped);
  expect_rsp(port, DispDrop, DropOutOfWindow);
  if (total_out_of_window() != dropped + 1) begin
    fail($sformatf("port %0d: out-of-window count %0d, expected %0d", port, total_out_of_window(),
                   dropped + 1));
  end
endtask

// Retry to wait for agreement, with the accept count it wakes on
task automatic expect_wait(int port, int count);
  expect_rsp(port, DispRetry);
  if (!last_rsp[port].wake_on_accept || last_rsp[port].reason != DropNone ||
      last_rsp[port].wake_count != wake_count_t'(count)) begin
    fail($sformatf("port %0d: wait answer wake %0d count %0d reason %0d, expected count %0d", port,
                   last_rsp[port].wake_on_accept, last_rsp[port].wake_count, last_rsp[port].reason,
                   count));
  end
  expect_count(count);
endtask

task automatic expect_count(int count);
  if (accept_count != wake_count_t'(count)) begin
    fail($sformatf("accept count %0d, expected %0d", accept_count, wake_count_t'(count)));
  end
endtask

task automatic expect_opened(int port, event_id_t id);
  expect_rsp(port, DispAccept);
  if (!open_events.exists(key_of(id))) fail($sformatf("id %h is not open", id));
endtask

// Start a run at an ID by one header with wait_expired
task automatic window_start(event_id_t id, int port = 0);
  window_fresh_run();
  header_answer(port, id, 0, 1'b1);
  expect_opened(port, id);
endtask

// Out of window: answer, record and statistic, and nothing moved
task automatic test_window_out();
  event_id_t n;
  int dropped;
  window_config();
  n = 32'h0001_0000;
  window_start(n);

  $display("window_out: a header three windows ahead is dropped");
  dropped = total_out_of_window();
  header_answer(0, n + 3 * window(), 1);
  expect_out_of_window(0, dropped);

  $display("window_out: one past the window is out as well, so the newest ID did not move");
  header_answer(1, n + window() + 1, 2);
  expect_out_of_window(1, dropped + 1);

  $display("window_out: exactly the window ahead opens, with the candidate far from it");
  header_answer(1, n + 5 * window(), 2);
  expect_out_of_window(1, dropped + 2);
  header_answer(2, n + window(), 3);
  expect_opened(2, n + window());

  $display("window_out: an older ID opens, so no watermark moved");
  header_answer(3, n - 10, 0);
  expect_opened(3, n - 10);

  $display("window_out: the dropped ID again from its port is dropped again, nothing remembered");
  header_answer(0, n + 3 * window(), 1);
  expect_out_of_window(0, dropped + 3);
endtask

// Confirmation of the jump candidate by another port
task automatic test_window_confirm();
  event_id_t n, j, k, m;
  int dropped;
  window_config();
  n = 32'h0002_0000;
  window_start(n);
  dropped = total_out_of_window();

  $display("window_confirm: the same ID twice from one port does not confirm");
  j = n + 5 * window();
  header_answer(0, j);
  expect_out_of_window(0, dropped);
  header_answer(0, j);
  expect_out_of_window(0, dropped + 1);

  $display("window_confirm: the same ID from another port confirms and opens");
  header_answer(1, j);
  expect_opened(1, j);

  $display("window_confirm: the newest ID moved to the confirmed ID");
  header_answer(2, j + window());
  expect_opened(2, j + window());
  n = j + window();

  $display("window_confirm: an ID older than the candidate by the window confirms");
  k = n + 12 * window();
  header_answer(3, k);
  expect_out_of_window(3, dropped + 2);
  header_answer(0, k - window());
  expect_opened(0, k - window());
  n = k - window();

  $display("window_confirm: one past the window from the candidate replaces it");
  m = n + 4 * window();
  header_answer(0, m);
  expect_out_of_window(0, dropped + 3);
  header_answer(1, m + window() + 1);
  expect_out_of_window(1, dropped + 4);
  header_answer(2, m + 1);
  expect_opened(2, m + 1);
  n = m + 1;

  $display("window_confirm: a newer ID from the candidate's port of a class of many ports");
  m = n + 4 * window();
  header_answer(3, m);
  expect_out_of_window(3, dropped + 5);
  header_answer(3, m + 1);
  expect_out_of_window(3, dropped + 6);

  $display("window_confirm: more than 2^30 ahead never confirms");
  m = n + 32'h4000_0000 - 5;
  header_answer(0, m);
  expect_out_of_window(0, dropped + 7);
  header_answer(1, m + 6);
  expect_out_of_window(1, dropped + 8);
  header_answer(2, m + 5);
  expect_opened(2, m + 5);
endtask

// Confirmation from the candidate's own port, for a class that expects that port alone
task automatic test_window_single_port();
  event_id_t n, j;
  int dropped;
  window_config();
  cfg.cls[1].expected = port_mask_t'(1 << 3);
  cfg.cls[1].expected_enabled = port_mask_t'(1 << 3);
  cfg.cls[1].max_event_cells = cell_count_t'(cfg.cls[1].frag_max_cells);
  n = 32'h0003_0000;
  window_start(n);
  dropped = total_out_of_window();

  $display("window_single_port: port 3 alone in class 1, a newer ID by one confirms");
  j = n + 4 * window();
  header_answer(3, j, 1);
  expect_out_of_window(3, dropped);
  header_answer(3, j + 1, 1);
  expect_opened(3, j + 1);
  n = j + 1;

  $display("window_single_port: the same ID does not confirm");
  j = n + 4 * window();
  header_answer(3, j, 1);
  expect_out_of_window(3, dropped + 1);
  header_answer(3, j, 1);
  expect_out_of_window(3, dropped + 2);

  $display("window_single_port: an older ID does not confirm");
  header_answer(3, j - 1, 1);
  expect_out_of_window(3, dropped + 3);

  $display("window_single_port: one past the window does not confirm, exactly the window does");
  j = j - 1;
  header_answer(3, j + window() + 1, 1);
  expect_out_of_window(3, dropped + 4);
  j = j + window() + 1;
  header_answer(3, j + window(), 1);
  expect_opened(3, j + window());
  n = j + window();

  $display("window_single_port: the class field decides, a class of many ports does not confirm");
  j = n + 4 * window();
  header_answer(3, j, 1);
  expect_out_of_window(3, dropped + 5);
  header_answer(3, j + 1, 0);
  expect_out_of_window(3, dropped + 6);
endtask

// A later out-of-window header replaces the candidate
task automatic test_window_replace();
  event_id_t n, j, k;
  int dropped;
  window_config();
  n = 32'h0004_0000;
  window_start(n);
  j = n + 4 * window();
  k = n + 8 * window();
  dropped = total_out_of_window();

  $display("window_replace: candidate %h from port 0, replaced by %h from port 1", j, k);
  header_answer(0, j);
  expect_out_of_window(0, dropped);
  header_answer(1, k);
  expect_out_of_window(1, dropped + 1);

  $display("window_replace: the first ID from another port no longer confirms");
  header_answer(2, j);
  expect_out_of_window(2, dropped + 2);
  header_answer(3, k);
  expect_out_of_window(3, dropped + 3);

  $display("window_replace: the latest candidate confirms");
  header_answer(0, k);
  expect_opened(0, k);
endtask

// Headers in consecutive cycles, the second judged against the newest ID the first has set
task automatic test_window_back_to_back();
  int windows[2];
  windows = '{1, IdWindowMax};
  foreach (windows[i]) begin
    event_id_t n, w, second;
    int dropped;
    window_config(windows[i]);
    w = window();
    n = 32'h0000_0100;
    window_start(n);
    dropped = total_out_of_window();

    $display("window_back_to_back: window %0d, the first header moves the newest ID", w);
    second = n + w + (w == 1 ? 32'd1 : w - 1);
    send_header(0, n + w, 0, 16);
    send_header(1, second, 1, 16);
    wait_cycles(12);
    if (last_sent_cycle[1] - last_sent_cycle[0] != 1) fail("headers not in consecutive cycles");
    expect_opened(0, n + w);
    expect_opened(1, second);
    n = second;

    $display("window_back_to_back: window %0d, out of window, confirmed in the next cycle", w);
    send_header(2, n + w + 1, 2, 16);
    send_header(3, n + w + 1, 3, 16);
    wait_cycles(12);
    if (last_sent_cycle[3] - last_sent_cycle[2] != 1) fail("headers not in consecutive cycles");
    expect_out_of_window(2, dropped);
    expect_opened(3, n + w + 1);
    n = n + w + 1;

    $display("window_back_to_back: window %0d, out of window, then an in-window header", w);
    send_header(0, n + 3 * w, 0, 16);
    send_header(1, n + w, 2, 16);
    wait_cycles(12);
    if (last_sent_cycle[1] - last_sent_cycle[0] != 1) fail("headers not in consecutive cycles");
    expect_out_of_window(0, dropped + 1);
    expect_opened(1, n + w);
  end
endtask

// Accepts of data-driven mode move nothing, and wake a waiting port for nothing
task automatic test_window_accept();
  event_id_t n, x;
  int dropped, count, sent;
  window_config();
  n = 32'h0005_0000;
  window_start(n);
  dropped = total_out_of_window();

  $display("window_accept: an accept far ahead, then a header one past the window");
  count = int'(accept_count);
  send_accept(n + 4 * window(), 1);
  wait_cycles(12);
  expect_count(count + 1);
  header_answer(1, n + window() + 1);
  expect_out_of_window(1, dropped);

  $display("window_accept: an accept during the wait wakes the port, which waits again");
  window_fresh_run();
  x = 32'h0005_8000;
  count = int'(accept_count);
  header_answer(0, x);
  expect_wait(0, count + 1);
  sent = last_sent_cycle[0];
  send_accept(x, 2);
  wait_cycles(20);
  if (last_sent_cycle[0] == sent) fail("the accept did not wake the port");
  expect_wait(0, count + 2);
  if (open_events.exists(key_of(x))) fail("the accept let the waiting header open");

  $display("window_accept: the header opens after the orphan wait");
  wait_cycles(int'(cfg.orphan_wait) + 10);
  expect_opened(0, x);
endtask

// Agreement at the start of a run
task automatic test_window_agree();
  event_id_t x;
  int count, sent;
  int deltas[3];
  window_config();
  deltas = '{IdWindowReset, -IdWindowReset, 0};
  foreach (deltas[i]) begin
    window_fresh_run();
    x = 32'h0006_0000 + event_id_t'(16 * i);
    count = int'(accept_count);
    $display("window_agree: %h from port 0 waits, %h from port 1 agrees", x,
             x + event_id_t'(deltas[i]));
    header_answer(0, x);
    expect_wait(0, count + 1);
    header_answer(1, x + event_id_t'(deltas[i]));
    expect_opened(1, x + event_id_t'(deltas[i]));
    wait_cycles(12);
    expect_count(count + 2);
    expect_opened(0, x);
    if (deltas[i] == 0 && last_rsp[0].handle != last_rsp[1].handle) begin
      fail("the woken header did not join the agreed event");
    end
  end

  $display("window_agree: a disagreeing pair, each replacing the waiting header");
  window_fresh_run();
  auto_resend = 1'b0;
  x = 32'h0006_1000;
  count = int'(accept_count);
  header_answer(0, x);
  expect_wait(0, count + 1);
  header_answer(1, x + window() + 1);
  expect_wait(1, count + 2);
  header_answer(2, x);
  expect_wait(2, count + 3);
  header_answer(3, x + 1);
  expect_opened(3, x + 1);
  expect_count(count + 4);
  retries.delete();
  auto_resend = 1'b1;

  $display("window_agree: a wait_expired header is judged at once");
  window_fresh_run();
  x = 32'h0006_2000;
  count = int'(accept_count);
  header_answer(0, x, 0, 1'b1);
  expect_opened(0, x);
  expect_count(count + 1);
  header_answer(1, x + window());
  expect_opened(1, x + window());

  $display("window_agree: a lone header is sent again after the orphan wait and opens");
  window_fresh_run();
  x = 32'h0006_3000;
  count = int'(accept_count);
  header_answer(2, x);
  expect_wait(2, count + 1);
  sent = last_sent_cycle[2];
  wait_cycles(int'(cfg.orphan_wait) + 20);
  expect_opened(2, x);
  expect_count(count + 2);
  if (last_sent_cycle[2] - sent < int'(cfg.orphan_wait)) begin
    fail("lone header sent again before the orphan wait");
  end
endtask

// Updates of the accept count while headers wait
task automatic test_window_wake();
  event_id_t x;
  int count, dropped;
  window_config();
  window_fresh_run();
  auto_resend = 1'b0;
  x = 32'h0007_0000;
  count = int'(accept_count);
  dropped = total_out_of_window();

  $display("window_wake: a new waiting header counts");
  header_answer(0, x);
  expect_wait(0, count + 1);

  $display("window_wake: the same port and ID again does not count");
  header_answer(0, x);
  expect_wait(0, count + 1);

  $display("window_wake: another ID from the same port counts");
  header_answer(0, x + 1);
  expect_wait(0, count + 2);

  $display("window_wake: another port with a disagreeing ID counts");
  header_answer(1, x - window() - 1);
  expect_wait(1, count + 3);

  $display("window_wake: an accept counts and sets nothing");
  send_accept(x, 0);
  wait_cycles(12);
  expect_count(count + 4);
  header_answer(1, x - window() - 1);
  expect_wait(1, count + 4);

  $display("window_wake: an agreeing header sets the newest ID and counts");
  header_answer(2, x - window());
  expect_opened(2, x - window());
  expect_count(count + 5);

  $display("window_wake: headers judged against the newest ID count nothing");
  header_answer(0, x + 1);
  expect_out_of_window(0, dropped);
  header_answer(0, x);
  expect_opened(0, x);
  expect_count(count + 5);
  retries.delete();
  auto_resend = 1'b1;
endtask

// A run start clears the jump candidate and the waiting header
task automatic test_window_run_start();
  event_id_t n, j, x;
  int dropped, count;
  window_config();
  n = 32'h0008_0000;
  window_start(n);
  j = n + 4 * window();
  dropped = total_out_of_window();

  $display("window_run_start: candidate %h, then a run start", j);
  header_answer(0, j);
  expect_out_of_window(0, dropped);
  window_start(n + 1, 2);
  header_answer(1, j);
  expect_out_of_window(1, dropped + 1);

  $display("window_run_start: a waiting header, then a run start");
  window_fresh_run();
  auto_resend = 1'b0;
  x = 32'h0008_8000;
  count = int'(accept_count);
  header_answer(0, x);
  expect_wait(0, count + 1);
  retries.delete();
  run_start_pulse();
  header_answer(1, x);
  expect_wait(1, count + 2);
  header_answer(2, x);
  expect_opened(2, x);
  expect_count(count + 3);
  retries.delete();
  auto_resend = 1'b1;
endtask

// Trigger-driven headers far ahead move nothing
task automatic test_window_trigger();
  event_id_t n;
  int h, dropped;
  set_config(ModeTrigger, '1, '0, '0, 4);
  first_expired = 1'b0;
  window_fresh_run();
  n = 32'h0009_0000;

  $display("window_trigger: event %h opened by its accept and timed out", n);
  send_accept(n, 0);
  wait_cycles(12);
  header_answer(0, n);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;
  commit_handle(h, 1'b1, close_delay_max + 4);
  drain();

  $display("window_trigger: a header 1.5 x 2^30 ahead is held and becomes an orphan");
  send_header(1, n + 32'h6000_0000, 0, 16);
  wait_cycles(int'(cfg.orphan_wait) + 20);
  expect_rsp(1, DispDrop, DropOrphan);

  $display("window_trigger: the watermark was not cleared, so an older ID is late");
  header_answer(2, n - 1);
  expect_rsp(2, DispDrop, DropLate);

  $display("window_trigger: data-driven, one past the window of the accept is out of window");
  cfg.mode = ModeData;
  dropped = total_out_of_window();
  header_answer(3, n + window() + 1);
  expect_out_of_window(3, dropped);
endtask

// The window across the wrap of the 32-bit ID
task automatic test_window_wrap();
  event_id_t n, m;
  int dropped, count;
  window_config();
  n = 32'hFFFF_FFF0;
  window_start(n);
  dropped = total_out_of_window();

  $display("window_wrap: newest %h, one past the window is out", n);
  header_answer(0, n + window() + 1);
  expect_out_of_window(0, dropped);

  $display("window_wrap: exactly the window ahead, past zero, opens");
  header_answer(0, n + 4 * window());
  expect_out_of_window(0, dropped + 1);
  header_answer(1, n + window());
  expect_opened(1, n + window());
  n = n + window();

  $display("window_wrap: older IDs before zero open");
  header_answer(2, 32'hFFFF_FFF8);
  expect_opened(2, 32'hFFFF_FFF8);

  $display("window_wrap: a candidate past zero confirmed by another port");
  m = n + 5 * window() + 10;
  header_answer(3, m);
  expect_out_of_window(3, dropped + 2);
  header_answer(0, m + window());
  expect_opened(0, m + window());

  $display("window_wrap: agreement across zero at the start of a run");
  window_fresh_run();
  count = int'(accept_count);
  header_answer(0, 32'hFFFF_FFFE);
  expect_wait(0, count + 1);
  header_answer(1, 32'h0000_0005);
  expect_opened(1, 32'h0000_0005);
  wait_cycles(12);
  expect_opened(0, 32'hFFFF_FFFE);
endtask

// The order of the rules: a disabled port first, the window ahead of lateness
task automatic test_window_precedence();
  event_id_t n, j;
  int h, dropped;
  window_config(IdWindowMax);
  cfg.cls[1].expected = port_mask_t'(2'b11);
  cfg.cls[1].expected_enabled = port_mask_t'(2'b11);
  cfg.cls[1].max_event_cells = cell_count_t'(2 * int'(cfg.cls[1].frag_max_cells));
  n = 32'h000A_0000;
  window_start(n);
  dropped = total_out_of_window();

  $display("window_precedence: a port not expected by its class is dropped as disabled");
  j = n + 32'h3000_0000;
  header_answer(2, j, 1);
  expect_rsp(2, DispDrop, DropDisabled);
  header_answer(3, j, 0);
  expect_out_of_window(3, dropped);

  $display("window_precedence: out of window although the class watermark is newer");
  h = handle_of(n);
  commit_handle(h, 1'b1, close_delay_max + 4);
  drain();
  header_answer(1, n + window());
  expect_opened(1, n + window());
  n = n + window();
  j = n + 32'h7000_0000;
  header_answer(2, j);
  expect_out_of_window(2, dropped + 1);
endtask
